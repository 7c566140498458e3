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
  logic [3:0] valid_r;  // product, partial sum, sum, output
  logic [3:0] valid_nxt;
  logic signed [PROD_W-1:0] prod_early_r, prod_centre_r, prod_late_r;
  sum_t outer_r, centre_r, total_r;
  bgm_flags_t [3:0] flags_r;
  logic signed [Y_W-1:0] y_r;
  sum_t rounded;

  always_comb begin
    valid_nxt = {valid_r[2:0], shifted_r && line_r[CENTRE].flags.strobe};
    if (i_clear) valid_nxt = '0;
    rounded = (total_r + (sum_t'(1) <<< (TAP_FRAC - 1))) >>> TAP_FRAC;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    prod_early_r <= arm_value(line_r[2*SPACING].i, line_r[2*SPACING].q, centre_arm) * $signed(i_w0);
    prod_centre_r <= arm_value(line_r[CENTRE].i, line_r[CENTRE].q, centre_arm) * $signed(i_w1);
    prod_late_r <= arm_value(line_r[0].i, line_r[0].q, centre_arm) * $signed(i_w2);
    outer_r <= sum_t'(prod_early_r) + sum_t'(prod_late_r);
    centre_r <= sum_t'(prod_centre_r);
    total_r <= outer_r + centre_r;
    if (rounded > sum_t'(2 ** (Y_W - 1) - 1)) y_r <= {1'b0, {(Y_W - 1) {1'b1}}};
    else if (rounded < -sum_t'(2 ** (Y_W - 1))) y_r <= {1'b1, {(Y_W - 1) {1'b0}}};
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
`endif

endmodule
