// Three-tap Wiener equalizer on the active arm, evaluated once per bit.
module bgm_wiener
  import bgm_pkg::*;
#(
    parameter int Y_W = BB_W + 2
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic        [   15:0] i_w0,
    input  logic        [   15:0] i_w1,
    input  logic        [   15:0] i_w2,
    input  logic                  i_valid,
    input  bgm_bb_smp_t           i_smp,
    output logic                  o_valid,
    output logic signed [Y_W-1:0] o_y,
    output bgm_flags_t            o_flags
);

  localparam int SPACING = 2 * 4;  // one arm symbol, two bits at four samples per bit
  localparam int SPAN = 2 * SPACING + 1;
  localparam int CENTRE = SPACING;
  localparam int ARM_W = BB_W + 1;
  localparam int PROD_W = ARM_W + 16;
  localparam int SUM_W = PROD_W + 2;
  localparam int TAP_FRAC = 14;

  typedef logic signed [ARM_W-1:0] arm_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Q-arm values are negated so that a zero phase error gives the data bit itself.
  function automatic arm_t arm_value(input logic signed [BB_W-1:0] i,
                                     input logic signed [BB_W-1:0] q, input logic arm);
    return arm ? arm_t'(i) : -arm_t'(q);
  endfunction

  // A ripple carry is far smaller than the parallel-prefix adder the flow maps a + to, and each
  // add has a stage to itself.
  function automatic sum_t ripple_add(input sum_t a, input sum_t b);
    return sum_t'(bgm_arith_pkg::ripple_sum(bgm_arith_pkg::bgm_ripple_t'(a),
                                            bgm_arith_pkg::bgm_ripple_t'(b), 1'b0));
  endfunction

  // DELAY LINE
  bgm_bb_smp_t [SPAN-1:0] line_r;
  logic shifted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      line_r <= '0;
      shifted_r <= 1'b0;
    end else begin
      if (i_valid) line_r <= {line_r[SPAN-2:0], i_smp};
      shifted_r <= i_valid;
    end
  end

  // SPAN FLAGS
  bgm_flags_t span_flags;
  logic centre_arm;
  logic epoch_pend_r;
  logic epoch_pend_nxt;

  // An epoch sample between strobes would be dropped with its sample, so it is held and put on the
  // next bit. The frame synchronizer needs it to finish the commit.
  always_comb begin
    span_flags = line_r[CENTRE].flags;
    for (int k = 0; k < SPAN; k++) begin
      span_flags.ovr = span_flags.ovr | line_r[k].flags.ovr;
      span_flags.gap = span_flags.gap | line_r[k].flags.gap;
      span_flags.lowq = span_flags.lowq | line_r[k].flags.lowq;
      span_flags.parity = span_flags.parity | line_r[k].flags.parity;
      span_flags.excursion = span_flags.excursion | line_r[k].flags.excursion;
    end
    span_flags.epoch = line_r[CENTRE].flags.epoch || epoch_pend_r;
    centre_arm = line_r[CENTRE].flags.arm;

    epoch_pend_nxt = epoch_pend_r;
    if (shifted_r) begin
      epoch_pend_nxt = span_flags.epoch && !line_r[CENTRE].flags.strobe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) epoch_pend_r <= 1'b0;
    else epoch_pend_r <= epoch_pend_nxt;
  end

  // EQUALIZER
  // Bits are at least three clocks apart, so one multiplier takes the three taps in turn: the centre
  // in the strobe cycle, then the early and the late tap from copies taken in that cycle. The
  // accumulator starts from the rounding constant.
  logic [3:0] valid_r;  // centre product, early product, late product, output
  logic [3:0] valid_nxt;
  logic start;
  arm_t early_r, late_r;
  logic [15:0] w0_r, w2_r;
  arm_t mul_a;
  logic [15:0] mul_b;
  logic signed [PROD_W-1:0] prod;
  logic signed [PROD_W-1:0] prod_r;
  sum_t acc_r;
  sum_t acc_nxt;
  sum_t total;
  sum_t rounded;
  logic overflow;
  bgm_flags_t [3:0] flags_r;
  logic signed [Y_W-1:0] y_r;

  assign start = shifted_r && line_r[CENTRE].flags.strobe;

  always_comb begin
    valid_nxt = {valid_r[2:0], shifted_r && line_r[CENTRE].flags.strobe};
    if (i_clear) valid_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  always_comb begin
    if (valid_r[0]) begin
      mul_a = early_r;
      mul_b = w0_r;
    end else if (valid_r[1]) begin
      mul_a = late_r;
      mul_b = w2_r;
    end else begin
      mul_a = arm_value(line_r[CENTRE].i, line_r[CENTRE].q, centre_arm);
      mul_b = i_w1;
    end
  end

  bgm_mul #(
      .A_W(ARM_W),
      .B_W(16)
  ) u_mul (
      .i_a(mul_a),
      .i_b(mul_b),
      .o_p(prod)
  );

  always_comb begin
    total = ripple_add(acc_r, sum_t'(prod_r));
    acc_nxt = start ? sum_t'(1) <<< (TAP_FRAC - 1) : total;
    rounded = total >>> TAP_FRAC;
    overflow = rounded[SUM_W-1:Y_W-1] != {(SUM_W - Y_W + 1) {rounded[SUM_W-1]}};
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      early_r <= arm_value(line_r[2*SPACING].i, line_r[2*SPACING].q, centre_arm);
      late_r <= arm_value(line_r[0].i, line_r[0].q, centre_arm);
      w0_r <= i_w0;
      w2_r <= i_w2;
    end
    prod_r <= prod;
    acc_r  <= acc_nxt;
    if (overflow) y_r <= rounded[SUM_W-1] ? {1'b1, {(Y_W - 1) {1'b0}}} : {1'b0, {(Y_W - 1) {1'b1}}};
    else y_r <= rounded[Y_W-1:0];
    flags_r <= {flags_r[2:0], span_flags};
  end

  assign o_valid = valid_r[3];
  assign o_y = y_r;
  assign o_flags = flags_r[3];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_y_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_y));
  a_bit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid |=> !o_valid ##1 !o_valid);
  a_multiplier_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) start |=> !start ##1 !start);
`endif

endmodule
