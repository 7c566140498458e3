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

  // STATE
  bgm_state_e    state_r;
  bgm_state_e    state_nxt;
  logic          state_change;
  bgm_acq_step_t step;

  assign state_change = state_nxt != state_r;

  always_comb begin
    step.state     = state_r;
    step.state_nxt = state_nxt;
    step.change    = state_change;
  end

  // INPUT CONDITIONS
  // Presence history is held low in IDLE, so a signal that is already present at enable
  // counts as an onset.
  logic presence_d_r;
  logic presence_rise;
  logic mark_rise;
  logic lock;
  logic epoch_in;
  logic mark_valid_r;
  logic mark_onset_r;  // the valid mark was taken at a presence rise

  // A presence rise after the mark of this acquisition, for example at the end of a fade, must
  // not move the mark, because the bits before the fade would be lost with it.
  assign presence_rise = i_presence && !presence_d_r;
  assign mark_rise     = presence_rise && !mark_valid_r;
  assign lock          = i_car_lock && i_tim_lock;
  assign epoch_in      = i_tim_epoch && i_rate_change;

  // TIMERS AND BUDGETS
  logic tick;
  logic timeout;
  logic window_done;
  logic rate_epoch;
  logic retry_left;
  logic fallback_left;
  logic retry;
  logic fallback;
  logic nco_est_load_nxt;
  logic rescale_decision;

  bgm_acq_ctrl_timer #(
      .TO_W  (TO_W),
      .TICK_W(TICK_W)
  ) u_timer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_enable       (i_enable),
      .i_cfg          (i_cfg),
      .i_step         (step),
      .i_presence     (i_presence),
      .i_present      (i_present),
      .i_epoch        (epoch_in),
      .i_est_load     (nco_est_load_nxt),
      .i_rescale      (rescale_decision),
      .i_retry        (retry),
      .i_fallback     (fallback),
      .o_tick         (tick),
      .o_timeout      (timeout),
      .o_window_done  (window_done),
      .o_rate_epoch   (rate_epoch),
      .o_retry_left   (retry_left),
      .o_fallback_left(fallback_left)
  );

  // REPLAY HOLD-OFF AND DECISION POINT
  logic hold_off;
  logic replay_hold;

  bgm_acq_ctrl_replay u_replay (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_enable     (i_enable),
      .i_step       (step),
      .i_rewind_busy(i_rewind_busy),
      .i_rd_index   (i_rd_index),
      .i_wr_index   (i_wr_index),
      .i_rewind_req (o_rewind_req),
      .i_mark_set   (o_mark_set),
      .i_mark_clear (o_mark_clear),
      .i_mark_oldest(o_mark_oldest),
      .o_hold_off   (hold_off),
      .o_replay_hold(replay_hold)
  );

  // ESTIMATOR STARTS AND COLLECTION
  logic est_result;
  logic skip;
  logic job_periodic;

  bgm_acq_ctrl_est u_est (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step        (step),
      .i_tick        (tick),
      .i_periodic    (i_cfg.est_periodic),
      .i_period      (i_cfg.est_period),
      .i_est_busy    (i_est_busy),
      .i_est_done    (i_est_done),
      .i_est_request (i_est_request),
      .o_est_collect (o_est_collect),
      .o_est_start   (o_est_start),
      .o_est_result  (est_result),
      .o_skip        (skip),
      .o_job_periodic(job_periodic)
  );

  // IN-TRACK ESTIMATE CHECK
  // The check is dropped on any state change and on any reference start, which takes the shared
  // multiplier from it.
  logic               false_lock;
  logic               ctrl_mul_start;
  logic signed [31:0] est_word;
  logic               check_mul_start;
  logic signed [31:0] check_mul_a;
  logic        [31:0] check_mul_b;
  logic               check_mul_valid;
  logic signed [63:0] mul_p;
  logic signed [31:0] check_ramp;
  logic               check_ramp_load;

  bgm_acq_ctrl_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_active       (state_r == ST_TRACK && !state_change && !ctrl_mul_start),
      .i_start        (state_r == ST_TRACK && est_result && i_est_valid),
      .i_drop_history (skip || (est_result && !i_est_valid)),
      .i_periodic     (job_periodic),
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
      .i_mul_valid    (check_mul_valid),
      .i_mul_p        (mul_p)
  );

  // HELD STATE AND VERIFY REFERENCE
  logic hold_rescale_nxt;  // rescale after the held load
  logic ref_use;
  logic freq_far;
  logic freq_checked;

  bgm_acq_ctrl_held u_held (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (i_clear),
      .i_enable         (i_enable),
      .i_step           (step),
      .i_est_load       (nco_est_load_nxt),
      .i_rescale        (rescale_decision),
      .i_hold_rescale   (hold_rescale_nxt),
      .i_fallback       (fallback),
      .i_thresh         (i_cfg.false_lock_thresh),
      .i_est_freq       (i_est_freq),
      .i_nco_freq       (i_nco_freq),
      .i_nco_freq_frac  (i_nco_freq_frac),
      .i_nco_ramp       (i_nco_ramp),
      .i_tim_rate       (i_tim_rate),
      .i_nco_scale      (i_nco_scale),
      .i_rate_ratio     (i_rate_ratio),
      .i_est_word       (est_word),
      .i_check_ramp     (check_ramp),
      .i_check_ramp_load(check_ramp_load),
      .i_check_mul_start(check_mul_start),
      .i_check_mul_a    (check_mul_a),
      .i_check_mul_b    (check_mul_b),
      .o_check_mul_valid(check_mul_valid),
      .o_mul_p          (mul_p),
      .o_ctrl_mul_start (ctrl_mul_start),
      .o_ref_use        (ref_use),
      .o_freq_far       (freq_far),
      .o_freq_checked   (freq_checked),
      .o_nco_ramp_load  (o_nco_ramp_load),
      .o_nco_ramp       (o_nco_ramp),
      .o_nco_held_load  (o_nco_held_load),
      .o_nco_held_freq  (o_nco_held_freq),
      .o_tim_rate_load  (o_tim_rate_load),
      .o_tim_rate       (o_tim_rate)
  );

  // STATE MACHINE
  logic mark_valid_nxt;
  logic mark_set_nxt;
  logic mark_clear_nxt;
  logic mark_oldest_nxt;
  logic blind_retry;
  logic rewind_req_nxt;
  logic nco_rescale_nxt;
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
          end else if (i_presence && retry_left) begin
            // A restart keeps the mark of the onset, because the bits from the onset to here
            // would be lost with it while the ring still holds them.
            retry        = 1'b1;
            mark_set_nxt = !(mark_valid_r && mark_onset_r);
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
          end else if (!lock && fallback_left) begin
            fallback  = 1'b1;
            state_nxt = ST_REACQUIRE;
          end else if (!lock) begin
            state_nxt = ST_ESTIMATE;
          end else if (window_done && freq_checked && ref_use && freq_far) begin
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_onset_r <= 1'b0;
    end else if (mark_set_nxt || mark_oldest_nxt) begin
      mark_onset_r <= mark_set_nxt;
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
  logic lock_en_r;
  logic lock_en_nxt;

  // LOCK ENABLE
  assign lock_en_nxt = !(state_nxt inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE});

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
      gear_r          <= 1'b0;
      hold_rescale_r  <= 1'b0;
      lock_en_r       <= 1'b0;
    end else begin
      state_r         <= state_nxt;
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
      gear_r          <= gear_nxt;
      hold_rescale_r  <= hold_rescale_nxt;
      lock_en_r       <= lock_en_nxt;
    end
  end

  // OUTPUTS
  // Delivery starts one cycle after the rewind request. A sample taken with delivery on in the
  // request cycle would move the ring's first undelivered sample to the live point, and the rewind
  // would then start there instead of at the mark.
  assign o_state         = state_r;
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
  assign o_replay_hold   = replay_hold;
  assign o_nco_est_load  = nco_est_load_r;
  assign o_nco_rescale   = nco_rescale_r;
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

  assign in_chain = state_r inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE};
  assign stay_chain = in_chain && state_nxt inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE} &&
      !rescale_decision;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stay_r       <= '0;
      chain_r      <= '0;
      track_lost_r <= 1'b0;
      idle_go_r    <= 1'b0;
    end else begin
      stay_r <= state_change ? '0 : (stay_r == '1) ? stay_r : stay_r + 1'b1;
      if (!stay_chain) begin
        chain_r <= {rescale_decision, CHAIN_W'(0)};
      end else if (chain_r[CHAIN_W-1:0] != '1) begin
        chain_r[CHAIN_W-1:0] <= chain_r[CHAIN_W-1:0] + 1'b1;
      end
      track_lost_r <= state_r == ST_TRACK && !lock && !hold_off;
      idle_go_r    <= state_r == ST_IDLE && i_enable && !i_clear;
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
  ap_hold_return :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(state_r == ST_HOLD && state_nxt == ST_TRACK && !(lock && i_present)));
  ap_lock_en :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (o_lock_en == !(state_r inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE})));
  ap_reacq_bound :
  assert property (@(posedge i_clk) !i_rst_n || !(state_r == ST_REACQUIRE && stay_r > TIMED_BOUND));
  ap_chain_bound :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(in_chain && chain_r[CHAIN_W-1:0] >
                     (chain_r[CHAIN_W] ? EPOCH_CHAIN_BOUND : CHAIN_BOUND)));
  ap_track_reaction :
  assert property (@(posedge i_clk) !i_rst_n || !(track_lost_r && state_r == ST_TRACK));
  ap_idle_exit :
  assert property (@(posedge i_clk) !i_rst_n || !(idle_go_r && state_r == ST_IDLE));
  ap_deliver_states :
  assert property (@(posedge i_clk) !i_rst_n || !(o_deliver && state_r != ST_TRACK && state_r != ST_HOLD));
  ap_ramp_in_track :
  assert property (@(posedge i_clk) !i_rst_n || !(check_ramp_load && state_r != ST_TRACK));
  ap_mark_exclusive :
  assert property (@(posedge i_clk) !i_rst_n || !(o_mark_clear && (o_mark_set || o_mark_oldest)));

`ifndef FORMAL
  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear || !i_enable) |=> state_r == ST_IDLE)
  else $error("clear or disable did not reach IDLE");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1)
    o_rewind_req |-> state_r == ST_TRACK && $past(
      state_r
  ) == ST_VERIFY)
  else $error("rewind request outside the VERIFY to TRACK step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_PULLIN |-> !o_car_mode && !o_deliver)
  else $error("PULLIN outputs");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE} |-> !o_gear)
  else $error("track gear before PULLIN");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1)
    o_ev_timeout |-> $past(timeout))
  else $error("timeout event without a timeout");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || !i_enable)
    hold_rescale_r |-> o_nco_held_load ##1 o_nco_rescale)
  else $error("no rescale after the held load of a rate epoch");

`endif
`endif

endmodule
