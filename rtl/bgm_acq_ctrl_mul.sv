// Shift-and-add signed-by-unsigned 32x32 multiply for the acquisition controller, 33 cycles.
module bgm_acq_ctrl_mul (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic signed [31:0] i_a,
    input  logic        [31:0] i_b,
    output logic               o_valid,
    output logic signed [63:0] o_p
);

  localparam int STEPS = 32;
  localparam int COUNT_W = $clog2(STEPS + 1);

  // STEP COUNT
  // A start restarts the unit, so only the latest start produces a result.
  logic [COUNT_W-1:0] count_r;
  logic               valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= 1'b0;
    end else if (i_start) begin
      count_r <= COUNT_W'(STEPS);
      valid_r <= 1'b0;
    end else begin
      count_r <= (count_r == '0) ? count_r : count_r - 1'b1;
      valid_r <= count_r == COUNT_W'(1);
    end
  end

  // ACCUMULATE AND SHIFT
  // The low half shifts the multiplier out and the product bits in.
  logic signed [31:0] multiplicand_r;
  logic        [31:0] high_r;
  logic        [31:0] low_r;
  logic        [32:0] sum;

  assign sum = {high_r[31], high_r} + (low_r[0] ? {multiplicand_r[31], multiplicand_r} : 33'd0);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      multiplicand_r <= i_a;
      high_r         <= '0;
      low_r          <= i_b;
    end else if (count_r != '0) begin
      high_r <= sum[32:1];
      low_r  <= {sum[0], low_r[31:1]};
    end
  end

  assign o_valid = valid_r;
  assign o_p     = {high_r, low_r};

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  logic signed [31:0] a_check_r;
  logic        [31:0] b_check_r;
  logic signed [63:0] expected;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_check_r <= i_a;
      b_check_r <= i_b;
    end
  end

  assign expected = 64'(a_check_r) * $signed({32'd0, b_check_r});

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_p == expected)
  else $error("multiply result");
`endif
`endif

endmodule
