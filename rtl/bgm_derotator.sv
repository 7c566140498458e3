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

  always_ff @(posedge i_clk) begin
    o_i <= sat(sum_i);
    o_q <= sat(sum_q);
  end

endmodule
