// Carrier loop gains, the loop delay line to the NCO and the phase-excursion flag.
module bgm_carrier_loop
  import bgm_pkg::*;
#(
    parameter int ERR_W = BB_W + 2,
    parameter int EXC_HOLD = 256,  // samples flagged after an excursion ends
    parameter int EXC_LAG = 16  // samples from a verdict to the C0 sample it flags, a power of two
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_cfg_load,
    /* verilator lint_off UNUSEDSIGNAL */  // only the carrier loop fields are used
    input  bgm_rcfg_t                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_valid,
    input  logic signed   [ERR_W-1:0] i_err,
    /* verilator lint_off UNUSEDSIGNAL */  // only epoch, settle and present are used
    input  bgm_flags_t                i_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_mode,
    input  logic                      i_gear,
    input  logic                      i_freeze,     // HOLD, frozen where the signal is absent
    input  logic                      i_quiet,      // lock detector level below its floor
    input  logic                      i_hold,       // integrators only
    input  logic                      i_nco_valid,  // a sample enters the NCO and takes o_corr
    output bgm_car_corr_t             o_corr,
    input  logic                      i_c0_valid,
    output logic                      o_excursion
);

  localparam int MANT_W = GAIN_MANT_W + 1;
  localparam int PROD_W = ERR_W + MANT_W;
  localparam int BASE_SHIFT = 24;  // a gain of mant * 2^(24 - shift)
  localparam int SCALED_W = PROD_W + BASE_SHIFT;
  localparam int FREQ_W = $bits(o_corr.dfreq);
  localparam int RAMP_W = $bits(o_corr.dramp);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  function automatic prod_t gain_product(input logic signed [ERR_W-1:0] err,
                                         input logic [GAIN_MANT_W-1:0] mant);
    return prod_t'(err) * prod_t'({1'b0, mant});
  endfunction

  function automatic scaled_t apply_shift(input prod_t prod, input logic [GAIN_SHIFT_W-1:0] shift);
    return (scaled_t'(prod) <<< BASE_SHIFT) >>> shift;
  endfunction

  function automatic logic signed [FREQ_W-1:0] sat_freq(input scaled_t x);
    if (x > (scaled_t'(1) <<< (FREQ_W - 1)) - 1) return {1'b0, {(FREQ_W - 1) {1'b1}}};
    if (x < -(scaled_t'(1) <<< (FREQ_W - 1))) return {1'b1, {(FREQ_W - 1) {1'b0}}};
    return x[FREQ_W-1:0];
  endfunction

  function automatic logic signed [RAMP_W-1:0] sat_ramp(input scaled_t x);
    if (x > (scaled_t'(1) <<< (RAMP_W - 1)) - 1) return {1'b0, {(RAMP_W - 1) {1'b1}}};
    if (x < -(scaled_t'(1) <<< (RAMP_W - 1))) return {1'b1, {(RAMP_W - 1) {1'b0}}};
    return x[RAMP_W-1:0];
  endfunction

  function automatic logic signed [PHASE_W-1:0] sat_word(input scaled_t x);
    if (x > (scaled_t'(1) <<< (PHASE_W - 1)) - 1) return {1'b0, {(PHASE_W - 1) {1'b1}}};
    if (x < -(scaled_t'(1) <<< (PHASE_W - 1))) return {1'b1, {(PHASE_W - 1) {1'b0}}};
    return x[PHASE_W-1:0];
  endfunction

  // ACTIVE CONFIGURATION
  bgm_gain_t kp_pull_r, ki_pull_r, kp_track_r, ki_track_r, k3_r;
  logic ramp_en_r;
  logic epoch;
  logic cfg_take;

  assign epoch = i_valid && i_flags.epoch;
  assign cfg_take = !i_rst_n || i_cfg_load || epoch;

  always_ff @(posedge i_clk) begin
    if (cfg_take) begin
      kp_pull_r <= i_cfg.car_kp_pull;
      ki_pull_r <= i_cfg.car_ki_pull;
      kp_track_r <= i_cfg.car_kp_track;
      ki_track_r <= i_cfg.car_ki_track;
      k3_r <= i_cfg.car_k3;
      ramp_en_r <= i_cfg.car_ramp_en;
    end
  end

  // The epoch sample itself already runs on the new gains.
  bgm_gain_t kp;
  bgm_gain_t ki;
  logic ramp_en;

  always_comb begin
    if (epoch) begin
      kp = i_gear ? i_cfg.car_kp_track : i_cfg.car_kp_pull;
      ki = i_gear ? i_cfg.car_ki_track : i_cfg.car_ki_pull;
      ramp_en = i_cfg.car_ramp_en;
    end else begin
      kp = i_gear ? kp_track_r : kp_pull_r;
      ki = i_gear ? ki_track_r : ki_pull_r;
      ramp_en = ramp_en_r;
    end
  end

  // LOOP DELAY
  // The delay line holds the narrow detector error and the levels that select and gate its gains.
  // The gains are applied behind it in GAIN_STAGES registers that advance with NCO samples, so
  // the line is primed GAIN_STAGES short of K and a correction from sample n still lands on
  // sample n + K at any sample spacing.
  localparam int GAIN_STAGES = 3;
  localparam int LINE_ERR_W = BB_W + 1;  // the detector error lies in -2^15 .. 2^15

  typedef struct packed {
    logic signed [LINE_ERR_W-1:0] err;
    logic gear;
    logic reload;  // gains changed from this correction on
    logic hold_phase;  // freeze
    logic hold_integ;  // freeze or settle
    logic hold_ramp;  // also without the ramp path
  } line_t;

  line_t line_in;
  line_t line_head;
  logic  line_empty;
  logic  reload_pending_r;  // i_cfg_load seen, the next entry carries the reload
  logic  absent;

  // In HOLD the loop runs on every sample that carries signal and coasts on the others. The
  // level floor covers a signal that the presence flag still shows after it has gone.
  assign absent = i_freeze && (!i_flags.present || i_quiet);

  always_comb begin
    line_in.err = LINE_ERR_W'(i_err);
    line_in.gear = i_gear;
    line_in.reload = epoch || reload_pending_r;
    line_in.hold_phase = absent;
    line_in.hold_integ = absent || i_hold || i_flags.settle;
    line_in.hold_ramp = absent || i_hold || i_flags.settle || !ramp_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reload_pending_r <= 1'b0;
    else if (i_cfg_load || (i_clear && epoch)) reload_pending_r <= 1'b1;
    else if (i_valid && !i_clear) reload_pending_r <= 1'b0;
  end

  bgm_timing_fifo #(
      .WIDTH($bits(line_t)),
      .DEPTH(LOOP_DELAY),
      .PRIME(LOOP_DELAY - GAIN_STAGES)
  ) u_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (i_valid),
      .i_data (line_in),
      .i_pop  (i_nco_valid),
      .o_head (line_head),
      .o_empty(line_empty)
  );

  // DELAYED GAINS
  // A copy of the gains follows the entries out of the delay line. It takes the active set when
  // an entry marked reload leaves, which is exact as long as the active set does not change
  // again while that entry is in the line. Epochs 32 samples apart guarantee it.
  bgm_gain_t kp_pull_late_r, ki_pull_late_r, kp_track_late_r, ki_track_late_r, k3_late_r;
  bgm_gain_t kp_late;
  bgm_gain_t ki_late;
  bgm_gain_t k3_late;
  logic late_take;

  assign late_take = i_clear || (i_nco_valid && line_head.reload);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kp_pull_late_r <= i_cfg.car_kp_pull;
      ki_pull_late_r <= i_cfg.car_ki_pull;
      kp_track_late_r <= i_cfg.car_kp_track;
      ki_track_late_r <= i_cfg.car_ki_track;
      k3_late_r <= i_cfg.car_k3;
    end else if (late_take) begin
      kp_pull_late_r <= kp_pull_r;
      ki_pull_late_r <= ki_pull_r;
      kp_track_late_r <= kp_track_r;
      ki_track_late_r <= ki_track_r;
      k3_late_r <= k3_r;
    end
  end

  always_comb begin
    if (line_head.reload) begin
      kp_late = line_head.gear ? kp_track_r : kp_pull_r;
      ki_late = line_head.gear ? ki_track_r : ki_pull_r;
      k3_late = k3_r;
    end else begin
      kp_late = line_head.gear ? kp_track_late_r : kp_pull_late_r;
      ki_late = line_head.gear ? ki_track_late_r : ki_pull_late_r;
      k3_late = k3_late_r;
    end
  end

  // GAIN PRODUCTS
  prod_t prod_p_r, prod_i_r, prod_3_r;
  logic [GAIN_SHIFT_W-1:0] shift_p_r, shift_i_r, shift_3_r;
  logic hold_phase_r, hold_integ_r, hold_ramp_r;

  always_ff @(posedge i_clk) begin
    if (i_nco_valid) begin
      prod_p_r  <= gain_product(ERR_W'(line_head.err), kp_late.mant);
      prod_i_r  <= gain_product(ERR_W'(line_head.err), ki_late.mant);
      prod_3_r  <= gain_product(ERR_W'(line_head.err), k3_late.mant);
      shift_p_r <= kp_late.shift;
      shift_i_r <= ki_late.shift;
      shift_3_r <= k3_late.shift;
    end
  end

  // SHIFT
  scaled_t scaled_p_r, scaled_i_r, scaled_3_r;
  logic zero_phase_r, zero_integ_r, zero_ramp_r;

  always_ff @(posedge i_clk) begin
    if (i_nco_valid) begin
      scaled_p_r <= apply_shift(prod_p_r, shift_p_r);
      scaled_i_r <= apply_shift(prod_i_r, shift_i_r);
      scaled_3_r <= apply_shift(prod_3_r, shift_3_r);
    end
  end

  // CORRECTION
  // The three stages count as primed zero entries after reset and i_clear, so their gates
  // start closed and the output starts at zero.
  bgm_car_corr_t corr_r;
  bgm_car_corr_t corr_nxt;
  logic coast_r, coast_late_r;  // absent, unlike the hold gates never primed

  always_comb begin
    corr_nxt.phase = zero_phase_r ? '0 : sat_word(scaled_p_r);
    corr_nxt.dfreq = zero_integ_r ? '0 : sat_freq(scaled_i_r);
    corr_nxt.dramp = zero_ramp_r ? '0 : sat_ramp(scaled_3_r);
    corr_nxt.coast = coast_late_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_phase_r <= 1'b1;
      hold_integ_r <= 1'b1;
      hold_ramp_r <= 1'b1;
      zero_phase_r <= 1'b1;
      zero_integ_r <= 1'b1;
      zero_ramp_r <= 1'b1;
      coast_r <= 1'b0;
      coast_late_r <= 1'b0;
      corr_r <= '0;
    end else if (i_nco_valid) begin
      hold_phase_r <= line_head.hold_phase;
      hold_integ_r <= line_head.hold_integ;
      hold_ramp_r <= line_head.hold_ramp;
      zero_phase_r <= hold_phase_r;
      zero_integ_r <= hold_integ_r;
      zero_ramp_r <= hold_ramp_r;
      coast_r <= line_head.hold_phase;
      coast_late_r <= coast_r;
      corr_r <= corr_nxt;
    end
  end

  assign o_corr = corr_r;

  // EXCURSION CORRECTIONS
  // The excursion detector needs the phase and frequency corrections as they leave the
  // detector, so their two gain products are also formed ahead of the delay line.
  // Stages: product, shift, correction, residual, step, deviation, threshold
  logic [6:0] valid_r;
  logic [6:0] valid_nxt;
  logic [5:0] epoch_r;
  prod_t exc_prod_p_r, exc_prod_i_r;
  logic [GAIN_SHIFT_W-1:0] exc_shift_p_r, exc_shift_i_r;
  logic exc_hold_phase_r;
  logic exc_hold_integ_r;
  logic watch_r;  // excursion references run
  logic absent_r;  // excursion references frozen

  always_comb begin
    valid_nxt = {valid_r[5:0], i_valid};
    if (i_clear) valid_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    epoch_r <= {epoch_r[4:0], epoch};
  end

  always_ff @(posedge i_clk) begin
    exc_prod_p_r <= gain_product(i_err, kp.mant);
    exc_prod_i_r <= gain_product(i_err, ki.mant);
    exc_shift_p_r <= kp.shift;
    exc_shift_i_r <= ki.shift;
    exc_hold_phase_r <= absent;
    exc_hold_integ_r <= absent || i_hold || i_flags.settle;
    absent_r <= absent;
    // The settle pass re-acquires phase on purpose after a reader jump, so it restarts the
    // excursion references as mode 0 does.
    watch_r <= i_mode && !i_flags.settle;
  end

  scaled_t exc_scaled_p_r, exc_scaled_i_r;
  logic exc_zero_phase_r, exc_zero_integ_r, track_r, scaled_absent_r;

  always_ff @(posedge i_clk) begin
    exc_scaled_p_r <= apply_shift(exc_prod_p_r, exc_shift_p_r);
    exc_scaled_i_r <= apply_shift(exc_prod_i_r, exc_shift_i_r);
    exc_zero_phase_r <= exc_hold_phase_r;
    exc_zero_integ_r <= exc_hold_integ_r;
    track_r <= watch_r;
    scaled_absent_r <= absent_r;
  end

  logic signed [PHASE_W-1:0] exc_phase_r;
  logic signed [FREQ_W-1:0] exc_freq_r;
  logic corr_track_r;
  logic corr_absent_r;

  always_ff @(posedge i_clk) begin
    exc_phase_r   <= exc_zero_phase_r ? '0 : sat_word(exc_scaled_p_r);
    exc_freq_r    <= exc_zero_integ_r ? '0 : sat_freq(exc_scaled_i_r);
    corr_track_r  <= track_r;
    corr_absent_r <= scaled_absent_r;
  end

  // PHASE EXCURSION
  // The detector keeps the loop-driven phase and frequency as their differences from slow
  // references (deviation and residual below). The ramp word counts as prediction. Each leaky
  // sum takes its leak from the value one sample older, so that every stage holds one wide add.
  localparam int SHIFT_W = $bits(i_cfg.exc_shift);
  localparam int THRESH_W = $bits(i_cfg.exc_thresh);

  localparam int RESID_DROP = 16;  // F_ext fraction bits the residual leaves out
  localparam int RESID_W = FREQ_EXT_W - RESID_DROP;
  localparam int AGE_W = 15;
  localparam int MIN_SHIFT = 2;  // below 2 the delayed leak does not decay
  localparam int RESTART_LAG = 5;  // corrections from a verdict in warm-up to its restart

  typedef logic signed [RESID_W-1:0] resid_t;
  typedef logic signed [PHASE_W-1:0] loop_phase_t;
  typedef logic signed [PHASE_W:0] cmp_t;

  // Stage configuration. Each stage loads its copy as the epoch sample reaches it.
  logic [SHIFT_W-1:0] freq_shift_r;
  logic [SHIFT_W-1:0] dev_shift_r;
  logic [THRESH_W-1:0] thresh_r;
  logic [SHIFT_W-1:0] freq_shift;
  logic [SHIFT_W-1:0] dev_shift;
  logic [THRESH_W-1:0] thresh;
  logic freq_epoch;
  logic dev_epoch;
  logic cmp_epoch;

  assign freq_epoch = valid_r[2] && epoch_r[2];
  assign dev_epoch = valid_r[4] && epoch_r[4];
  assign cmp_epoch = valid_r[5] && epoch_r[5];
  assign freq_shift = freq_epoch ? i_cfg.exc_shift : freq_shift_r;
  assign dev_shift = dev_epoch ? i_cfg.exc_shift : dev_shift_r;
  assign thresh = cmp_epoch ? i_cfg.exc_thresh : thresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_load || freq_epoch) freq_shift_r <= i_cfg.exc_shift;
    if (!i_rst_n || i_cfg_load || dev_epoch) dev_shift_r <= i_cfg.exc_shift;
    if (!i_rst_n || i_cfg_load || cmp_epoch) thresh_r <= i_cfg.exc_thresh;
  end

  // Reference age
  // After a restart the loop is often still settling. The references start with a memory as
  // long as their age, doubling up to 2^exc_shift, so that they begin from the mean loop
  // frequency since the restart rather than from its first value.
  function automatic logic [SHIFT_W-1:0] age_shift(input logic [AGE_W-1:0] age);
    logic [SHIFT_W-1:0] rank;
    rank = SHIFT_W'(MIN_SHIFT);
    for (int k = MIN_SHIFT - 1; k < AGE_W; k++) begin
      if (age[k]) rank = SHIFT_W'(k + 1);
    end
    return rank;
  endfunction

  function automatic logic [SHIFT_W-1:0] min_shift(input logic [SHIFT_W-1:0] a,
                                                   input logic [SHIFT_W-1:0] b);
    return a < b ? a : b;
  endfunction

  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] age_nxt;
  logic [SHIFT_W-1:0] warm_r;  // age_shift(age_r)
  logic [SHIFT_W-1:0] resid_warm_r;
  logic [SHIFT_W-1:0] loop_warm_r;

  // Warm-up restart
  // A transient soon after a restart would stay in the reference slope for as long as the time
  // constant grows, so an excessive verdict in that time restarts the references RESTART_LAG
  // corrections later. Counting the corrections still in the stages picks that verdict at any
  // sample spacing.
  logic [RESTART_LAG-1:0] young_hist_r;  // newest in bit 0
  logic [2:0] in_flight;
  logic restart;
  logic resume_r;  // the last correction was made where the signal was absent
  logic track_eff;

  if (RESTART_LAG < 5) begin : g_restart_check
    $error("RESTART_LAG must cover the four stages from the age to the verdict history");
  end

  assign in_flight = 3'(valid_r[3]) + 3'(valid_r[4]) + 3'(valid_r[5]) + 3'(valid_r[6]);
  assign restart   = young_hist_r[3'(RESTART_LAG-1)-in_flight];
  assign track_eff = corr_track_r && !restart && !resume_r;

  // The loop relocks from wherever the carrier went while the signal was absent, so the
  // references restart with the first correction made on signal again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) resume_r <= 1'b0;
    else if (valid_r[2]) resume_r <= corr_absent_r;
  end

  always_comb begin
    age_nxt = age_r;
    if (valid_r[2] && !corr_absent_r) begin
      if (!track_eff) age_nxt = '0;
      else if (age_r != '1) age_nxt = age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      age_r  <= '0;
      warm_r <= SHIFT_W'(MIN_SHIFT);
    end else begin
      age_r  <= age_nxt;
      warm_r <= age_shift(age_nxt);
    end
  end

  // Frequency residual against its slow average
  // A correction made where the signal is absent in HOLD leaves every reference and the age as
  // they are, so noise in a dropout raises no excursion. Its verdict still compares the held
  // deviation.
  resid_t resid_r;
  resid_t resid_inc_r;
  loop_phase_t resid_phase_r;
  logic resid_track_r;
  logic resid_absent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      resid_r <= '0;
      resid_inc_r <= '0;
    end else if (valid_r[2] && !corr_absent_r) begin
      if (track_eff) begin
        resid_r <= resid_r + resid_inc_r;
        resid_inc_r <= resid_t'(exc_freq_r >>> RESID_DROP) - (resid_r >>> min_shift(
            freq_shift, warm_r
        ));
      end else begin
        resid_r <= '0;
        resid_inc_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    resid_phase_r  <= exc_phase_r;
    resid_track_r  <= track_eff;
    resid_warm_r   <= warm_r;
    resid_absent_r <= corr_absent_r;
  end

  // Phase step of the sample
  loop_phase_t loop_step_r;
  logic loop_track_r;
  logic loop_absent_r;

  always_ff @(posedge i_clk) begin
    loop_step_r   <= resid_phase_r + loop_phase_t'(resid_r >>> (FREQ_FRAC_W - RESID_DROP));
    loop_track_r  <= resid_track_r;
    loop_warm_r   <= resid_warm_r;
    loop_absent_r <= resid_absent_r;
  end

  // Phase deviation against its slow reference
  loop_phase_t dev_r;
  loop_phase_t dev_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      dev_r <= '0;
      dev_inc_r <= '0;
    end else if (valid_r[4] && !loop_absent_r) begin
      if (loop_track_r) begin
        dev_r <= dev_r + dev_inc_r;
        dev_inc_r <= loop_step_r - (dev_r >>> min_shift(dev_shift, loop_warm_r));
      end else begin
        dev_r <= '0;
        dev_inc_r <= '0;
      end
    end
  end

  // Threshold
  cmp_t limit;
  logic exceed_r;
  logic dev_young_r;
  logic young_r;

  assign limit = cmp_t'({1'b0, thresh, 16'h0});

  always_ff @(posedge i_clk) begin
    dev_young_r <= loop_track_r && !loop_absent_r && loop_warm_r < dev_shift;
    young_r <= dev_young_r;
    exceed_r <= cmp_t'(dev_r) > limit || cmp_t'(dev_r) < -limit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) young_hist_r <= '0;
    else if (valid_r[6]) young_hist_r <= {young_hist_r[RESTART_LAG-2:0], exceed_r && young_r};
  end

  // Lag FIFO and hold
  // The verdict of sample n is popped by the C0 sample n + EXC_LAG. A fixed lag in samples
  // keeps the flag independent of the traffic pattern.
  localparam int LAG_AW = $clog2(EXC_LAG);
  localparam int HOLD_W = $clog2(EXC_HOLD);

  logic [EXC_LAG-1:0] lag_r;
  logic [LAG_AW:0] lag_wr_r;
  logic [LAG_AW:0] lag_rd_r;
  logic [LAG_AW:0] lag_fill;
  logic lag_head;
  logic [HOLD_W-1:0] hold_r;
  logic [HOLD_W-1:0] hold_nxt;

  if ((EXC_LAG & (EXC_LAG - 1)) != 0) begin : g_lag_check
    $error("EXC_LAG must be a power of two");
  end

  assign lag_head = lag_r[lag_rd_r[LAG_AW-1:0]];
  assign lag_fill = lag_wr_r - lag_rd_r;

  always_comb begin
    hold_nxt = hold_r;
    if (i_c0_valid) begin
      if (lag_head) hold_nxt = HOLD_W'(EXC_HOLD - 1);
      else if (hold_r != '0) hold_nxt = hold_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lag_r <= '0;
      lag_wr_r <= (LAG_AW + 1)'(EXC_LAG);
      lag_rd_r <= '0;
      hold_r <= '0;
    end else begin
      if (valid_r[6]) begin
        lag_r[lag_wr_r[LAG_AW-1:0]] <= exceed_r;
        lag_wr_r <= lag_wr_r + 1'b1;
      end
      if (i_c0_valid) lag_rd_r <= lag_rd_r + 1'b1;
      hold_r <= hold_nxt;
    end
  end

  assign o_excursion = lag_head || hold_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_corr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_corr));
  a_err_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_err >= -(2 ** BB_W) / 2 && i_err <= (2 ** BB_W) / 2);
  a_line_not_dry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_nco_valid |-> !line_empty)
  else $error("carrier loop has more than LOOP_DELAY samples in flight");
  a_lag_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_c0_valid |-> lag_fill != '0);
  a_lag_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[6] |-> lag_fill < (LAG_AW + 1)'(EXC_LAG));
  a_restart_clears_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[2] && restart && !corr_absent_r |=> age_r == '0);
  a_absent_only_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) absent |-> i_freeze);
  a_residual_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[2] && corr_absent_r |=> $stable(
      resid_r
  ) && $stable(
      resid_inc_r
  ) && $stable(
      age_r
  ));
  a_deviation_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[4] && loop_absent_r |=> $stable(
      dev_r
  ) && $stable(
      dev_inc_r
  ));
  a_warm_follows_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r == age_shift(age_r));
  // Reload entries in the delay line. The active gains must not change while one is waiting.
  int   reloads_r;
  logic reload_out;

  assign reload_out = i_nco_valid && line_head.reload;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) reloads_r <= 0;
    else reloads_r <= reloads_r + int'(i_valid && line_in.reload) - int'(reload_out);
  end

  a_gains_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      cfg_take |-> reloads_r == int'(reload_out))
  else $error("carrier gains changed while a reload waits in the loop delay line");
`endif

endmodule
