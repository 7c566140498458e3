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
  localparam int FILL_W = $clog2(TAPS + 1);
  localparam bgm_flags_t OR_MASK = '{
      ovr: 1'b1,
      gap: 1'b1,
      lowq: 1'b1,
      parity: 1'b1,
      excursion: 1'b1,
      default: 1'b0
  };

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // DELAY LINE
  logic signed [  FE_W-1:0] line_i_r    [TAPS];
  logic signed [  FE_W-1:0] line_q_r    [TAPS];
  bgm_flags_t               line_flags_r[TAPS];
  logic        [FILL_W-1:0] fill_r;
  logic        [FILL_W-1:0] fill_nxt;
  logic                     phase_r;
  logic                     phase_nxt;
  logic                     fire_r;
  logic                     fire_nxt;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      line_i_r[0] <= i_smp.i;
      line_q_r[0] <= i_smp.q;
      line_flags_r[0] <= i_smp.flags & OR_MASK;
      for (int k = 1; k < TAPS; k++) begin
        line_i_r[k] <= line_i_r[k-1];
        line_q_r[k] <= line_q_r[k-1];
        line_flags_r[k] <= line_flags_r[k-1];
      end
    end
  end

  // Outputs start once the line holds TAPS samples taken after the flush.
  always_comb begin
    fill_nxt  = fill_r;
    phase_nxt = phase_r;
    fire_nxt  = 1'b0;
    if (i_valid) begin
      phase_nxt = ~phase_r;
      if (fill_r != FILL_W'(TAPS)) begin
        fill_nxt = fill_r + 1'b1;
      end
      fire_nxt = phase_r && (fill_nxt == FILL_W'(TAPS));
    end
    if (i_flush) begin
      fill_nxt  = '0;
      phase_nxt = 1'b0;
      fire_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r  <= '0;
      phase_r <= 1'b0;
      fire_r  <= 1'b0;
    end else begin
      fill_r  <= fill_nxt;
      phase_r <= phase_nxt;
      fire_r  <= fire_nxt;
    end
  end

  // PRE-ADD SYMMETRIC PAIRS
  pre_t pre_i_r[NPROD];
  pre_t pre_q_r[NPROD];
  bgm_flags_t flags_p1_r;
  bgm_flags_t span_flags;

  always_comb begin
    span_flags = '0;
    for (int k = 0; k < TAPS; k++) begin
      span_flags = span_flags | line_flags_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire_r) begin
      pre_i_r[0] <= PRE_W'(line_i_r[HALF]);
      pre_q_r[0] <= PRE_W'(line_q_r[HALF]);
      for (int k = 1; k <= HALF; k++) begin
        pre_i_r[k] <= PRE_W'(line_i_r[HALF-k]) + PRE_W'(line_i_r[HALF+k]);
        pre_q_r[k] <= PRE_W'(line_q_r[HALF-k]) + PRE_W'(line_q_r[HALF+k]);
      end
      flags_p1_r <= span_flags;
    end
  end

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

  function automatic logic signed [FE_W-1:0] saturate(input sum_t value);
    sum_t shifted;
    shifted = value >>> FRAC_W;
    if (shifted > sum_t'(2 ** (FE_W - 1) - 1)) begin
      return {1'b0, {(FE_W - 1) {1'b1}}};
    end else if (shifted < -sum_t'(2 ** (FE_W - 1))) begin
      return {1'b1, {(FE_W - 1) {1'b0}}};
    end
    return shifted[FE_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    total_i_r   <= total_i;
    total_q_r   <= total_q;
    flags_p5_r  <= flags_p4_r;
    out_r.i     <= saturate(total_i_r);
    out_r.q     <= saturate(total_q_r);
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

  // A decimate-by-two filter never fires on consecutive clocks.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire_r |=> !fire_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
