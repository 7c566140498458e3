// Halfband FIR decimating by two with constant coefficients.
module bgm_halfband
  import bgm_pkg::*;
#(
    parameter int TAPS = 11,
    parameter int COEF_W = 16,
    parameter int FRAC_W = 15,
    parameter int HALF = (TAPS - 1) / 2,
    parameter logic [HALF:0][COEF_W-1:0] COEF = '0  // centre tap first
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_valid,
    input  bgm_fe_smp_t i_smp,
    output logic        o_valid,
    output bgm_fe_smp_t o_smp
);

  localparam int PRE_W = FE_W + 1;
  localparam int PROD_W = PRE_W + COEF_W;
  localparam int NPROD = HALF + 1;
  localparam int NSUM1 = (NPROD + 1) / 2;
  localparam int NSUM2 = (NSUM1 + 1) / 2;
  localparam int SUM_W = PROD_W + 3;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // DELAY LINE AND PRE-ADD
  logic fire_r;
  pre_t pre_i_r[NPROD];
  pre_t pre_q_r[NPROD];
  bgm_flags_t flags_p1_r;

  bgm_fir_front #(
      .TAPS (TAPS),
      .NPRE (NPROD),
      .PRE_W(PRE_W)
  ) u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (i_valid),
      .i_smp       (i_smp),
      .o_fire      (fire_r),
      .o_pre_i     (pre_i_r),
      .o_pre_q     (pre_q_r),
      .o_span_flags(flags_p1_r)
  );

  // MULTIPLY
  prod_t prod_i_r[NPROD];
  prod_t prod_q_r[NPROD];
  bgm_flags_t flags_p2_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NPROD; k++) begin
      prod_i_r[k] <= pre_i_r[k] * $signed(COEF[k]);
      prod_q_r[k] <= pre_q_r[k] * $signed(COEF[k]);
    end
    flags_p2_r <= flags_p1_r;
  end

  // ADDER TREE
  sum_t sum1_i_r[NSUM1];
  sum_t sum1_q_r[NSUM1];
  sum_t sum2_i_r[NSUM2];
  sum_t sum2_q_r[NSUM2];
  sum_t total_i;
  sum_t total_q;
  sum_t total_i_r;
  sum_t total_q_r;
  bgm_flags_t flags_p5_r;
  bgm_flags_t flags_p3_r;
  bgm_flags_t flags_p4_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NSUM1; k++) begin
      sum1_i_r[k] <= SUM_W'(prod_i_r[2*k]);
      sum1_q_r[k] <= SUM_W'(prod_q_r[2*k]);
      if (2 * k + 1 < NPROD) begin
        sum1_i_r[k] <= SUM_W'(prod_i_r[2*k]) + SUM_W'(prod_i_r[2*k+1]);
        sum1_q_r[k] <= SUM_W'(prod_q_r[2*k]) + SUM_W'(prod_q_r[2*k+1]);
      end
    end
    for (int k = 0; k < NSUM2; k++) begin
      sum2_i_r[k] <= sum1_i_r[2*k];
      sum2_q_r[k] <= sum1_q_r[2*k];
      if (2 * k + 1 < NSUM1) begin
        sum2_i_r[k] <= sum1_i_r[2*k] + sum1_i_r[2*k+1];
        sum2_q_r[k] <= sum1_q_r[2*k] + sum1_q_r[2*k+1];
      end
    end
    flags_p3_r <= flags_p2_r;
    flags_p4_r <= flags_p3_r;
  end

  always_comb begin
    total_i = sum_t'(1) <<< (FRAC_W - 1);
    total_q = sum_t'(1) <<< (FRAC_W - 1);
    for (int k = 0; k < NSUM2; k++) begin
      total_i = total_i + sum2_i_r[k];
      total_q = total_q + sum2_q_r[k];
    end
  end

  // ROUND, REGISTER, SATURATE
  logic [5:0] valid_r;
  bgm_fe_smp_t out_r;

  typedef bgm_arith_pkg::bgm_front#(SUM_W, FRAC_W) front;

  always_ff @(posedge i_clk) begin
    total_i_r   <= total_i;
    total_q_r   <= total_q;
    flags_p5_r  <= flags_p4_r;
    out_r.i     <= front::saturate(total_i_r);
    out_r.q     <= front::saturate(total_q_r);
    out_r.flags <= flags_p5_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[4:0], fire_r};
    end
  end

  assign o_valid = valid_r[5];
  assign o_smp   = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (TAPS % 2 == 1)
    else $fatal(1, "TAPS must be odd");
    assert (NSUM2 <= 2)
    else $fatal(1, "adder tree holds at most eight products");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
