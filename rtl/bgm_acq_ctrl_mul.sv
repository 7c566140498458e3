// Pipelined signed-by-unsigned 32x32 multiply for the acquisition controller, four cycles.
module bgm_acq_ctrl_mul (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [31:0] i_a,
    input  logic        [31:0] i_b,
    output logic               o_valid,
    output logic signed [63:0] o_p
);

  localparam int LATENCY = 4;

  // VALID PIPE
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  // PARTIAL PRODUCTS
  logic signed [16:0] a_hi;
  logic signed [16:0] a_lo;
  logic signed [16:0] b_hi;
  logic signed [16:0] b_lo;
  logic        [31:0] lo_lo_r;
  logic signed [33:0] lo_hi_r;
  logic signed [33:0] hi_lo_r;
  logic        [31:0] hi_hi_r;

  assign a_hi = {i_a[31], i_a[31:16]};
  assign a_lo = {1'b0, i_a[15:0]};
  assign b_hi = {1'b0, i_b[31:16]};
  assign b_lo = {1'b0, i_b[15:0]};

  always_ff @(posedge i_clk) begin
    lo_lo_r <= i_a[15:0] * i_b[15:0];
    lo_hi_r <= a_lo * b_hi;
    hi_lo_r <= a_hi * b_lo;
    hi_hi_r <= 32'(a_hi) * 32'(b_hi);
  end

  // MIDDLE SUM
  logic        [31:0] lo_lo_2r;
  logic signed [34:0] mid_r;
  logic        [31:0] hi_hi_2r;

  always_ff @(posedge i_clk) begin
    lo_lo_2r <= lo_lo_r;
    mid_r    <= 35'(lo_hi_r) + 35'(hi_lo_r);
    hi_hi_2r <= hi_hi_r[31:0];
  end

  // LOW AND HIGH HALVES
  // The 64-bit sum is split at bit 32, and the low carry is added in the last stage.
  logic [32:0] low_r;
  logic [31:0] high_r;

  always_ff @(posedge i_clk) begin
    low_r  <= {1'b0, lo_lo_2r} + {1'b0, mid_r[15:0], 16'd0};
    high_r <= hi_hi_2r + 32'($signed(mid_r[34:16]));
  end

  // RESULT
  logic signed [63:0] p_r;

  always_ff @(posedge i_clk) begin
    p_r <= {high_r + {31'd0, low_r[32]}, low_r[31:0]};
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_p     = p_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_p == $past(
      64'(i_a) * $signed({32'd0, i_b}), LATENCY
  ))
  else $error("multiply result");
`endif
`endif

endmodule
