// One arm of the cubic Farrow interpolator, from the four taps to the saturated output.
module bgm_farrow_arm
  import bgm_pkg::*;
#(
    parameter int FRAC_W = 16
) (
    input  logic                                 i_clk,
    input  logic signed [       3:0][RING_W-1:0] i_tap,    // positions -1, 0, 1, 2
    input  logic        [FRAC_W-1:0]             i_frac3,  // fraction for each Horner step
    input  logic        [FRAC_W-1:0]             i_frac2,
    input  logic        [FRAC_W-1:0]             i_frac1,
    output logic signed [  BB_W-1:0]             o_smp
);

  localparam int OUT_SHIFT = 3;  // output is eight times the interpolated value
  localparam int C_W = RING_W + OUT_SHIFT + 4;  // six times a coefficient
  localparam int ACC_W = C_W + 1;
  localparam int PROD_W = ACC_W + FRAC_W + 1;
  localparam int SIXTH_W = 16;
  localparam logic signed [SIXTH_W+1:0] SIXTH = 18'sd10923;  // round(2^16 / 6)

  typedef logic signed [C_W-1:0] coef_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  coef_t xm1;
  coef_t x0;
  coef_t x1;
  coef_t x2;
  coef_t c0_r [6];
  coef_t c1_r [4];
  coef_t c2_r [2];
  coef_t c3_r;
  acc_t sum2_r, sum1_r;
  logic signed [PROD_W-1:0] prod3, prod2, prod1;
  acc_t mul3_r, mul2_r, mul1_r;
  logic signed [ACC_W+SIXTH_W+1:0] scaled;
  logic signed [ACC_W+1:0] y6_r;
  logic signed [ACC_W+SIXTH_W+1:0] y_r;
  logic signed [ACC_W+2:0] y_round;
  logic signed [BB_W-1:0] out_nxt;
  logic signed [BB_W-1:0] out_r;

  assign xm1 = coef_t'($signed(i_tap[0])) <<< OUT_SHIFT;
  assign x0  = coef_t'($signed(i_tap[1])) <<< OUT_SHIFT;
  assign x1  = coef_t'($signed(i_tap[2])) <<< OUT_SHIFT;
  assign x2  = coef_t'($signed(i_tap[3])) <<< OUT_SHIFT;

  // Stage 0: coefficients times six
  always_ff @(posedge i_clk) begin
    c0_r[0] <= (x0 <<< 2) + (x0 <<< 1);
    c1_r[0] <= -(xm1 <<< 1) - (x0 <<< 1) - x0 + (x1 <<< 2) + (x1 <<< 1) - x2;
    c2_r[0] <= (xm1 <<< 1) + xm1 - (x0 <<< 2) - (x0 <<< 1) + (x1 <<< 1) + x1;
    c3_r    <= -xm1 + (x0 <<< 1) + x0 - (x1 <<< 1) - x1 + x2;
  end

  // Horner steps, one multiply per stage
  assign prod3 = PROD_W'(c3_r) * $signed({1'b0, i_frac3});
  assign prod2 = PROD_W'(sum2_r) * $signed({1'b0, i_frac2});
  assign prod1 = PROD_W'(sum1_r) * $signed({1'b0, i_frac1});

  always_ff @(posedge i_clk) begin
    mul3_r  <= acc_t'(prod3 >>> FRAC_W);
    c0_r[1] <= c0_r[0];
    c1_r[1] <= c1_r[0];
    c2_r[1] <= c2_r[0];

    sum2_r  <= mul3_r + acc_t'(c2_r[1]);
    c0_r[2] <= c0_r[1];
    c1_r[2] <= c1_r[1];

    mul2_r  <= acc_t'(prod2 >>> FRAC_W);
    c0_r[3] <= c0_r[2];
    c1_r[3] <= c1_r[2];

    sum1_r  <= mul2_r + acc_t'(c1_r[3]);
    c0_r[4] <= c0_r[3];

    mul1_r  <= acc_t'(prod1 >>> FRAC_W);
    c0_r[5] <= c0_r[4];

    y6_r    <= (ACC_W + 2)'(mul1_r) + (ACC_W + 2)'(c0_r[5]);
  end

  // Divide by six with a constant multiply, then round and saturate
  assign scaled = (ACC_W + SIXTH_W + 2)'(y6_r) * (ACC_W + SIXTH_W + 2)'(SIXTH);

  always_ff @(posedge i_clk) begin
    y_r <= scaled;
  end

  assign y_round = (ACC_W + 3)'((y_r + (1 <<< (SIXTH_W - 1))) >>> SIXTH_W);

  always_comb begin
    if (y_round > (ACC_W + 3)'(2 ** (BB_W - 1) - 1)) begin
      out_nxt = BB_W'(2 ** (BB_W - 1) - 1);
    end else if (y_round < -(ACC_W + 3)'(2 ** (BB_W - 1))) begin
      out_nxt = -BB_W'(2 ** (BB_W - 1));
    end else begin
      out_nxt = BB_W'(y_round);
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_smp = out_r;

  // ASSERTIONS
  // The Lagrange weights add up to at most 1.25 in magnitude, so the output, eight times the
  // interpolated value, stays within ten times the largest tap and never saturates.
`ifndef SYNTHESIS
  localparam int LATENCY = 9;
  localparam int BOUND_TOL = 4;

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  int tap_max;

  always_comb begin
    tap_max = 0;
    for (int k = 0; k < 4; k++) begin
      if (magnitude(int'($signed(i_tap[k]))) > tap_max)
        tap_max = magnitude(int'($signed(i_tap[k])));
    end
  end

  a_output_bound :
  assert property (@(posedge i_clk) 1'b1 |=> ##(LATENCY-1) magnitude(
      int'(o_smp)
  ) <= 10 * $past(
      tap_max, LATENCY
  ) + BOUND_TOL);
`endif

endmodule
