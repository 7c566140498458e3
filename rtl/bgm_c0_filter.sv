// Programmable symmetric C0 matched filter on both arms at four samples per bit.
module bgm_c0_filter
  import bgm_pkg::*;
#(
    parameter int TAPS = C0_TAPS  // fewer only for a reduced layout, which uses the centre taps
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    input  logic        [C0_COEFS-1:0][15:0] i_taps,
    input  logic                             i_valid,
    input  bgm_bb_smp_t                      i_smp,
    output logic                             o_valid,
    output bgm_bb_smp_t                      o_smp
);

  localparam int CENTRE = TAPS / 2;
  localparam int COEFS = CENTRE + 1;
  localparam int FIRST_COEF = C0_COEFS - COEFS;
  localparam int PRE_W = BB_W + 1;
  localparam int PROD_W = PRE_W + 16;
  localparam int N1 = (COEFS + 1) / 2;
  localparam int N2 = (N1 + 1) / 2;
  localparam int N3 = (N2 + 1) / 2;
  localparam int N4 = (N3 + 1) / 2;
  localparam int SUM_W = PROD_W + 4;
  localparam int OUT_SHIFT = 15;
  localparam int ROUND_W = SUM_W - OUT_SHIFT;
  localparam int STAGES = 7;  // product, four adder levels, round, saturate

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  // Sticky flags are ORed over the span, the others come from the centre tap.
  function automatic bgm_flags_t span_flags(input bgm_flags_t centre,
                                            input bgm_flags_t [TAPS-1:0] line);
    bgm_flags_t f;
    f = centre;
    for (int k = 0; k < TAPS; k++) begin
      f.ovr = f.ovr | line[k].ovr;
      f.gap = f.gap | line[k].gap;
      f.lowq = f.lowq | line[k].lowq;
      f.parity = f.parity | line[k].parity;
      f.excursion = f.excursion | line[k].excursion;
    end
    return f;
  endfunction

  function automatic logic [BB_W-1:0] saturate(input round_t value);
    if (value > round_t'(2 ** (BB_W - 1) - 1)) return {1'b0, {(BB_W - 1) {1'b1}}};
    if (value < -round_t'(2 ** (BB_W - 1))) return {1'b1, {(BB_W - 1) {1'b0}}};
    return value[BB_W-1:0];
  endfunction

  // Every add of the filter has a whole stage to itself, so it is a ripple carry. Narrower
  // operands are sign-extended in.
  function automatic sum_t ripple_add(input sum_t a, input sum_t b);
    return sum_t'(bgm_arith_pkg::ripple_sum(bgm_arith_pkg::ripple_t'(a), bgm_arith_pkg::ripple_t'(b), 1'b0));
  endfunction

  // DELAY LINE AND PRE-ADDER
  // The pre-adder reads the line as it stands after the shift and is registered with it, so a
  // sample meets the taps in the cycle after it enters, as it did before folding. The oldest sample
  // is never stored, it is folded while it shifts out of line_i_r[TAPS-2].
  logic [TAPS-2:0][BB_W-1:0] line_i_r;
  logic [TAPS-2:0][BB_W-1:0] line_q_r;
  bgm_flags_t [TAPS-1:0] line_flags_r;
  logic [TAPS-1:0][BB_W-1:0] window_i;
  logic [TAPS-1:0][BB_W-1:0] window_q;
  logic [COEFS-1:0][PRE_W-1:0] pre_i_nxt;
  logic [COEFS-1:0][PRE_W-1:0] pre_q_nxt;
  logic [COEFS-1:0][PRE_W-1:0] pre_i_r;
  logic [COEFS-1:0][PRE_W-1:0] pre_q_r;

  assign window_i = {line_i_r, i_smp.i};
  assign window_q = {line_q_r, i_smp.q};

  always_comb begin
    for (int k = 0; k < CENTRE; k++) begin
      pre_i_nxt[k] =
          PRE_W'(ripple_add(sum_t'($signed(window_i[k])), sum_t'($signed(window_i[TAPS-1-k]))));
      pre_q_nxt[k] =
          PRE_W'(ripple_add(sum_t'($signed(window_q[k])), sum_t'($signed(window_q[TAPS-1-k]))));
    end
    pre_i_nxt[CENTRE] = {window_i[CENTRE][BB_W-1], window_i[CENTRE]};
    pre_q_nxt[CENTRE] = {window_q[CENTRE][BB_W-1], window_q[CENTRE]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      line_i_r <= '0;
      line_q_r <= '0;
      line_flags_r <= '0;
      pre_i_r <= '0;
      pre_q_r <= '0;
    end else if (i_valid) begin
      line_i_r <= window_i[TAPS-2:0];
      line_q_r <= window_q[TAPS-2:0];
      line_flags_r <= {line_flags_r[TAPS-2:0], i_smp.flags};
      pre_i_r <= pre_i_nxt;
      pre_q_r <= pre_q_nxt;
    end
  end

  // VALID PIPELINE
  logic [STAGES:0] valid_r;
  logic [STAGES:0] valid_nxt;

  always_comb begin
    valid_nxt = {valid_r[STAGES-1:0], i_valid};
    if (i_clear) valid_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  // PRODUCTS
  logic signed [COEFS-1:0][PROD_W-1:0] prod_i_nxt;
  logic signed [COEFS-1:0][PROD_W-1:0] prod_q_nxt;
  logic signed [COEFS-1:0][PROD_W-1:0] prod_i_r;
  logic signed [COEFS-1:0][PROD_W-1:0] prod_q_r;

  for (genvar k = 0; k < COEFS; k++) begin : g_tap
    bgm_mul #(
        .A_W(PRE_W),
        .B_W(16)
    ) u_mul_i (
        .i_a(pre_i_r[k]),
        .i_b(i_taps[FIRST_COEF+k]),
        .o_p(prod_i_nxt[k])
    );

    bgm_mul #(
        .A_W(PRE_W),
        .B_W(16)
    ) u_mul_q (
        .i_a(pre_q_r[k]),
        .i_b(i_taps[FIRST_COEF+k]),
        .o_p(prod_q_nxt[k])
    );
  end

  // ADDER TREE
  sum_t [N1-1:0] sum1_i_r, sum1_q_r, sum1_i_nxt, sum1_q_nxt;
  sum_t [N2-1:0] sum2_i_r, sum2_q_r, sum2_i_nxt, sum2_q_nxt;
  sum_t [N3-1:0] sum3_i_r, sum3_q_r, sum3_i_nxt, sum3_q_nxt;
  sum_t [N4-1:0] sum4_i_r, sum4_q_r, sum4_i_nxt, sum4_q_nxt;

  always_comb begin
    for (int k = 0; k < N1; k++) begin
      sum1_i_nxt[k] = sum_t'($signed(prod_i_r[2*k]));
      sum1_q_nxt[k] = sum_t'($signed(prod_q_r[2*k]));
      if (2 * k + 1 < COEFS) begin
        sum1_i_nxt[k] = ripple_add(sum1_i_nxt[k], sum_t'($signed(prod_i_r[2*k+1])));
        sum1_q_nxt[k] = ripple_add(sum1_q_nxt[k], sum_t'($signed(prod_q_r[2*k+1])));
      end
    end
    for (int k = 0; k < N2; k++) begin
      sum2_i_nxt[k] = sum1_i_r[2*k];
      sum2_q_nxt[k] = sum1_q_r[2*k];
      if (2 * k + 1 < N1) begin
        sum2_i_nxt[k] = ripple_add(sum2_i_nxt[k], sum1_i_r[2*k+1]);
        sum2_q_nxt[k] = ripple_add(sum2_q_nxt[k], sum1_q_r[2*k+1]);
      end
    end
    for (int k = 0; k < N3; k++) begin
      sum3_i_nxt[k] = sum2_i_r[2*k];
      sum3_q_nxt[k] = sum2_q_r[2*k];
      if (2 * k + 1 < N2) begin
        sum3_i_nxt[k] = ripple_add(sum3_i_nxt[k], sum2_i_r[2*k+1]);
        sum3_q_nxt[k] = ripple_add(sum3_q_nxt[k], sum2_q_r[2*k+1]);
      end
    end
    for (int k = 0; k < N4; k++) begin
      sum4_i_nxt[k] = sum3_i_r[2*k];
      sum4_q_nxt[k] = sum3_q_r[2*k];
      if (2 * k + 1 < N3) begin
        sum4_i_nxt[k] = ripple_add(sum4_i_nxt[k], sum3_i_r[2*k+1]);
        sum4_q_nxt[k] = ripple_add(sum4_q_nxt[k], sum3_q_r[2*k+1]);
      end
    end
  end

  // ROUNDING
  localparam sum_t HALF = sum_t'(1) <<< (OUT_SHIFT - 1);

  round_t round_i_nxt;
  round_t round_q_nxt;
  round_t round_i_r;
  round_t round_q_r;

  always_comb begin
    round_i_nxt = round_t'(ripple_add(sum4_i_r[0], HALF) >>> OUT_SHIFT);
    round_q_nxt = round_t'(ripple_add(sum4_q_r[0], HALF) >>> OUT_SHIFT);
  end

  // FLAG PIPELINE
  bgm_flags_t [STAGES-2:0] flags_r;
  bgm_flags_t [STAGES-2:0] flags_nxt;

  always_comb begin
    flags_nxt = {flags_r[STAGES-3:0], span_flags(line_flags_r[CENTRE], line_flags_r)};
  end

  // DATAPATH REGISTERS
  bgm_bb_smp_t out_nxt;
  bgm_bb_smp_t out_r;

  always_comb begin
    out_nxt.i = saturate(round_i_r);
    out_nxt.q = saturate(round_q_r);
    out_nxt.flags = flags_r[STAGES-2];
  end

  always_ff @(posedge i_clk) begin
    prod_i_r <= prod_i_nxt;
    prod_q_r <= prod_q_nxt;
    sum1_i_r <= sum1_i_nxt;
    sum1_q_r <= sum1_q_nxt;
    sum2_i_r <= sum2_i_nxt;
    sum2_q_r <= sum2_q_nxt;
    sum3_i_r <= sum3_i_nxt;
    sum3_q_r <= sum3_q_nxt;
    sum4_i_r <= sum4_i_nxt;
    sum4_q_r <= sum4_q_nxt;
    round_i_r <= round_i_nxt;
    round_q_r <= round_q_nxt;
    flags_r <= flags_nxt;
    out_r <= out_nxt;
  end

  assign o_valid = valid_r[STAGES];
  assign o_smp   = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_coefs_fold :
    assert (C0_TAPS % 2 == 1 && C0_COEFS == C0_TAPS / 2 + 1)
    else $fatal(1, "C0_COEFS must be C0_TAPS / 2 + 1 for an odd C0_TAPS");
    a_taps_fit :
    assert (TAPS % 2 == 1 && TAPS >= 3 && TAPS <= C0_TAPS && N4 == 1)
    else $fatal(1, "TAPS must be odd, from 3 to C0_TAPS");
  end
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> valid_r == '0);
`endif

endmodule
