// Complex derotation by exp(-j*phase), two clocks.
module bgm_derotator
  import bgm_pkg::*;
(
    input  logic                   i_clk,
    input  logic signed [BB_W-1:0] i_i,
    input  logic signed [BB_W-1:0] i_q,
    input  logic signed [    15:0] i_sin,
    input  logic signed [    15:0] i_cos,
    output logic signed [BB_W-1:0] o_i,
    output logic signed [BB_W-1:0] o_q
);

  localparam int PROD_W = BB_W + 16;
  localparam int SUM_W = PROD_W + 1;
  localparam int SCALE = 15;

  logic signed [PROD_W-1:0] ic_r;
  logic signed [PROD_W-1:0] qs_r;
  logic signed [PROD_W-1:0] qc_r;
  logic signed [PROD_W-1:0] is_r;

  // PRODUCTS
  always_ff @(posedge i_clk) begin
    ic_r <= i_i * i_cos;
    qs_r <= i_q * i_sin;
    qc_r <= i_q * i_cos;
    is_r <= i_i * i_sin;
  end

  // SUM, ROUND AND SATURATE
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;

  assign sum_i = (SUM_W'(ic_r) + SUM_W'(qs_r) + SUM_W'(2 ** (SCALE - 1))) >>> SCALE;
  assign sum_q = (SUM_W'(qc_r) - SUM_W'(is_r) + SUM_W'(2 ** (SCALE - 1))) >>> SCALE;

  function automatic logic signed [BB_W-1:0] sat(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (BB_W - 1) - 1)) begin
      return BB_W'(2 ** (BB_W - 1) - 1);
    end else if (value < -SUM_W'(2 ** (BB_W - 1))) begin
      return -BB_W'(2 ** (BB_W - 1));
    end
    return BB_W'(value);
  endfunction

  logic signed [BB_W-1:0] out_i_r;
  logic signed [BB_W-1:0] out_q_r;

  always_ff @(posedge i_clk) begin
    out_i_r <= sat(sum_i);
    out_q_r <= sat(sum_q);
  end

  assign o_i = out_i_r;
  assign o_q = out_q_r;

  // ASSERTIONS
  // With both inputs of the rotation at most 32767 in magnitude, neither output exceeds |i| + |q|.
`ifndef SYNTHESIS
  localparam logic signed [15:0] ROT_MIN = -16'sd32768;

  function automatic int magnitude(input logic signed [BB_W-1:0] value);
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  int input_bound;

  assign input_bound = magnitude(i_i) + magnitude(i_q);

  a_rotation_range :
  assert property (@(posedge i_clk) 1'b1 |=> i_sin != ROT_MIN && i_cos != ROT_MIN);
  a_output_bound :
  assert property (@(posedge i_clk) 1'b1 ##2 $past(
      i_sin != ROT_MIN && i_cos != ROT_MIN, 2
  ) |-> magnitude(
      o_i
  ) <= $past(
      input_bound, 2
  ) && magnitude(
      o_q
  ) <= $past(
      input_bound, 2
  ));
  a_known :
  assert property (@(posedge i_clk) !$isunknown(
      {i_i, i_q, i_sin, i_cos}
  ) |=> ##1 !$isunknown(
      {o_i, o_q}
  ));
`endif

endmodule
