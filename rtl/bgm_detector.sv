// Bit detector with the Wiener equalizer, soft decisions and the low-quality flag.
module bgm_detector
  import bgm_pkg::*;
#(
    parameter int DELAY = 32,  // bits held so that the quality flag covers a fade onset
    parameter int HANGOVER = 16  // bits flagged after the last low-quality bit
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    /* verilator lint_off UNUSEDSIGNAL */  // only the detector fields are used
    input  bgm_rcfg_t          i_rcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_cfg_load,
    input  logic               i_valid,
    input  bgm_bb_smp_t        i_smp,
    input  logic               i_freeze,
    output logic               o_valid,
    output bgm_bit_t           o_bit,
    output logic        [15:0] o_ebn0
);

  localparam int Y_W = BB_W + 2;
  localparam int SINCE_W = $clog2(DELAY + HANGOVER + 2);
  localparam int FILL_W = $clog2(DELAY + 1);

  // ACTIVE CONFIGURATION
  logic [15:0] w0_r, w1_r, w2_r;
  logic [7:0] q_thresh_r;
  logic [3:0] shift_r;
  logic soft_fixed_r;
  logic [7:0] qual_floor_r;
  logic [8:0] qual_leave_r;  // floor plus hysteresis
  logic [3:0] qual_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_load || (i_valid && i_smp.flags.epoch)) begin
      w0_r <= i_rcfg.wiener_w0;
      w1_r <= i_rcfg.wiener_w1;
      w2_r <= i_rcfg.wiener_w2;
      q_thresh_r <= i_rcfg.q_thresh;
      shift_r <= i_rcfg.ebn0_shift;
      soft_fixed_r <= i_rcfg.soft_fixed;
      qual_floor_r <= i_rcfg.qual_floor;
      qual_leave_r <= 9'(i_rcfg.qual_floor) + 9'(i_rcfg.qual_hyst);
      qual_window_r <= i_rcfg.qual_window;
    end
  end

  // PARITY FREEZE
  // In HOLD a parity change on a sample without signal comes from noise, so its flag is dropped
  // there. Such bits still carry notrack, which HOLD sets on every sample.
  bgm_bb_smp_t smp;

  always_comb begin
    smp = i_smp;
    if (i_freeze && !i_smp.flags.present) smp.flags.parity = 1'b0;
  end

  // EQUALIZER
  logic y_valid;
  logic signed [Y_W-1:0] y;
  bgm_flags_t y_flags;

  bgm_wiener #(
      .Y_W(Y_W)
  ) u_wiener (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_w0   (w0_r),
      .i_w1   (w1_r),
      .i_w2   (w2_r),
      .i_valid(i_valid),
      .i_smp  (smp),
      .o_valid(y_valid),
      .o_y    (y),
      .o_flags(y_flags)
  );

  // DECISIONS
  logic bit_valid;
  logic signed [SOFT_W-1:0] soft_value;
  bgm_flags_t bit_flags;
  logic low;

  bgm_ebn0 #(
      .Y_W(Y_W)
  ) u_ebn0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_shift      (shift_r),
      .i_q_thresh   (q_thresh_r),
      .i_soft_fixed (soft_fixed_r),
      .i_qual_floor (qual_floor_r),
      .i_qual_leave (qual_leave_r),
      .i_qual_window(qual_window_r),
      .i_valid      (y_valid),
      .i_y          (y),
      .i_flags      (y_flags),
      .o_valid      (bit_valid),
      .o_soft       (soft_value),
      .o_flags      (bit_flags),
      .o_low        (low),
      .o_ebn0       (o_ebn0)
  );

  // BIT DELAY
  bgm_bit_t [DELAY-1:0] line_r;
  logic [FILL_W-1:0] fill_r;
  logic [SINCE_W-1:0] since_r;
  logic [SINCE_W-1:0] since_nxt;
  logic out_valid_r;
  bgm_bit_t out_r;
  bgm_bit_t oldest;
  bgm_bit_t newest;
  logic present_seen_r;  // a bit with present has entered since reset or clear
  logic present_seen_nxt;

  // A bit read without signal is flagged whatever the two tests say, because the loops can hold
  // lock on noise long after the amplitude test has stopped. Until a present bit has been seen the
  // flag is ignored, since a signal that was already there when the presence detector was cleared
  // never raises it.
  always_comb begin
    since_nxt = since_r;
    if (low) since_nxt = '0;
    else if (since_r != '1) since_nxt = since_r + 1'b1;
    present_seen_nxt = present_seen_r || bit_flags.present;
    oldest = line_r[DELAY-1];
    if (since_nxt <= SINCE_W'(DELAY + HANGOVER)) oldest.flags.lowq = 1'b1;
    if (present_seen_nxt && !oldest.flags.present) oldest.flags.lowq = 1'b1;
    newest.soft_value = soft_value;
    newest.flags = bit_flags;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fill_r <= '0;
      since_r <= '1;
      present_seen_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= bit_valid && fill_r == FILL_W'(DELAY);
      if (bit_valid) begin
        since_r <= since_nxt;
        present_seen_r <= present_seen_nxt;
        if (fill_r != FILL_W'(DELAY)) fill_r <= fill_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bit_valid) begin
      line_r <= {line_r[DELAY-2:0], newest};
      out_r  <= oldest;
    end
  end

  assign o_valid = out_valid_r;
  assign o_bit   = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  a_bit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_bit));
  a_one_bit_per_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || since_reset_r < 1)
      o_valid |-> $past(bit_valid));
  a_absent_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_valid && present_seen_r && !o_bit.flags.present |-> o_bit.flags.lowq);
`endif

endmodule
