// Cubic Lagrange interpolator in Farrow form, one complex output per clock.
module bgm_farrow_interp
  import bgm_pkg::*;
#(
    parameter int FRAC_W = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    input  logic                                 i_valid,
    input  logic signed [       3:0][RING_W-1:0] i_tap_i,  // positions -1, 0, 1, 2
    input  logic signed [       3:0][RING_W-1:0] i_tap_q,
    input  logic        [FRAC_W-1:0]             i_frac,
    input  bgm_flags_t                           i_flags,
    output logic                                 o_valid,
    output bgm_bb_smp_t                          o_smp
);

  localparam int STAGES = 8;
  localparam int OUT_SHIFT = 3;  // output is eight times the interpolated value
  localparam int C_W = RING_W + OUT_SHIFT + 4;  // six times a coefficient
  localparam int ACC_W = C_W + 1;
  localparam int PROD_W = ACC_W + FRAC_W + 1;
  localparam int SIXTH_W = 16;
  localparam logic signed [SIXTH_W+1:0] SIXTH = 18'sd10923;  // round(2^16 / 6)

  typedef logic signed [C_W-1:0] coef_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // VALID AND FLAG PIPE
  logic [STAGES-1:0] valid_r;
  bgm_flags_t flags_r[STAGES];
  logic [FRAC_W-1:0] frac_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r[0] <= i_flags;
    frac_r[0]  <= i_frac;
    for (int s = 1; s < STAGES; s++) begin
      flags_r[s] <= flags_r[s-1];
      frac_r[s]  <= frac_r[s-1];
    end
  end

  // ONE ARM PER COMPONENT
  logic signed [BB_W-1:0] arm_out[2];

  for (genvar a = 0; a < 2; a++) begin : g_arm
    logic signed [3:0][RING_W-1:0] tap;
    coef_t xm1;
    coef_t x0;
    coef_t x1;
    coef_t x2;
    coef_t c0_r[6];
    coef_t c1_r[4];
    coef_t c2_r[3];
    coef_t c3_r;
    acc_t sum2_r, sum1_r;
    logic signed [PROD_W-1:0] prod3, prod2, prod1;
    acc_t mul3_r, mul2_r, mul1_r;
    logic signed [ACC_W+SIXTH_W+1:0] scaled;
    logic signed [ACC_W+1:0] y6_r;
    logic signed [ACC_W+SIXTH_W+1:0] y_r;
    logic signed [ACC_W+2:0] y_round;

    assign tap = (a == 0) ? i_tap_i : i_tap_q;
    assign xm1 = coef_t'($signed(tap[0])) <<< OUT_SHIFT;
    assign x0  = coef_t'($signed(tap[1])) <<< OUT_SHIFT;
    assign x1  = coef_t'($signed(tap[2])) <<< OUT_SHIFT;
    assign x2  = coef_t'($signed(tap[3])) <<< OUT_SHIFT;

    // Stage 0: coefficients times six
    always_ff @(posedge i_clk) begin
      c0_r[0] <= (x0 <<< 2) + (x0 <<< 1);
      c1_r[0] <= -(xm1 <<< 1) - (x0 <<< 1) - x0 + (x1 <<< 2) + (x1 <<< 1) - x2;
      c2_r[0] <= (xm1 <<< 1) + xm1 - (x0 <<< 2) - (x0 <<< 1) + (x1 <<< 1) + x1;
      c3_r    <= -xm1 + (x0 <<< 1) + x0 - (x1 <<< 1) - x1 + x2;
    end

    // Horner steps, one multiply per stage
    assign prod3 = PROD_W'(c3_r) * $signed({1'b0, frac_r[0]});
    assign prod2 = PROD_W'(sum2_r) * $signed({1'b0, frac_r[2]});
    assign prod1 = PROD_W'(sum1_r) * $signed({1'b0, frac_r[4]});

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
        arm_out[a] = BB_W'(2 ** (BB_W - 1) - 1);
      end else if (y_round < -(ACC_W + 3)'(2 ** (BB_W - 1))) begin
        arm_out[a] = -BB_W'(2 ** (BB_W - 1));
      end else begin
        arm_out[a] = BB_W'(y_round);
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r[STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_smp.i     <= arm_out[0];
    o_smp.q     <= arm_out[1];
    o_smp.flags <= flags_r[STAGES-1];
  end

`ifndef SYNTHESIS
  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
