// Acquisition controller: presence, estimate, pull-in, verify, track, hold and reacquire.
module bgm_acq_ctrl
  import bgm_pkg::*;
#(
    parameter int TO_W   = 16,  // timeout and verify window bits used, 16 in the design
    parameter int TICK_W = 16   // TICK_DIV bits used, 16 in the design
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_clear,
    input logic      i_enable,
    input bgm_acfg_t i_cfg,
    input logic      i_rate_change,

    // PRESENCE AND ESTIMATOR
    input  logic               i_presence,
    output logic               o_est_collect,
    output logic               o_est_start,
    input  logic               i_est_busy,
    input  logic               i_est_done,
    input  logic               i_est_valid,
    input  logic signed [31:0] i_est_freq,
    input  logic               i_est_request,

    // LOOPS AND RING
    input logic                   i_car_lock,
    input logic                   i_tim_lock,
    input logic                   i_present,
    input logic                   i_tim_epoch,
    input logic                   i_rewind_busy,
    input logic                   i_rewind_done,
    input logic [    INDEX_W-1:0] i_rd_index,
    input logic [    INDEX_W-1:0] i_wr_index,
    input logic [           31:0] i_nco_freq,
    input logic [FREQ_FRAC_W-1:0] i_nco_freq_frac,
    input logic [           31:0] i_nco_ramp,
    input logic [           31:0] i_tim_rate,
    input logic [           31:0] i_nco_scale,
    input logic [           31:0] i_rate_ratio,

    // CONTROL OUTPUTS
    output bgm_state_e         o_state,
    output logic               o_mark_set,
    output logic               o_mark_clear,
    output logic               o_mark_oldest,
    output logic               o_rewind_req,
    output logic               o_deliver,
    output logic               o_track,
    output logic               o_car_mode,
    output logic               o_gear,
    output logic               o_freeze,
    output logic               o_tim_freeze,
    output logic               o_lock_en,
    output logic               o_replay_hold,
    output logic               o_nco_est_load,
    output logic               o_nco_rescale,
    output logic               o_nco_ramp_load,
    output logic signed [31:0] o_nco_ramp,
    output logic signed [31:0] o_doppler_rate,

    // HELD STATE
    output logic                         o_nco_held_load,
    output logic signed [FREQ_EXT_W-1:0] o_nco_held_freq,
    output logic                         o_tim_rate_load,
    output logic        [          31:0] o_tim_rate,

    // EVENTS
    output logic o_ev_lock,
    output logic o_ev_lock_loss,
    output logic o_ev_false_lock,
    output logic o_ev_est_fail,
    output logic o_ev_timeout
);

  localparam logic [TO_W-1:0] TIMER_MAX = '1;
  localparam int RESCALE_WAIT = 48;  // decision to rescaled reference, NCO rescale takes 44
  localparam int LOAD_WAIT = 15;  // NCO writes an estimate load 15 clocks after the pulse
  localparam logic [1:0] RETRY_MAX = 2'd2;  // estimate restarts in a row while presence holds
  localparam logic [1:0] RESTART_MAX = 2'd2;  // hold timer restarts per HOLD entry

  // MICROSECOND TICK
  // The tick divider restarts at every state entry and at a restart of the hold timer, so a
  // timeout of T lands exactly T * TICK_DIV cycles after either. TICK_DIV = 0 behaves as 1.
  bgm_state_e              state_r;
  bgm_state_e              state_nxt;
  logic                    state_change;

  logic       [TICK_W-1:0] tick_count_r;
  logic       [TICK_W-1:0] tick_count_nxt;
  logic       [  TO_W-1:0] timer_r;
  logic       [  TO_W-1:0] timer_nxt;
  logic                    tick;
  logic                    hold_restart;

  assign state_change = state_nxt != state_r;
  assign tick = ({1'b0, tick_count_r} + 1'b1) >= {1'b0, i_cfg.tick_div[TICK_W-1:0]};

  always_comb begin
    if (state_change || hold_restart) begin
      tick_count_nxt = '0;
      timer_nxt      = '0;
    end else begin
      tick_count_nxt = tick ? '0 : tick_count_r + 1'b1;
      timer_nxt      = (tick && timer_r != TIMER_MAX) ? timer_r + 1'b1 : timer_r;
    end
  end

  // STATE TIMEOUTS
  logic [TO_W-1:0] timeout_value;
  logic            timeout;
  logic            window_done;

  always_comb begin
    case (state_r)
      ST_PRESENCE:  timeout_value = i_cfg.to_presence[TO_W-1:0];
      ST_ESTIMATE:  timeout_value = i_cfg.to_estimate[TO_W-1:0];
      ST_PULLIN:    timeout_value = i_cfg.to_pullin[TO_W-1:0];
      ST_VERIFY:    timeout_value = i_cfg.to_verify[TO_W-1:0];
      ST_HOLD:      timeout_value = i_cfg.to_hold[TO_W-1:0];
      ST_REACQUIRE: timeout_value = i_cfg.to_reacq[TO_W-1:0];
      default:      timeout_value = TIMER_MAX;
    endcase
    timeout     = timer_r >= timeout_value;
    window_done = timer_r >= i_cfg.verify_window[TO_W-1:0];
  end

  // INPUT CONDITIONS
  // Presence history is held low in IDLE, so a signal that is already present at enable
  // counts as an onset.
  logic presence_d_r;
  logic presence_rise;
  logic mark_rise;
  logic lock;
  logic epoch_in;
  logic rate_epoch;
  logic mark_valid_r;

  // A presence rise after the mark of this acquisition, for example at the end of a fade, must
  // not move the mark, because the bits before the fade would be lost with it.
  assign presence_rise = i_presence && !presence_d_r;
  assign mark_rise     = presence_rise && !mark_valid_r;
  assign lock          = i_car_lock && i_tim_lock;
  assign epoch_in      = i_tim_epoch && i_rate_change;

  // RATE EPOCH AFTER AN ESTIMATE LOAD
  // The NCO cannot take a rescale until it has written the estimate, and the reference must
  // rescale the estimate, not the word before it. A rate epoch that comes sooner is held until the
  // loaded word is visible.
  logic [3:0] load_wait_r;
  logic [3:0] load_wait_nxt;
  logic       epoch_held_r;
  logic       epoch_held_nxt;

  assign rate_epoch = (epoch_in || epoch_held_r) && load_wait_r == '0;

  // REPLAY HOLD-OFF
  // After a rewind the lock detectors judge replayed samples, which may begin with noise before
  // the onset. A loss of lock is therefore ignored until the reader is back at the sample that
  // was being written when TRACK was entered.
  // The live point is dropped once the reader has reached it, because the modulo compare turns
  // over after 2^39 samples and would then ignore every later loss of lock.
  logic [INDEX_W-1:0] live_index_r;
  logic               live_valid_r;
  logic               behind_live;
  logic               replaying;
  logic               hold_off;

  assign behind_live = signed'(i_rd_index - live_index_r) < 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      live_index_r <= '0;
      live_valid_r <= 1'b0;
    end else if (state_r == ST_VERIFY && state_nxt == ST_TRACK) begin
      live_index_r <= i_wr_index;
      live_valid_r <= 1'b1;
    end else if (!behind_live && !i_rewind_busy && !o_rewind_req) begin
      live_valid_r <= 1'b0;
    end
  end

  assign replaying = live_valid_r && behind_live;
  assign hold_off  = i_rewind_busy || replaying;

  // PRESENCE DECISION POINT
  // The write index when the ring takes the mark. A replay from the mark crosses noise before
  // the onset until the reader passes this point, so the loop integrators and both lock
  // detectors are held from the rewind target up to it, in both passes. Past it the detectors
  // judge every sample, and the ring runs the settle pass one lock window further, so the levels
  // that pass 2 starts with were measured on the signal it delivers. A mark taken at the oldest
  // sample has no decision point.
  // The hold is also raised in the first clock of a rewind, before any replayed sample is in
  // flight. This restarts both lock windows, so the first level judged in the settle pass covers
  // replayed samples only, also when the target lies past the decision point.
  // The point is dropped once the reader is live again in TRACK, so that the modulo compare is
  // never made against a point more than one replay old.
  // It is also dropped two ring lengths behind the writer. No rewind starts that far back, and a
  // point held for 2^39 samples with presence up would turn the compare over and hold the loops
  // for a whole replay.
  localparam int BLOCK_W = $clog2(RING_DEPTH);

  logic [INDEX_W-1:0] decision_index_r;
  logic               decision_valid_r;
  logic               decision_old;
  logic               rewind_busy_d_r;
  logic               rewind_start;
  logic               before_decision;
  logic               replay_hold_r;

  assign decision_old = (i_wr_index[INDEX_W-1:BLOCK_W] - decision_index_r[INDEX_W-1:BLOCK_W]) >
      (INDEX_W - BLOCK_W)'(1);
  assign rewind_start = i_rewind_busy && !rewind_busy_d_r;
  assign before_decision = signed'(i_rd_index - decision_index_r) < 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_enable) begin
      decision_index_r <= '0;
      decision_valid_r <= 1'b0;
    end else if (o_mark_set) begin
      decision_index_r <= i_wr_index;
      decision_valid_r <= 1'b1;
    end else if (o_mark_clear || o_mark_oldest) begin
      decision_valid_r <= 1'b0;
    end else if (state_r == ST_TRACK && !o_rewind_req && !hold_off) begin
      decision_valid_r <= 1'b0;
    end else if (decision_old) begin
      decision_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewind_busy_d_r <= 1'b0;
      replay_hold_r   <= 1'b0;
    end else begin
      rewind_busy_d_r <= i_rewind_busy;
      replay_hold_r   <= state_r == ST_TRACK && !state_change && decision_valid_r && hold_off &&
          (rewind_start || before_decision);
    end
  end

  // ESTIMATOR HANDSHAKE
  // A start waits until the estimator is idle, and only the done of our own start is taken.
  logic est_want_r;
  logic est_want_nxt;
  logic est_run_r;
  logic est_run_nxt;
  logic est_start_r;
  logic est_start_nxt;
  logic est_result;
  logic job_periodic_r;
  logic job_periodic_nxt;

  assign est_result = est_run_r && i_est_done;

  // PERIODIC RERUN
  logic [31:0] period_count_r;
  logic [31:0] period_count_nxt;
  logic        period_due;
  logic        rerun_req;
  logic        rerun;
  logic        skip;

  assign period_due = i_cfg.est_periodic && period_count_r >= i_cfg.est_period;

  // A request or a periodic slot that finds the estimator busy is dropped. A dropped slot
  // also breaks the estimate history, so the next rate is taken over a full period.
  always_comb begin
    rerun_req = state_r == ST_TRACK && !state_change && (i_est_request || period_due);
    rerun     = rerun_req && !i_est_busy && !est_run_r && !est_want_r;
    skip      = rerun_req && period_due && !rerun;

    if (state_r != ST_TRACK || state_change || rerun || skip) begin
      period_count_nxt = '0;
    end else begin
      period_count_nxt = period_count_r + {31'd0, tick};
    end
  end

  // IN-TRACK ESTIMATE CHECK
  // The check is dropped on any state change and on any reference start, which takes the shared
  // multiplier from it.
  logic               false_lock;
  logic               ctrl_mul_start;
  logic signed [31:0] est_word;
  logic               check_mul_start;
  logic signed [31:0] check_mul_a;
  logic        [31:0] check_mul_b;
  logic               mul_valid;
  logic signed [63:0] mul_p;
  logic               mul_check_r;  // the check started the multiply in flight
  logic signed [31:0] check_ramp;
  logic               check_ramp_load;

  bgm_acq_ctrl_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_active       (state_r == ST_TRACK && !state_change && !ctrl_mul_start),
      .i_start        (state_r == ST_TRACK && est_result && i_est_valid),
      .i_drop_history (skip || (est_result && !i_est_valid)),
      .i_periodic     (job_periodic_r),
      .i_est_freq     (i_est_freq),
      .i_nco_scale    (i_nco_scale),
      .i_nco_freq     (i_nco_freq),
      .i_thresh       (i_cfg.false_lock_thresh),
      .i_ramp_preload (i_cfg.ramp_preload),
      .i_est_period   (i_cfg.est_period),
      .o_false_lock   (false_lock),
      .o_est_word     (est_word),
      .o_doppler_rate (o_doppler_rate),
      .o_nco_ramp     (check_ramp),
      .o_nco_ramp_load(check_ramp_load),
      .o_mul_start    (check_mul_start),
      .o_mul_a        (check_mul_a),
      .o_mul_b        (check_mul_b),
      .i_mul_valid    (mul_valid && mul_check_r),
      .i_mul_p        (mul_p)
  );

  // VERIFY FREQUENCY COMPARE
  // One 32-bit add per stage: difference, magnitude, threshold.
  logic        ref_use_r;
  logic        ref_ready_r;
  logic [ 5:0] ref_wait_r;
  logic        ref_armed;
  logic [31:0] ref_r;
  logic [31:0] freq_diff_r;
  logic [31:0] freq_mag_r;
  logic        freq_far_r;
  logic [ 1:0] cmp_fill_r;
  logic [ 1:0] cmp_fill_nxt;
  logic        freq_checked;

  always_ff @(posedge i_clk) begin
    freq_diff_r <= i_nco_freq - ref_r;
    freq_mag_r  <= freq_diff_r[31] ? -freq_diff_r : freq_diff_r;
    freq_far_r  <= freq_mag_r > i_cfg.false_lock_thresh;
  end

  assign ref_armed = ref_ready_r && ref_wait_r == '0;

  always_comb begin
    if (state_change || state_r != ST_VERIFY || !ref_armed) begin
      cmp_fill_nxt = '0;
    end else begin
      cmp_fill_nxt = (cmp_fill_r == 2'd3) ? cmp_fill_r : cmp_fill_r + 1'b1;
    end
  end

  assign freq_checked = !ref_use_r || cmp_fill_r == 2'd3;

  // STATE MACHINE
  logic mark_valid_nxt;
  logic mark_set_nxt;
  logic mark_clear_nxt;
  logic mark_oldest_nxt;
  logic blind_retry;
  logic retry;
  logic [1:0] retry_left_r;  // estimate restarts still allowed
  logic [1:0] retry_left_nxt;
  logic fallback;
  logic [1:0] fallback_left_r;  // verify fallbacks still allowed
  logic [1:0] fallback_left_nxt;
  logic rewind_req_nxt;
  logic nco_est_load_nxt;
  logic nco_rescale_nxt;
  logic hold_rescale_nxt;  // rescale after the held load
  logic rescale_decision;
  logic ev_lock_nxt;
  logic ev_lock_loss_nxt;
  logic ev_false_lock_nxt;
  logic ev_est_fail_nxt;
  logic ev_timeout_nxt;

  always_comb begin
    state_nxt         = state_r;
    mark_set_nxt      = 1'b0;
    blind_retry       = 1'b0;
    retry             = 1'b0;
    fallback          = 1'b0;
    rewind_req_nxt    = 1'b0;
    nco_est_load_nxt  = 1'b0;
    nco_rescale_nxt   = 1'b0;
    hold_rescale_nxt  = 1'b0;
    ev_lock_nxt       = 1'b0;
    ev_lock_loss_nxt  = 1'b0;
    ev_false_lock_nxt = 1'b0;
    ev_est_fail_nxt   = 1'b0;
    ev_timeout_nxt    = 1'b0;

    if (i_clear || !i_enable) begin
      state_nxt = ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          state_nxt = ST_PRESENCE;
        end

        ST_PRESENCE: begin
          if (presence_rise) begin
            mark_set_nxt = 1'b1;
            state_nxt    = ST_ESTIMATE;
          end else if (i_presence && retry_left_r != '0) begin
            retry        = 1'b1;
            mark_set_nxt = 1'b1;
            state_nxt    = ST_ESTIMATE;
          end else if (timeout) begin
            blind_retry    = 1'b1;
            ev_timeout_nxt = 1'b1;
            state_nxt      = ST_ESTIMATE;
          end
        end

        ST_ESTIMATE: begin
          mark_set_nxt = mark_rise;
          if (est_result && i_est_valid) begin
            nco_est_load_nxt = 1'b1;
            state_nxt        = ST_PULLIN;
          end else if (est_result) begin
            ev_est_fail_nxt = 1'b1;
            state_nxt       = ST_PRESENCE;
          end else if (timeout) begin
            ev_timeout_nxt = 1'b1;
            state_nxt      = ST_PRESENCE;
          end
        end

        ST_PULLIN: begin
          mark_set_nxt = mark_rise;
          if (rate_epoch) begin
            nco_rescale_nxt = 1'b1;
            state_nxt       = ST_REACQUIRE;
          end else if (lock) begin
            state_nxt = ST_VERIFY;
          end else if (timeout) begin
            ev_timeout_nxt = 1'b1;
            state_nxt      = ST_ESTIMATE;
          end
        end

        ST_VERIFY: begin
          if (rate_epoch) begin
            nco_rescale_nxt = 1'b1;
            state_nxt       = ST_REACQUIRE;
          end else if (!lock && fallback_left_r != '0) begin
            fallback  = 1'b1;
            state_nxt = ST_REACQUIRE;
          end else if (!lock) begin
            state_nxt = ST_ESTIMATE;
          end else if (window_done && freq_checked && ref_use_r && freq_far_r) begin
            ev_false_lock_nxt = 1'b1;
            state_nxt         = ST_ESTIMATE;
          end else if (window_done && freq_checked) begin
            ev_lock_nxt    = 1'b1;
            rewind_req_nxt = 1'b1;
            state_nxt      = ST_TRACK;
          end else if (timeout) begin
            ev_timeout_nxt = 1'b1;
            state_nxt      = ST_ESTIMATE;
          end
        end

        ST_TRACK: begin
          if (rate_epoch) begin
            nco_rescale_nxt = 1'b1;
            state_nxt       = ST_REACQUIRE;
          end else if (false_lock) begin
            ev_false_lock_nxt = 1'b1;
            nco_est_load_nxt  = 1'b1;
            state_nxt         = ST_REACQUIRE;
          end else if (!lock && !hold_off) begin
            ev_lock_loss_nxt = 1'b1;
            state_nxt        = ST_HOLD;
          end
        end

        ST_HOLD: begin
          if (rate_epoch) begin
            hold_rescale_nxt = 1'b1;
            state_nxt        = ST_REACQUIRE;
          end else if (lock && i_present) begin
            state_nxt = ST_TRACK;
          end else if (timeout) begin
            ev_timeout_nxt = 1'b1;
            state_nxt      = ST_REACQUIRE;
          end
        end

        ST_REACQUIRE: begin
          mark_set_nxt    = mark_rise;
          nco_rescale_nxt = rate_epoch;
          if (lock) begin
            state_nxt = ST_VERIFY;
          end else if (timeout) begin
            ev_timeout_nxt = 1'b1;
            state_nxt      = ST_ESTIMATE;
          end
        end

        default: state_nxt = ST_IDLE;
      endcase
    end
  end

  assign rescale_decision = nco_rescale_nxt || hold_rescale_nxt;

  // HOLD TIMER RESTART
  // A rise of the present flag inside HOLD restarts the timer, at most twice per entry, so
  // that a second dropout in HOLD gets its own hold time and HOLD still ends within three.
  logic       present_d_r;
  logic       present_rise;
  logic [1:0] restart_left_r;
  logic [1:0] restart_left_nxt;

  assign present_rise = i_present && !present_d_r;
  assign hold_restart = state_r == ST_HOLD && !state_change && present_rise && restart_left_r != '0;

  always_comb begin
    restart_left_nxt = restart_left_r;
    if (state_nxt != ST_HOLD || state_change) begin
      restart_left_nxt = RESTART_MAX;
    end else if (hold_restart) begin
      restart_left_nxt = restart_left_r - 1'b1;
    end
  end

  // HELD STATE
  // The NCO words and the timing rate are taken at every step from TRACK to HOLD or REACQUIRE.
  // Every step from HOLD to REACQUIRE loads them back, because loops that ran on a false
  // presence in HOLD may have moved. After a rate epoch the NCO rescales the held words, so the
  // rescale follows the load by one cycle. The timing rate is loaded only after a timeout, since
  // the Farrow has already carried its correction across the epoch.
  logic                         held_take;
  logic                         nco_held_load_nxt;
  logic                         tim_rate_load_nxt;
  logic signed [FREQ_EXT_W-1:0] held_freq_r;
  logic        [          31:0] held_ramp_r;
  logic        [          31:0] held_rate_r;
  logic        [          31:0] held_word;

  assign held_take         = state_r == ST_TRACK && state_nxt inside {ST_HOLD, ST_REACQUIRE};
  assign nco_held_load_nxt = state_r == ST_HOLD && state_nxt == ST_REACQUIRE;
  assign tim_rate_load_nxt = nco_held_load_nxt && !hold_rescale_nxt;
  assign held_word         = held_freq_r[FREQ_EXT_W-1:FREQ_FRAC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_freq_r <= '0;
      held_ramp_r <= '0;
      held_rate_r <= '0;
    end else if (held_take) begin
      held_freq_r <= {i_nco_freq, i_nco_freq_frac};
      held_ramp_r <= i_nco_ramp;
      held_rate_r <= i_tim_rate;
    end
  end

  always_comb begin
    if (i_clear || !i_enable) begin
      load_wait_nxt  = '0;
      epoch_held_nxt = 1'b0;
    end else begin
      load_wait_nxt  = (load_wait_r == '0) ? '0 : load_wait_r - 1'b1;
      epoch_held_nxt = (epoch_in || epoch_held_r) && load_wait_r != '0;
      if (nco_est_load_nxt) begin
        load_wait_nxt = 4'(LOAD_WAIT);
      end
    end
  end

  // ESTIMATE RETRY
  // PRESENCE is entered with presence high only after an estimate has failed or timed out, and
  // then a new estimate starts at once. The budget is restored when presence falls or an estimate
  // is loaded, so a signal that never gives a peak runs at most RETRY_MAX extra estimates and then
  // waits for a presence rise or the blind retry.
  always_comb begin
    retry_left_nxt = retry_left_r;
    if (retry) begin
      retry_left_nxt = retry_left_r - 1'b1;
    end
    if (i_clear || !i_enable || !i_presence || nco_est_load_nxt) begin
      retry_left_nxt = RETRY_MAX;
    end
  end

  // VERIFY FALLBACK
  // A loss of lock in VERIFY after an estimate load goes back to REACQUIRE once, where the loops
  // pull in again from the NCO words they reached. A later loss runs a new estimate.
  // A rescale allows two fallbacks. Both lock levels still hold the lock from before the epoch, so
  // REACQUIRE passes to VERIFY at once, and the carrier and timing detectors each drop once as
  // they judge samples at the new rate.
  always_comb begin
    fallback_left_nxt = fallback_left_r;
    if (nco_est_load_nxt) begin
      fallback_left_nxt = 2'd1;
    end
    if (rescale_decision) begin
      fallback_left_nxt = 2'd2;
    end
    if (fallback) begin
      fallback_left_nxt = fallback_left_r - 1'b1;
    end
    if (!(state_nxt inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE})) begin
      fallback_left_nxt = '0;
    end
  end

  // VERIFY FREQUENCY REFERENCE
  // The word the NCO was loaded with, or the held word times RATE_RATIO after a rate epoch.
  logic        ref_load;
  logic        ref_rescale;
  logic        ref_rescaled_r;
  logic        ref_rescaled_nxt;
  logic [ 5:0] ref_wait_nxt;
  logic        ref_take;
  logic        ref_pend_r;
  logic        ref_pend_nxt;
  logic        ref_use_nxt;
  logic        ref_ready_nxt;
  logic [31:0] ref_nxt;

  assign ref_load    = state_r == ST_ESTIMATE && state_nxt == ST_PULLIN;
  assign ref_rescale = rescale_decision;

  // SHARED MULTIPLIER
  // The reference loads come only with a state change or in REACQUIRE, and the check starts only
  // in TRACK without one, so the two never compete. A start replaces the multiply in flight.
  logic               mul_start;
  logic signed [31:0] mul_a;
  logic        [31:0] mul_b;

  assign ctrl_mul_start = ref_load || ref_rescale;
  assign mul_start      = ctrl_mul_start || check_mul_start;

  always_comb begin
    if (ref_load) begin
      mul_a = i_est_freq;
      mul_b = i_nco_scale;
    end else if (ref_rescale) begin
      mul_a = (state_r == ST_HOLD) ? held_word : i_nco_freq;
      mul_b = i_rate_ratio;
    end else begin
      mul_a = check_mul_a;
      mul_b = check_mul_b;
    end
  end

  bgm_acq_ctrl_mul u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(mul_start),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_valid(mul_valid),
      .o_p    (mul_p)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_check_r <= 1'b0;
    end else if (mul_start) begin
      mul_check_r <= !ctrl_mul_start;
    end
  end

  assign ref_take = mul_valid && !mul_check_r && ref_pend_r;

  always_comb begin
    ref_pend_nxt     = ref_pend_r;
    ref_use_nxt      = ref_use_r;
    ref_ready_nxt    = ref_ready_r;
    ref_rescaled_nxt = ref_rescaled_r;
    ref_wait_nxt     = (ref_wait_r == '0) ? ref_wait_r : ref_wait_r - 1'b1;
    ref_nxt          = ref_r;

    if (ref_take) begin
      ref_pend_nxt  = 1'b0;
      ref_ready_nxt = 1'b1;
      ref_nxt       = ref_rescaled_r ? mul_p[61:30] : mul_p[55:24];
    end

    // The NCO shows its rescaled word 44 cycles after the decision. The rescaled reference is
    // held back a little longer so that the compare never judges the old word.
    if (ref_load || ref_rescale) begin
      ref_pend_nxt     = 1'b1;
      ref_use_nxt      = 1'b1;
      ref_ready_nxt    = 1'b0;
      ref_rescaled_nxt = ref_rescale;
      ref_wait_nxt     = ref_rescale ? 6'(RESCALE_WAIT - 1) : '0;
    end else if (state_nxt == ST_REACQUIRE && state_change && !fallback) begin
      ref_pend_nxt  = 1'b0;
      ref_use_nxt   = 1'b1;
      ref_ready_nxt = 1'b1;
      ref_wait_nxt  = '0;
      ref_nxt       = nco_est_load_nxt ? est_word : held_word;
    end

    if (i_clear || !i_enable) begin
      ref_pend_nxt  = 1'b0;
      ref_use_nxt   = 1'b0;
      ref_ready_nxt = 1'b0;
      ref_wait_nxt  = '0;
    end
  end

  // MARK HOUSEKEEPING
  always_comb begin
    mark_clear_nxt  = 1'b0;
    mark_oldest_nxt = blind_retry;
    if ((state_r == ST_TRACK || state_r == ST_HOLD) && state_nxt != ST_TRACK &&
        state_nxt != ST_HOLD) begin
      mark_clear_nxt = 1'b1;
    end
    if (state_nxt == ST_ESTIMATE && state_change && !mark_valid_r && !mark_set_nxt) begin
      mark_oldest_nxt = 1'b1;
    end

    mark_valid_nxt = mark_valid_r;
    if (i_clear || !i_enable || mark_clear_nxt || i_rewind_done) begin
      mark_valid_nxt = 1'b0;
    end
    if (mark_set_nxt || mark_oldest_nxt) begin
      mark_valid_nxt = 1'b1;
    end
  end

  // ESTIMATOR STARTS
  always_comb begin
    est_want_nxt     = est_want_r;
    est_run_nxt      = est_run_r;
    est_start_nxt    = 1'b0;
    job_periodic_nxt = job_periodic_r;

    if (est_result) begin
      est_run_nxt = 1'b0;
    end

    if (state_change) begin
      est_want_nxt = state_nxt == ST_ESTIMATE;
      est_run_nxt  = 1'b0;
    end else if (rerun) begin
      est_want_nxt     = 1'b1;
      job_periodic_nxt = period_due && !i_est_request;
    end

    if (est_want_nxt && !est_run_nxt && !i_est_busy) begin
      est_start_nxt = 1'b1;
      est_want_nxt  = 1'b0;
      est_run_nxt   = 1'b1;
    end
    if (state_nxt == ST_ESTIMATE && state_change) begin
      job_periodic_nxt = 1'b0;
    end
  end

  // REGISTERS
  logic mark_set_r;
  logic mark_clear_r;
  logic mark_oldest_r;
  logic rewind_req_r;
  logic nco_est_load_r;
  logic nco_rescale_r;
  logic ev_lock_r;
  logic ev_lock_loss_r;
  logic ev_false_lock_r;
  logic ev_est_fail_r;
  logic ev_timeout_r;
  logic gear_r;
  logic gear_nxt;
  logic hold_rescale_r;
  logic nco_held_load_r;
  logic tim_rate_load_r;
  logic lock_en_r;
  logic lock_en_nxt;
  logic collect_r;
  logic collect_nxt;

  // LOCK ENABLE AND COLLECTION
  // Collection runs on through the start pulse that ends PRESENCE, so that the estimator takes
  // its programmed lead from the values collected before the presence decision.
  assign lock_en_nxt = !(state_nxt inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE});
  assign collect_nxt = state_nxt == ST_PRESENCE || (state_r == ST_PRESENCE && est_start_nxt);

  // TRACK GEAR
  // The timing loop takes its track detector as soon as the carrier is locked in PULLIN or
  // REACQUIRE, while the carrier keeps its every-sample detector until VERIFY. The active-arm
  // detector needs the carrier phase and the per-bit Costas detector needs a settled strobe, so
  // the loops change one after the other. With the every-sample detector the track gains make a
  // carrier loop close to the pull-in one.
  assign gear_nxt = state_nxt inside {ST_VERIFY, ST_TRACK, ST_HOLD} ||
      (state_nxt inside {ST_PULLIN, ST_REACQUIRE} && i_car_lock);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      tick_count_r    <= '0;
      timer_r         <= '0;
      presence_d_r    <= 1'b0;
      mark_valid_r    <= 1'b0;
      mark_set_r      <= 1'b0;
      mark_clear_r    <= 1'b0;
      mark_oldest_r   <= 1'b0;
      rewind_req_r    <= 1'b0;
      nco_est_load_r  <= 1'b0;
      nco_rescale_r   <= 1'b0;
      ev_lock_r       <= 1'b0;
      ev_lock_loss_r  <= 1'b0;
      ev_false_lock_r <= 1'b0;
      ev_est_fail_r   <= 1'b0;
      ev_timeout_r    <= 1'b0;
      est_want_r      <= 1'b0;
      est_run_r       <= 1'b0;
      est_start_r     <= 1'b0;
      job_periodic_r  <= 1'b0;
      period_count_r  <= '0;
      ref_pend_r      <= 1'b0;
      ref_use_r       <= 1'b0;
      ref_ready_r     <= 1'b0;
      ref_rescaled_r  <= 1'b0;
      ref_wait_r      <= '0;
      cmp_fill_r      <= '0;
      fallback_left_r <= '0;
      retry_left_r    <= RETRY_MAX;
      load_wait_r     <= '0;
      epoch_held_r    <= 1'b0;
      gear_r          <= 1'b0;
      hold_rescale_r  <= 1'b0;
      nco_held_load_r <= 1'b0;
      tim_rate_load_r <= 1'b0;
      lock_en_r       <= 1'b0;
      collect_r       <= 1'b0;
      present_d_r     <= 1'b0;
      restart_left_r  <= RESTART_MAX;
    end else begin
      state_r         <= state_nxt;
      tick_count_r    <= tick_count_nxt;
      timer_r         <= timer_nxt;
      presence_d_r    <= i_presence && state_r != ST_IDLE;
      mark_valid_r    <= mark_valid_nxt;
      mark_set_r      <= mark_set_nxt;
      mark_clear_r    <= mark_clear_nxt;
      mark_oldest_r   <= mark_oldest_nxt;
      rewind_req_r    <= rewind_req_nxt;
      nco_est_load_r  <= nco_est_load_nxt;
      nco_rescale_r   <= nco_rescale_nxt || (hold_rescale_r && !i_clear && i_enable);
      ev_lock_r       <= ev_lock_nxt;
      ev_lock_loss_r  <= ev_lock_loss_nxt;
      ev_false_lock_r <= ev_false_lock_nxt;
      ev_est_fail_r   <= ev_est_fail_nxt;
      ev_timeout_r    <= ev_timeout_nxt;
      est_want_r      <= est_want_nxt;
      est_run_r       <= est_run_nxt;
      est_start_r     <= est_start_nxt;
      job_periodic_r  <= job_periodic_nxt;
      period_count_r  <= period_count_nxt;
      ref_pend_r      <= ref_pend_nxt;
      ref_use_r       <= ref_use_nxt;
      ref_ready_r     <= ref_ready_nxt;
      ref_rescaled_r  <= ref_rescaled_nxt;
      ref_wait_r      <= ref_wait_nxt;
      cmp_fill_r      <= cmp_fill_nxt;
      fallback_left_r <= fallback_left_nxt;
      retry_left_r    <= retry_left_nxt;
      load_wait_r     <= load_wait_nxt;
      epoch_held_r    <= epoch_held_nxt;
      gear_r          <= gear_nxt;
      hold_rescale_r  <= hold_rescale_nxt;
      nco_held_load_r <= nco_held_load_nxt;
      tim_rate_load_r <= tim_rate_load_nxt;
      lock_en_r       <= lock_en_nxt;
      collect_r       <= collect_nxt;
      present_d_r     <= i_present;
      restart_left_r  <= restart_left_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_r <= ref_nxt;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;  // SETTLE_LEN belongs to the ring
  assign unused_cfg      = ^i_cfg.settle_len;
  /* verilator lint_on UNUSEDSIGNAL */

  // OUTPUTS
  // Delivery starts one cycle after the rewind request. A sample taken with delivery on in the
  // request cycle would move the ring's first undelivered sample to the live point, and the rewind
  // would then start there instead of at the mark.
  assign o_state         = state_r;
  assign o_est_collect   = collect_r;
  assign o_est_start     = est_start_r;
  assign o_mark_set      = mark_set_r;
  assign o_mark_clear    = mark_clear_r;
  assign o_mark_oldest   = mark_oldest_r;
  assign o_rewind_req    = rewind_req_r;
  assign o_deliver       = (state_r == ST_TRACK && !rewind_req_r) || state_r == ST_HOLD;
  assign o_track         = state_r == ST_TRACK;
  assign o_car_mode      = state_r == ST_VERIFY || state_r == ST_TRACK || state_r == ST_HOLD;
  assign o_gear          = gear_r;
  assign o_freeze        = state_r == ST_HOLD;
  assign o_tim_freeze    = state_r inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE, ST_HOLD};
  assign o_lock_en       = lock_en_r;
  assign o_replay_hold   = replay_hold_r;
  assign o_nco_est_load  = nco_est_load_r;
  assign o_nco_rescale   = nco_rescale_r;
  assign o_nco_ramp_load = check_ramp_load || nco_held_load_r;
  assign o_nco_ramp      = nco_held_load_r ? signed'(held_ramp_r) : check_ramp;
  assign o_nco_held_load = nco_held_load_r;
  assign o_nco_held_freq = held_freq_r;
  assign o_tim_rate_load = tim_rate_load_r;
  assign o_tim_rate      = held_rate_r;
  assign o_ev_lock       = ev_lock_r;
  assign o_ev_lock_loss  = ev_lock_loss_r;
  assign o_ev_false_lock = ev_false_lock_r;
  assign o_ev_est_fail   = ev_est_fail_r;
  assign o_ev_timeout    = ev_timeout_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Cycles spent in the current state, for the bound checks
  localparam int STAY_W = TO_W + TICK_W + 2;
  localparam logic [STAY_W-1:0] TIMED_BOUND =
      STAY_W'((2 ** TO_W - 1) * ((TICK_W > 0) ? (2 ** TICK_W - 1) : 1));
  localparam logic [STAY_W-1:0] HOLD_BOUND = TIMED_BOUND * STAY_W'(3);  // two timer restarts

  // At most four timed states pass between entering the PULLIN, VERIFY and REACQUIRE chain and
  // leaving it. A rescale restarts the chain, and since it allows two fallbacks the bound is then
  // six states.
  localparam int CHAIN_W = TO_W + TICK_W + 3;
  localparam logic [CHAIN_W-1:0] CHAIN_BOUND =
      CHAIN_W'(TIMED_BOUND) * CHAIN_W'(4) + CHAIN_W'(3);  // 4 * (TIMED_BOUND + 1) - 1
  localparam logic [CHAIN_W-1:0] EPOCH_CHAIN_BOUND =
      CHAIN_W'(TIMED_BOUND) * CHAIN_W'(6) + CHAIN_W'(5);  // 6 * (TIMED_BOUND + 1) - 1

  logic [STAY_W-1:0] stay_r;
  logic [ CHAIN_W:0] chain_r;  // count, with a flag on top when it restarted at a rescale
  logic              in_chain;
  logic              stay_chain;
  logic              track_lost_r;
  logic              idle_go_r;
  logic [       4:0] since_load_r;  // cycles since o_nco_est_load, saturating

  assign in_chain = state_r inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE};
  assign stay_chain = in_chain && state_nxt inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE} &&
      !rescale_decision;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stay_r       <= '0;
      chain_r      <= '0;
      track_lost_r <= 1'b0;
      idle_go_r    <= 1'b0;
      since_load_r <= '1;
    end else begin
      stay_r <= state_change ? '0 : (stay_r == '1) ? stay_r : stay_r + 1'b1;
      if (!stay_chain) begin
        chain_r <= {rescale_decision, CHAIN_W'(0)};
      end else if (chain_r[CHAIN_W-1:0] != '1) begin
        chain_r[CHAIN_W-1:0] <= chain_r[CHAIN_W-1:0] + 1'b1;
      end
      track_lost_r <= state_r == ST_TRACK && !lock && !hold_off;
      idle_go_r    <= state_r == ST_IDLE && i_enable && !i_clear;
      if (o_nco_est_load) begin
        since_load_r <= 5'd1;
      end else if (since_load_r != '1) begin
        since_load_r <= since_load_r + 1'b1;
      end
    end
  end

  // Bounds, one expression each so that the formal flow can read them
  ap_presence_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_PRESENCE && stay_r > TIMED_BOUND));
  ap_estimate_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_ESTIMATE && stay_r > TIMED_BOUND));
  ap_pullin_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_PULLIN && stay_r > TIMED_BOUND));
  ap_verify_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_VERIFY && stay_r > TIMED_BOUND));
  ap_hold_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_HOLD && stay_r > HOLD_BOUND));
  ap_hold_restarts :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_HOLD && restart_left_r > RESTART_MAX));
  ap_hold_return :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(state_r == ST_HOLD && state_nxt == ST_TRACK && !(lock && i_present)));
  ap_held_load :
  assert property (@(posedge i_clk) !i_rst_n || !(o_nco_held_load && state_r != ST_REACQUIRE));
  ap_lock_en :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (o_lock_en == !(state_r inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE})));
  ap_reacq_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_REACQUIRE && stay_r > TIMED_BOUND));
  ap_chain_bound :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(in_chain && chain_r[CHAIN_W-1:0] >
                     (chain_r[CHAIN_W] ? EPOCH_CHAIN_BOUND : CHAIN_BOUND)));
  ap_mul_owner :
  assert property (@(posedge i_clk) !i_rst_n || !(check_mul_start && (ctrl_mul_start || ref_pend_r)));
  ap_track_reaction :
  assert property (@(posedge i_clk) !i_rst_n || !(track_lost_r && state_r == ST_TRACK));
  ap_idle_exit :
  assert property (@(posedge i_clk) !i_rst_n || !(idle_go_r && state_r == ST_IDLE));
  ap_deliver_states :
  assert property (@(posedge i_clk) !i_rst_n || !(o_deliver && state_r != ST_TRACK && state_r != ST_HOLD));
  ap_replay_hold_track :
  assert property (@(posedge i_clk) !i_rst_n || !(o_replay_hold && state_r != ST_TRACK));
  ap_rescale_after_load :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(rescale_decision && (o_nco_est_load || since_load_r < 5'(LOAD_WAIT))));
  ap_ramp_in_track :
  assert property (@(posedge i_clk) !i_rst_n || !(check_ramp_load && state_r != ST_TRACK));
  ap_ramp_own_product :
  assert property (@(posedge i_clk) !i_rst_n || !(check_ramp_load && !mul_check_r));
  ap_retry_presence :
  assert property (@(posedge i_clk) !i_rst_n || !(retry && (!i_presence || retry_left_r == '0)));
  ap_retry_budget :
  assert property (@(posedge i_clk) !i_rst_n || !(retry_left_r > RETRY_MAX));
  ap_mark_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || !(o_mark_clear && (o_mark_set || o_mark_oldest)));

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear || !i_enable) |=> state_r == ST_IDLE)
  else $error("clear or disable did not reach IDLE");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rewind_req |-> state_r == ST_TRACK && $past(
      state_r
  ) == ST_VERIFY)
  else $error("rewind request outside the VERIFY to TRACK step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_start |-> !$past(i_est_busy))
  else $error("estimator started while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_PULLIN |-> !o_car_mode && !o_deliver)
  else $error("PULLIN outputs");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE} |-> !o_gear)
  else $error("track gear before PULLIN");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_timeout |-> $past(timeout))
  else $error("timeout event without a timeout");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nco_held_load |-> o_nco_ramp_load && o_nco_ramp == signed'(held_ramp_r))
  else $error("held load without the held ramp");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || !i_enable)
    hold_rescale_r |-> o_nco_held_load ##1 o_nco_rescale)
  else $error("no rescale after the held load of a rate epoch");

`endif
`endif

endmodule
