// Carrier recovery with the C0 filter, Costas detector, loop delay and gains, and lock detectors.
module bgm_carrier
  import bgm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    input  bgm_rcfg_t            i_rcfg,
    input  logic                 i_cfg_load,
    input  logic                 i_valid,
    input  bgm_bb_smp_t          i_smp,
    output logic                 o_c0_valid,
    output bgm_bb_smp_t          o_c0,
    input  logic                 i_nco_valid,
    output bgm_car_corr_t        o_corr,
    input  logic                 i_mode,
    input  logic                 i_gear,
    input  logic                 i_freeze,
    input  logic                 i_replay_hold,
    input  logic                 i_lock_en,
    output logic                 o_lock,
    output logic                 o_err_valid,  // top-level probe and unit bench
    output logic signed   [15:0] o_err         // top-level probe and unit bench
);

  localparam int ERR_W = BB_W + 2;

  // ACTIVE CONFIGURATION
  // Loaded as the epoch sample enters and during reset. The loop and lock stages take their
  // own copies from it when the same sample reaches them, or one cycle after i_cfg_load.
  bgm_rcfg_t cfg_r;
  logic cfg_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_load || (i_valid && i_smp.flags.epoch)) cfg_r <= i_rcfg;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfg_load_r <= 1'b0;
    else cfg_load_r <= i_cfg_load;
  end

  // C0 FILTER
  logic filt_valid;
  bgm_bb_smp_t filt_smp;

  bgm_c0_filter u_c0_filter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_taps (cfg_r.c0_taps),
      .i_valid(i_valid),
      .i_smp  (i_smp),
      .o_valid(filt_valid),
      .o_smp  (filt_smp)
  );

  // ARM PARITY AND DETECTOR
  logic excursion;
  logic err_valid;
  logic signed [ERR_W-1:0] err;
  bgm_flags_t err_flags;
  logic quiet;
  logic parity_freeze;

  assign parity_freeze = i_freeze && (!filt_smp.flags.present || quiet);

  bgm_costas #(
      .ERR_W(ERR_W)
  ) u_costas (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_valid      (filt_valid),
      .i_smp        (filt_smp),
      .i_mode       (i_mode),
      .i_freeze     (parity_freeze),
      .i_excursion  (excursion),
      .o_c0_valid   (o_c0_valid),
      .o_c0         (o_c0),
      .o_err_valid  (err_valid),
      .o_err        (err),
      .o_err_flags  (err_flags),
      .o_probe_valid(o_err_valid),
      .o_probe      (o_err)
  );

  // LOOP FILTER
  bgm_carrier_loop #(
      .ERR_W(ERR_W)
  ) u_loop (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_cfg_load (cfg_load_r),
      .i_cfg      (cfg_r),
      .i_valid    (err_valid),
      .i_err      (err),
      .i_flags    (err_flags),
      .i_mode     (i_mode),
      .i_gear     (i_gear),
      .i_freeze   (i_freeze),
      .i_quiet    (quiet),
      .i_hold     (i_replay_hold),
      .i_nco_valid(i_nco_valid),
      .o_corr     (o_corr),
      .i_c0_valid (filt_valid),
      .o_excursion(excursion)
  );

  // LOCK DETECTOR
  // Strobes are dropped during a replay hold so that the detector keeps its level. The epoch
  // flag still passes because it loads the detector configuration.
  bgm_bb_smp_t lock_smp;

  always_comb begin
    lock_smp = o_c0;
    lock_smp.flags.strobe = o_c0.flags.strobe && !i_replay_hold;
  end

  logic judged;
  logic verdict_valid;
  logic verdict_quiet;

  assign judged = o_c0_valid && lock_smp.flags.strobe;

  bgm_phase_lock u_lock (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_cfg_load(cfg_load_r),
      .i_cfg     (cfg_r.car_lock),
      .i_valid   (o_c0_valid),
      .i_smp     (lock_smp),
      .i_enable  (i_lock_en),
      .o_lock    (o_lock),
      .o_quiet   (verdict_quiet),
      .o_judged  (verdict_valid)
  );

  // LEVEL FLOOR FOR HOLD
  // The floor verdict reaches the loop through a FIFO primed with two verdicts, popped by each
  // judged strobe as its error enters the loop. The loop then sees the verdict of the strobe two
  // judged strobes back at any spacing of the samples, which the lock pipeline always delivers.
  localparam int VERDICT_DEPTH = 4;
  localparam int VERDICT_PRIME = 2;
  localparam int VERDICT_CW = $clog2(VERDICT_DEPTH + 1);
  localparam int VERDICT_AW = $clog2(VERDICT_DEPTH);

  logic [VERDICT_DEPTH-1:0] verdict_r;  // head in bit 0
  logic [VERDICT_DEPTH-1:0] verdict_nxt;
  logic [VERDICT_CW-1:0] verdict_count_r;
  logic [VERDICT_CW-1:0] verdict_count_nxt;
  logic judged_err_r;
  logic verdict_pop;
  logic quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) judged_err_r <= 1'b0;
    else judged_err_r <= judged;
  end

  assign verdict_pop = judged_err_r && err_valid;

  always_comb begin
    verdict_nxt = verdict_r;
    verdict_count_nxt = verdict_count_r;
    if (verdict_pop) begin
      verdict_nxt = verdict_nxt >> 1;
      verdict_count_nxt = verdict_count_nxt - 1'b1;
    end
    if (verdict_valid) begin
      verdict_nxt[verdict_count_nxt[VERDICT_AW-1:0]] = verdict_quiet;
      verdict_count_nxt = verdict_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      verdict_r <= '1;
      verdict_count_r <= VERDICT_CW'(VERDICT_PRIME);
      quiet_r <= 1'b1;
    end else begin
      verdict_r <= verdict_nxt;
      verdict_count_r <= verdict_count_nxt;
      if (verdict_pop) quiet_r <= verdict_r[0];
    end
  end

  assign quiet = quiet_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_epoch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_valid && i_smp.flags.epoch |-> !(o_c0_valid && o_c0.flags.epoch));
  a_lock_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_lock, o_c0_valid, o_err_valid}
  ));
  a_verdict_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      verdict_pop |-> verdict_count_r != '0);
  a_verdict_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      verdict_valid |-> verdict_count_r != VERDICT_CW'(VERDICT_DEPTH) || verdict_pop);
  a_verdict_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      judged_err_r |-> err_valid && err_flags.strobe);
`endif

endmodule
