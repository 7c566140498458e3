// Acquisition controller bench: cycle model of the state table, directed walk and random inputs.
module tb_acq_ctrl;
  import bgm_pkg::*;

  localparam int WATCHDOG = 300000;
  localparam int RANDOM_CYCLES = 150000;
  localparam int MUL_AT = 33;  // cycles from a multiplier start to its result
  localparam int CHECK_AT = MUL_AT + 2;  // cycles from i_est_done to the false-lock decision
  localparam int RAMP_AT = 3 * MUL_AT + 3;  // cycles from i_est_done to the ramp result
  localparam int REF_AT = MUL_AT + 1;  // cycles from the NCO load decision to the verify reference
  localparam int CMP_DEPTH = 3;  // cycles in VERIFY before the first frequency compare
  localparam int RESCALE_AT = 48;  // cycles from a rate epoch to the rescaled reference
  localparam int LOAD_AT = 15;  // cycles from o_nco_est_load to the loaded NCO word
  localparam int RETRY_MAX = 2;  // estimate restarts in a row while presence holds

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic                      clear;
  logic                      enable;
  bgm_acfg_t                 cfg;
  logic                      rate_change;
  logic                      presence;
  logic                      est_busy;
  logic                      est_done;
  logic                      est_valid;
  logic signed [       31:0] est_freq;
  logic                      est_request;
  logic                      car_lock;
  logic                      tim_lock;
  logic                      present;
  logic                      tim_epoch;
  logic                      rewind_busy;
  logic                      rewind_done;
  logic        [INDEX_W-1:0] rd_index;
  logic        [INDEX_W-1:0] wr_index;
  logic        [       31:0] nco_freq;
  logic        [FREQ_FRAC_W-1:0] nco_freq_frac;
  logic        [       31:0] nco_ramp_now;
  logic        [       31:0] tim_rate_now;
  logic        [       31:0] nco_scale;
  logic        [       31:0] rate_ratio;

  logic                      est_collect;
  logic                      est_start;
  bgm_state_e                state;
  logic                      mark_set;
  logic                      mark_clear;
  logic                      mark_oldest;
  logic                      rewind_req;
  logic                      deliver;
  logic                      track;
  logic                      car_mode;
  logic                      gear;
  logic                      freeze;
  logic                      tim_freeze;
  logic                      lock_en;
  logic                      replay_hold;
  logic                      nco_est_load;
  logic                      nco_rescale;
  logic                      nco_ramp_load;
  logic signed [       31:0] nco_ramp;
  logic signed [       31:0] doppler_rate;
  logic                      nco_held_load;
  logic signed [FREQ_EXT_W-1:0] nco_held_freq;
  logic                      tim_rate_load;
  logic        [       31:0] tim_rate_held;
  logic                      ev_lock;
  logic                      ev_lock_loss;
  logic                      ev_false_lock;
  logic                      ev_est_fail;
  logic                      ev_timeout;

  always #5 clk = ~clk;

  bgm_acq_ctrl dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_enable       (enable),
      .i_cfg          (cfg),
      .i_rate_change  (rate_change),
      .i_presence     (presence),
      .o_est_collect  (est_collect),
      .o_est_start    (est_start),
      .i_est_busy     (est_busy),
      .i_est_done     (est_done),
      .i_est_valid    (est_valid),
      .i_est_freq     (est_freq),
      .i_est_request  (est_request),
      .i_car_lock     (car_lock),
      .i_tim_lock     (tim_lock),
      .i_present      (present),
      .i_tim_epoch    (tim_epoch),
      .i_rewind_busy  (rewind_busy),
      .i_rewind_done  (rewind_done),
      .i_rd_index     (rd_index),
      .i_wr_index     (wr_index),
      .i_nco_freq     (nco_freq),
      .i_nco_freq_frac(nco_freq_frac),
      .i_nco_ramp     (nco_ramp_now),
      .i_tim_rate     (tim_rate_now),
      .i_nco_scale    (nco_scale),
      .i_rate_ratio   (rate_ratio),
      .o_state        (state),
      .o_mark_set     (mark_set),
      .o_mark_clear   (mark_clear),
      .o_mark_oldest  (mark_oldest),
      .o_rewind_req   (rewind_req),
      .o_deliver      (deliver),
      .o_track        (track),
      .o_car_mode     (car_mode),
      .o_gear         (gear),
      .o_freeze       (freeze),
      .o_tim_freeze   (tim_freeze),
      .o_lock_en      (lock_en),
      .o_replay_hold  (replay_hold),
      .o_nco_est_load (nco_est_load),
      .o_nco_rescale  (nco_rescale),
      .o_nco_ramp_load(nco_ramp_load),
      .o_nco_ramp     (nco_ramp),
      .o_doppler_rate (doppler_rate),
      .o_nco_held_load(nco_held_load),
      .o_nco_held_freq(nco_held_freq),
      .o_tim_rate_load(tim_rate_load),
      .o_tim_rate     (tim_rate_held),
      .o_ev_lock      (ev_lock),
      .o_ev_lock_loss (ev_lock_loss),
      .o_ev_false_lock(ev_false_lock),
      .o_ev_est_fail  (ev_est_fail),
      .o_ev_timeout   (ev_timeout)
  );

  // REFERENCE MODEL
  // Model state after the last edge. Pulses are those visible in the current cycle.
  typedef struct packed {
    logic mark_set;
    logic mark_clear;
    logic mark_oldest;
    logic rewind_req;
    logic nco_est_load;
    logic nco_rescale;
    logic ev_lock;
    logic ev_lock_loss;
    logic ev_false_lock;
    logic ev_est_fail;
    logic ev_timeout;
    logic est_start;
    logic ramp_load;
    logic held_load;
    logic rate_load;
  } pulses_t;

  bgm_state_e                m_state;
  pulses_t                   m_pulse;
  int                        m_tick;
  int                        m_timer;
  logic                      m_pres_d;
  logic                      m_mark_valid;
  logic                      m_mark_onset;  // the valid mark came from a presence rise
  logic                      m_want;
  logic                      m_run;
  logic                      m_job_periodic;
  longint                    m_period_count;
  int                        m_calc_age;  // 0 idle, else cycles since the accepted i_est_done
  logic signed [       31:0] m_word;
  logic signed [       31:0] m_diff;
  logic signed [       31:0] m_delta;
  logic                      m_cur_periodic;
  logic                      m_chain;
  logic                      m_hist_valid;
  logic signed [       31:0] m_prev_word;
  logic signed [       31:0] m_doppler;
  logic signed [       31:0] m_ramp;
  logic signed [       31:0] m_ramp_next;
  logic signed [       31:0] m_est_freq_at_done;
  logic        [       31:0] m_scale_at_done;
  logic        [INDEX_W-1:0] m_live_index;
  logic                      m_live_valid;  // live point not yet reached
  logic                      m_ref_use;  // VERIFY checks the NCO frequency
  logic                      m_ref_ready;
  logic        [       31:0] m_ref;
  logic        [       31:0] m_ref_next;
  int                        m_ref_wait;
  int                        m_fill;
  logic        [       31:0] m_nco_d1;  // i_nco_freq one, two and three cycles back
  logic        [       31:0] m_nco_d2;
  logic        [       31:0] m_nco_d3;
  logic        [       31:0] m_thresh_prev;
  int                        m_fallback_left;  // losses of lock in VERIFY that go to REACQUIRE
  int                        m_retry_left;  // estimate restarts allowed while presence holds
  logic        [INDEX_W-1:0] m_decision;  // write index at the last o_mark_set
  logic                      m_decision_valid;
  logic                      m_replay_hold;
  logic                      m_busy_d;  // i_rewind_busy one cycle earlier
  int                        m_load_wait;  // cycles until a rate epoch may follow an estimate load
  logic                      m_epoch_held;
  int                        fallbacks = 0;
  int                        retries = 0;
  logic                      m_gear;  // track gear, registered from the next state
  logic                      m_lock_en;
  logic                      m_collect;
  logic                      m_present_d;
  int                        m_restart_left;  // hold timer restarts left in this HOLD
  logic                      m_hold_rescale;  // rescale due one cycle after the held load
  logic        [FREQ_EXT_W-1:0] m_held_freq;
  logic        [       31:0] m_held_ramp;
  logic        [       31:0] m_held_rate;
  int                        hold_restarts = 0;
  int                        held_loads = 0;
  int                        early_gears = 0;  // cycles with the track gear in PULLIN or REACQUIRE

  function automatic logic signed [31:0] sat(longint value);
    if (value > 64'sd2147483647) return 32'sh7FFF_FFFF;
    if (value < -64'sd2147483648) return 32'sh8000_0000;
    return 32'(value);
  endfunction

  // Held word times RATE_RATIO (UQ2.30), as the NCO rescales it
  function automatic logic [31:0] rescaled(logic [31:0] freq, logic [31:0] ratio);
    longint product = longint'($signed(freq)) * longint'({32'd0, ratio});
    return product[61:30];
  endfunction

  function automatic int log2_floor(logic [31:0] value);
    int result = 0;
    for (int b = 0; b < 32; b++) if (value[b]) result = b;
    return result;
  endfunction

  task automatic m_reset();
    m_state        = ST_IDLE;
    m_pulse        = '0;
    m_tick         = 0;
    m_timer        = 0;
    m_pres_d       = 1'b0;
    m_mark_valid   = 1'b0;
    m_mark_onset   = 1'b0;
    m_want         = 1'b0;
    m_run          = 1'b0;
    m_job_periodic = 1'b0;
    m_period_count = 0;
    m_calc_age     = 0;
    m_hist_valid   = 1'b0;
    m_cur_periodic = 1'b0;
    m_chain        = 1'b0;
    m_doppler      = '0;
    m_ramp         = '0;
    m_live_index   = '0;
    m_live_valid   = 1'b0;
    m_ref_use      = 1'b0;
    m_ref_ready    = 1'b0;
    m_ref_wait     = 0;
    m_fill         = 0;
    m_fallback_left = 0;
    m_retry_left   = RETRY_MAX;
    m_decision     = '0;
    m_decision_valid = 1'b0;
    m_replay_hold  = 1'b0;
    m_busy_d       = 1'b0;
    m_load_wait    = 0;
    m_epoch_held   = 1'b0;
    m_gear         = 1'b0;
    m_lock_en      = 1'b0;
    m_collect      = 1'b0;
    m_present_d    = 1'b0;
    m_restart_left = 2;
    m_hold_rescale = 1'b0;
    m_held_freq    = '0;
    m_held_ramp    = '0;
    m_held_rate    = '0;
  endtask

  task automatic m_step();
    bgm_state_e next;
    pulses_t    p;
    logic       lock_now;
    logic       rise;
    logic       result;
    logic       tick;
    logic       timed_out;
    int         limit;
    int         div;
    logic       changed;
    logic       due;
    logic       rerun_req;
    logic       rerun;
    logic       skip;
    logic       false_lock;
    logic       want;
    logic       run;
    logic       leave_track;
    logic       hold_off;
    logic       live_drop;
    logic       live_set;
    longint     product;
    logic       checked;
    logic       far;
    logic       fallback;
    logic       retry;
    logic       epoch_in;
    logic       epoch_now;
    logic       hold_epoch;
    logic       rescale_dec;
    logic       restart;
    logic [31:0] held_word;

    // compare history runs through reset
    far = $unsigned(m_nco_d3 - m_ref) > m_thresh_prev &&
        $unsigned(m_ref - m_nco_d3) > m_thresh_prev;
    m_nco_d3 = m_nco_d2;
    m_nco_d2 = m_nco_d1;
    m_nco_d1 = nco_freq;
    m_thresh_prev = cfg.false_lock_thresh;

    if (!rst_n) begin
      m_reset();
      return;
    end

    // verify reference from the NCO load
    if (m_ref_wait > 0) begin
      m_ref_wait--;
      if (m_ref_wait == 0) begin
        m_ref_ready = 1'b1;
        m_ref       = m_ref_next;
      end
    end
    checked  = !m_ref_use || m_fill == CMP_DEPTH;

    p        = '0;
    hold_epoch = 1'b0;
    held_word = m_held_freq[FREQ_EXT_W-1:FREQ_FRAC_W];
    fallback = 1'b0;
    retry    = 1'b0;
    next     = m_state;
    live_set = 1'b0;
    live_drop = !($signed(rd_index - m_live_index) < 0) && !rewind_busy && !m_pulse.rewind_req;
    hold_off = rewind_busy || (m_live_valid && $signed(rd_index - m_live_index) < 0);
    lock_now = car_lock && tim_lock;
    epoch_in = tim_epoch && rate_change;
    epoch_now = (epoch_in || m_epoch_held) && m_load_wait == 0;
    rise     = presence && !m_pres_d;
    result   = m_run && est_done;
    div      = (cfg.tick_div == 0) ? 1 : int'(cfg.tick_div);
    tick     = m_tick + 1 >= div;
    case (m_state)
      ST_PRESENCE:  limit = int'(cfg.to_presence);
      ST_ESTIMATE:  limit = int'(cfg.to_estimate);
      ST_PULLIN:    limit = int'(cfg.to_pullin);
      ST_VERIFY:    limit = int'(cfg.to_verify);
      ST_HOLD:      limit = int'(cfg.to_hold);
      ST_REACQUIRE: limit = int'(cfg.to_reacq);
      default:      limit = 65535;
    endcase
    timed_out = m_timer >= limit;
    false_lock = m_calc_age == CHECK_AT && m_state == ST_TRACK &&
        $unsigned(m_diff[31] ? -m_diff : m_diff) > cfg.false_lock_thresh;

    // state table
    if (clear || !enable) begin
      next = ST_IDLE;
    end else begin
      case (m_state)
        ST_IDLE: next = ST_PRESENCE;
        ST_PRESENCE: begin
          if (rise) begin
            p.mark_set = 1'b1;
            next = ST_ESTIMATE;
          end else if (presence && m_retry_left > 0) begin
            retry = 1'b1;
            p.mark_set = !(m_mark_valid && m_mark_onset);
            next = ST_ESTIMATE;
          end else if (timed_out) begin
            p.mark_oldest = 1'b1;
            p.ev_timeout = 1'b1;
            next = ST_ESTIMATE;
          end
        end
        ST_ESTIMATE: begin
          p.mark_set = rise && !m_mark_valid;
          if (result) begin
            p.nco_est_load = est_valid;
            p.ev_est_fail = !est_valid;
            next = est_valid ? ST_PULLIN : ST_PRESENCE;
          end else if (timed_out) begin
            p.ev_timeout = 1'b1;
            next = ST_PRESENCE;
          end
        end
        ST_PULLIN: begin
          p.mark_set = rise && !m_mark_valid;
          if (epoch_now) begin
            p.nco_rescale = 1'b1;
            next = ST_REACQUIRE;
          end else if (lock_now) begin
            next = ST_VERIFY;
          end else if (timed_out) begin
            p.ev_timeout = 1'b1;
            next = ST_ESTIMATE;
          end
        end
        ST_VERIFY: begin
          if (epoch_now) begin
            p.nco_rescale = 1'b1;
            next = ST_REACQUIRE;
          end else if (!lock_now && m_fallback_left > 0) begin
            fallback = 1'b1;
            next = ST_REACQUIRE;
          end else if (!lock_now) begin
            next = ST_ESTIMATE;
          end else if (m_timer >= cfg.verify_window && checked && m_ref_use && far) begin
            p.ev_false_lock = 1'b1;
            next = ST_ESTIMATE;
          end else if (m_timer >= cfg.verify_window && checked) begin
            p.ev_lock = 1'b1;
            p.rewind_req = 1'b1;
            m_live_index = wr_index;
            m_live_valid = 1'b1;
            live_set = 1'b1;
            next = ST_TRACK;
          end else if (timed_out) begin
            p.ev_timeout = 1'b1;
            next = ST_ESTIMATE;
          end
        end
        ST_TRACK: begin
          if (epoch_now) begin
            p.nco_rescale = 1'b1;
            next = ST_REACQUIRE;
          end else if (false_lock) begin
            p.ev_false_lock = 1'b1;
            p.nco_est_load = 1'b1;
            next = ST_REACQUIRE;
          end else if (!lock_now && !hold_off) begin
            p.ev_lock_loss = 1'b1;
            next = ST_HOLD;
          end
        end
        ST_HOLD: begin
          if (epoch_now) begin
            hold_epoch = 1'b1;
            next = ST_REACQUIRE;
          end else if (lock_now && present) begin
            next = ST_TRACK;
          end else if (timed_out) begin
            p.ev_timeout = 1'b1;
            next = ST_REACQUIRE;
          end
        end
        ST_REACQUIRE: begin
          p.mark_set = rise && !m_mark_valid;
          p.nco_rescale = epoch_now;
          if (lock_now) begin
            next = ST_VERIFY;
          end else if (timed_out) begin
            p.ev_timeout = 1'b1;
            next = ST_ESTIMATE;
          end
        end
        default: next = ST_IDLE;
      endcase
    end
    changed = next != m_state;
    rescale_dec = p.nco_rescale || hold_epoch;
    restart = m_state == ST_HOLD && !changed && present && !m_present_d && m_restart_left > 0;

    // replay hold in the first cycle of a rewind, and while the reader is before the presence
    // decision point in either pass
    m_replay_hold = m_state == ST_TRACK && !changed && m_decision_valid && hold_off &&
        ((rewind_busy && !m_busy_d) || $signed(rd_index - m_decision) < 0);
    m_busy_d = rewind_busy;
    if (clear || !enable) begin
      m_decision       = '0;
      m_decision_valid = 1'b0;
    end else if (m_pulse.mark_set) begin
      m_decision       = wr_index;
      m_decision_valid = 1'b1;
    end else if (m_pulse.mark_clear || m_pulse.mark_oldest) begin
      m_decision_valid = 1'b0;
    end else if (m_state == ST_TRACK && !m_pulse.rewind_req && !hold_off) begin
      m_decision_valid = 1'b0;
    end else if (24'((wr_index >> 16) - (m_decision >> 16)) > 24'd1) begin
      m_decision_valid = 1'b0;
    end

    // reference capture and compare fill
    if (m_state == ST_ESTIMATE && next == ST_PULLIN) begin
      m_ref_next  = to_word(est_freq, nco_scale);
      m_ref_wait  = REF_AT;
      m_ref_use   = 1'b1;
      m_ref_ready = 1'b0;
    end else if (rescale_dec) begin
      m_ref_next  = rescaled(hold_epoch ? held_word : nco_freq, rate_ratio);
      m_ref_wait  = RESCALE_AT;
      m_ref_use   = 1'b1;
      m_ref_ready = 1'b0;
    end else if (next == ST_REACQUIRE && changed && !fallback) begin
      m_ref_wait  = 0;
      m_ref_use   = 1'b1;
      m_ref_ready = 1'b1;
      m_ref       = p.nco_est_load ? m_word : held_word;
    end
    if (clear || !enable) begin
      m_ref_wait  = 0;
      m_ref_use   = 1'b0;
      m_ref_ready = 1'b0;
    end
    if (clear || !enable) begin
      m_load_wait  = 0;
      m_epoch_held = 1'b0;
    end else begin
      m_epoch_held = (epoch_in || m_epoch_held) && m_load_wait != 0;
      if (m_load_wait > 0) m_load_wait--;
      if (p.nco_est_load) m_load_wait = LOAD_AT;
    end
    if (p.nco_est_load) m_fallback_left = 1;
    if (rescale_dec) m_fallback_left = 2;
    if (fallback) m_fallback_left--;
    if (!(next inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE})) m_fallback_left = 0;
    if (fallback) fallbacks++;
    if (retry) begin
      m_retry_left--;
      retries++;
    end
    if (clear || !enable || !presence || p.nco_est_load) m_retry_left = RETRY_MAX;
    if (changed || m_state != ST_VERIFY || !m_ref_ready) m_fill = 0;
    else if (m_fill < CMP_DEPTH) m_fill++;

    leave_track = (m_state == ST_TRACK || m_state == ST_HOLD) && next != ST_TRACK &&
        next != ST_HOLD;
    p.mark_clear = leave_track;
    if (next == ST_ESTIMATE && changed && !m_mark_valid && !p.mark_set) p.mark_oldest = 1'b1;
    if (clear || !enable || p.mark_clear || rewind_done) m_mark_valid = 1'b0;
    if (p.mark_set || p.mark_oldest) begin
      m_mark_valid = 1'b1;
      m_mark_onset = p.mark_set;
    end

    // estimator starts and in-track reruns
    due       = cfg.est_periodic && m_period_count >= longint'(cfg.est_period);
    rerun_req = m_state == ST_TRACK && !changed && (est_request || due);
    rerun     = rerun_req && !est_busy && !m_run && !m_want;
    skip      = rerun_req && due && !rerun;
    want      = m_want;
    run       = m_run;
    if (result) run = 1'b0;
    if (changed) begin
      want = next == ST_ESTIMATE;
      run  = 1'b0;
    end else if (rerun) begin
      want = 1'b1;
      m_job_periodic = due && !est_request;
    end
    if (want && !run && !est_busy) begin
      p.est_start = 1'b1;
      want = 1'b0;
      run = 1'b1;
    end
    if (next == ST_ESTIMATE && changed) m_job_periodic = 1'b0;

    // in-track estimate check, at fixed distances from the accepted i_est_done
    if (m_calc_age == 0) begin
      if (m_state == ST_TRACK && result && est_valid) begin
        m_calc_age = 1;
        m_est_freq_at_done = est_freq;
        m_scale_at_done = nco_scale;
        m_cur_periodic = m_job_periodic;
      end
    end else begin
      if (m_calc_age == MUL_AT) begin
        product = longint'(m_est_freq_at_done) * longint'({32'd0, m_scale_at_done});
        m_word  = product[55:24];
        m_diff  = product[55:24] - nco_freq;
      end
      if (m_calc_age == MUL_AT + 1) m_delta = m_word - m_prev_word;
      if (m_calc_age == CHECK_AT) begin
        m_chain = 1'b0;
        if (!false_lock) begin
          m_prev_word = m_word;
          if (m_hist_valid) begin
            m_doppler = m_delta;
            if (cfg.ramp_preload && m_cur_periodic) begin
              product = (longint'(m_delta) * longint'({32'd0, nco_scale})) >>>
                  log2_floor(cfg.est_period);
              m_ramp_next = sat((longint'(sat(product)) * 109227) >>> 16);
              m_chain = 1'b1;
            end
          end
          m_hist_valid = 1'b1;
        end
      end
      if (m_calc_age == RAMP_AT) begin
        m_ramp = m_ramp_next;
        p.ramp_load = 1'b1;
      end
      if ((m_calc_age == CHECK_AT && !m_chain) || m_calc_age == RAMP_AT) m_calc_age = 0;
      else m_calc_age++;
    end
    if (skip || (result && !est_valid)) m_hist_valid = 1'b0;
    if (m_state != ST_TRACK || changed || p.nco_rescale) begin
      m_calc_age   = 0;
      m_hist_valid = 1'b0;
      p.ramp_load  = 1'b0;
    end
    if (!live_set && live_drop) m_live_valid = 1'b0;
    if (clear) begin
      m_doppler    = '0;
      m_live_index = '0;
      m_live_valid = 1'b0;
    end

    // period counter and time base
    if (m_state != ST_TRACK || changed || rerun || skip) m_period_count = 0;
    else if (tick) m_period_count++;
    if (changed || restart) begin
      m_tick  = 0;
      m_timer = 0;
    end else begin
      m_tick = tick ? 0 : m_tick + 1;
      if (tick && m_timer < 65535) m_timer++;
    end

    m_gear   = next inside {ST_VERIFY, ST_TRACK, ST_HOLD} ||
        (next inside {ST_PULLIN, ST_REACQUIRE} && car_lock);
    // held state, hold timer restarts, lock enable and collection
    if (restart) hold_restarts++;
    if (next != ST_HOLD || changed) m_restart_left = 2;
    else if (restart) m_restart_left--;
    p.held_load = m_state == ST_HOLD && next == ST_REACQUIRE;
    p.rate_load = p.held_load && !hold_epoch;
    if (p.held_load) begin
      p.ramp_load = 1'b1;
      m_ramp = m_held_ramp;
      held_loads++;
    end
    if (m_state == ST_TRACK && next inside {ST_HOLD, ST_REACQUIRE}) begin
      m_held_freq = {nco_freq, nco_freq_frac};
      m_held_ramp = nco_ramp_now;
      m_held_rate = tim_rate_now;
    end
    p.nco_rescale = p.nco_rescale || (m_hold_rescale && !clear && enable);
    m_hold_rescale = hold_epoch;
    m_lock_en = !(next inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE});
    m_collect = next == ST_PRESENCE || (m_state == ST_PRESENCE && p.est_start);
    m_present_d = present;

    m_pres_d = presence && m_state != ST_IDLE;
    m_want   = want;
    m_run    = run;
    m_state  = next;
    m_pulse  = p;
  endtask

  // CYCLE CHECK
  int cycle = 0;
  int errors = 0;
  int visits[8];
  int transitions[8][8];

  task automatic fail(string what);
    $display("cycle %0d: %s (model state %s, dut %s)", cycle, what, m_state.name(), state.name());
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  bgm_state_e last_state = ST_IDLE;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
    if (rst_n) begin
      if (state !== m_state) fail("state");
      if (est_collect !== m_collect) fail("o_est_collect");
      if (est_collect && !(m_state == ST_PRESENCE || (m_state == ST_ESTIMATE && est_start)))
        fail("o_est_collect outside PRESENCE and its start pulse");
      if (lock_en !== m_lock_en) fail("o_lock_en");
      if (lock_en !== !(state inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE}))
        fail("o_lock_en against the state");
      if (nco_held_load !== m_pulse.held_load) fail("o_nco_held_load");
      if (tim_rate_load !== m_pulse.rate_load) fail("o_tim_rate_load");
      if (nco_held_freq !== m_held_freq) fail("o_nco_held_freq");
      if (tim_rate_held !== m_held_rate) fail("o_tim_rate");
      if (deliver !== ((m_state == ST_TRACK && !m_pulse.rewind_req) || m_state == ST_HOLD))
        fail("o_deliver");
      if (track !== (m_state == ST_TRACK)) fail("o_track");
      if (car_mode !== (m_state inside {ST_VERIFY, ST_TRACK, ST_HOLD})) fail("o_car_mode");
      if (gear !== m_gear) fail("o_gear");
      if (gear && m_state inside {ST_PULLIN, ST_REACQUIRE}) early_gears++;
      if (freeze !== (m_state == ST_HOLD)) fail("o_freeze");
      if (tim_freeze !== (m_state inside {ST_IDLE, ST_PRESENCE, ST_ESTIMATE, ST_HOLD}))
        fail("o_tim_freeze");
      if (replay_hold !== m_replay_hold) fail("o_replay_hold");
      if (est_start !== m_pulse.est_start) fail("o_est_start");
      if (mark_set !== m_pulse.mark_set) fail("o_mark_set");
      if (mark_clear !== m_pulse.mark_clear) fail("o_mark_clear");
      if (mark_oldest !== m_pulse.mark_oldest) fail("o_mark_oldest");
      if (rewind_req !== m_pulse.rewind_req) fail("o_rewind_req");
      if (nco_est_load !== m_pulse.nco_est_load) fail("o_nco_est_load");
      if (nco_rescale !== m_pulse.nco_rescale) fail("o_nco_rescale");
      if (nco_ramp_load !== m_pulse.ramp_load) fail("o_nco_ramp_load");
      if (m_pulse.ramp_load && nco_ramp !== m_ramp)
        fail($sformatf("o_nco_ramp %0d, model %0d", nco_ramp, m_ramp));
      if (doppler_rate !== m_doppler)
        fail($sformatf("o_doppler_rate %0d, model %0d", doppler_rate, m_doppler));
      if (ev_lock !== m_pulse.ev_lock) fail("o_ev_lock");
      if (ev_lock_loss !== m_pulse.ev_lock_loss) fail("o_ev_lock_loss");
      if (ev_false_lock !== m_pulse.ev_false_lock) fail("o_ev_false_lock");
      if (ev_est_fail !== m_pulse.ev_est_fail) fail("o_ev_est_fail");
      if (ev_timeout !== m_pulse.ev_timeout) fail("o_ev_timeout");
      visits[state]++;
      transitions[last_state][state]++;
      last_state = state;
    end
    m_step();
  end

  // STIMULUS HELPERS
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  task automatic wait_state(input bgm_state_e target, input int limit);
    int waited = 0;
    while (state != target) begin
      step();
      waited++;
      if (waited > limit)
        $fatal(1, "no %s within %0d cycles (in %s)", target.name(), limit, state.name());
    end
  endtask

  task automatic expect_pulse(input string name, input logic value);
    if (!value) $fatal(1, "expected %s at cycle %0d", name, cycle);
  endtask

  // Estimator stand-in: busy for a few cycles after a start, then done.
  logic start_seen = 1'b0;

  always @(posedge clk) begin
    if (est_start) start_seen = 1'b1;
    else if (!(state inside {ST_ESTIMATE, ST_TRACK})) start_seen = 1'b0;
  end

  task automatic run_estimate(input logic valid, input logic signed [31:0] freq);
    while (!start_seen) step();
    start_seen = 1'b0;
    step();
    est_busy = 1'b1;
    step(6);
    est_busy  = 1'b0;
    est_done  = 1'b1;
    est_valid = valid;
    est_freq  = freq;
    step();
    est_done  = 1'b0;
    est_valid = 1'b0;
  endtask

  task automatic set_lock(input logic value);
    car_lock = value;
    tim_lock = value;
  endtask

  // Rate change taken at a timing epoch in the same clock
  task automatic rate_epoch();
    rate_change = 1'b1;
    tim_epoch   = 1'b1;
    step();
    tim_epoch   = 1'b0;
    rate_change = 1'b0;
  endtask

  task automatic default_inputs();
    clear       = 1'b0;
    enable      = 1'b0;
    rate_change = 1'b0;
    presence    = 1'b0;
    est_busy    = 1'b0;
    est_done    = 1'b0;
    est_valid   = 1'b0;
    est_freq    = '0;
    est_request = 1'b0;
    car_lock    = 1'b0;
    tim_lock    = 1'b0;
    present     = 1'b1;
    tim_epoch   = 1'b0;
    rewind_busy = 1'b0;
    rewind_done = 1'b0;
    rd_index    = '0;
    wr_index    = '0;
    nco_freq    = '0;
    nco_freq_frac = '0;
    nco_ramp_now = '0;
    tim_rate_now = 32'h4800_0000;
    nco_scale   = 32'd251658;
    rate_ratio  = 32'h4000_0000;
  endtask

  task automatic default_cfg();
    cfg                   = '0;
    cfg.tick_div          = 16'd3;
    cfg.to_presence       = 16'd20;
    cfg.to_estimate       = 16'd30;
    cfg.to_pullin         = 16'd15;
    cfg.to_verify         = 16'd12;
    cfg.to_hold           = 16'd10;
    cfg.to_reacq          = 16'd14;
    cfg.verify_window     = 16'd4;
    cfg.false_lock_thresh = 32'd2_147_484;
    cfg.settle_len        = 16'd100;
    cfg.est_period        = 32'd16;
    cfg.est_periodic      = 1'b0;
    cfg.ramp_preload      = 1'b0;
  endtask

  // Frequency word of an estimate, by the documented conversion
  function automatic logic [31:0] to_word(logic signed [31:0] freq, logic [31:0] scale);
    longint product = longint'(freq) * longint'({32'd0, scale});
    return product[55:24];
  endfunction

  // Reach PULLIN from enable with a given estimate
  task automatic reach_pullin(input logic signed [31:0] freq);
    presence = 1'b0;
    set_lock(1'b0);
    enable = 1'b1;
    wait_state(ST_PRESENCE, 5);
    step(3);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    run_estimate(1'b1, freq);
    wait_state(ST_PULLIN, 3);
  endtask

  // Reach TRACK from enable with a given estimate
  task automatic acquire(input logic signed [31:0] freq);
    reach_pullin(freq);
    nco_freq = to_word(freq, nco_scale);
    step(4);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
  endtask

  int     ramp_loads = 0;
  int     false_locks = 0;
  longint last_ramp = 0;

  always @(posedge clk) begin
    if (rst_n && ev_false_lock) false_locks++;
    if (rst_n && nco_ramp_load && !nco_held_load) begin
      ramp_loads++;
      last_ramp = longint'(nco_ramp);
    end
  end

  // DIRECTED WALK
  task automatic directed();
    int     t0;
    longint ideal_ramp;

    // enable, presence, estimate, pull-in, verify, track
    enable = 1'b1;
    wait_state(ST_PRESENCE, 3);
    step(5);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    expect_pulse("mark_set", mark_set);
    expect_pulse("est_start", est_start);
    expect_pulse("est_collect", est_collect);
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    expect_pulse("nco_est_load", nco_est_load);
    nco_freq = to_word(32'sd715_827_883, nco_scale);
    step(REF_AT - 4);  // reference ready before VERIFY
    car_lock = 1'b1;
    step(3);
    if (state != ST_PULLIN) $fatal(1, "VERIFY on carrier lock alone");
    tim_lock = 1'b1;
    wait_state(ST_VERIFY, 3);
    t0 = cycle;
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);
    expect_pulse("rewind_req", rewind_req);
    if (cycle - t0 != 4 * 3 + 1) $fatal(1, "verify window took %0d cycles", cycle - t0);

    // rerun on request, matching estimate: stays in TRACK
    step(3);
    est_request = 1'b1;
    step();
    est_request = 1'b0;
    run_estimate(1'b1, 32'sd715_827_883);
    step(CHECK_AT + 13);
    if (state != ST_TRACK) $fatal(1, "left TRACK on a good estimate");

    // rerun, estimate 40 kHz away at 10 Mbps: false lock
    est_request = 1'b1;
    step();
    est_request = 1'b0;
    run_estimate(1'b1, 32'sd715_827_883 + 32'sd286_331_153);
    wait_state(ST_REACQUIRE, CHECK_AT + 5);
    expect_pulse("ev_false_lock", ev_false_lock);
    expect_pulse("nco_est_load", nco_est_load);
    expect_pulse("mark_clear", mark_clear);
    nco_freq = to_word(32'sd715_827_883 + 32'sd286_331_153, nco_scale);

    // reacquire with lock still held goes to VERIFY, then TRACK
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);

    // lock loss, then lock back: HOLD and TRACK
    step(2);
    car_lock = 1'b0;
    wait_state(ST_HOLD, 2);
    expect_pulse("ev_lock_loss", ev_lock_loss);
    step(4);
    car_lock = 1'b1;
    wait_state(ST_TRACK, 2);

    // loss during a rewind waits for the rewind
    rewind_busy = 1'b1;
    tim_lock = 1'b0;
    step(10);
    if (state != ST_TRACK) $fatal(1, "lock loss taken during a rewind");
    rewind_busy = 1'b0;
    wait_state(ST_HOLD, 2);

    // after a rewind, loss of lock waits until the reader is back at the live index
    wr_index = 40'd5000;
    rd_index = 40'd5000;
    set_lock(1'b1);
    wait_state(ST_TRACK, 2);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    wait_state(ST_REACQUIRE, 40);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    rd_index = 40'd1000;
    wait_state(ST_TRACK, 40);
    wr_index = 40'd5200;
    tim_lock = 1'b0;
    step(10);
    if (state != ST_TRACK) $fatal(1, "lock loss taken while replaying");
    rd_index = 40'd4999;
    step(2);
    if (state != ST_TRACK) $fatal(1, "lock loss taken one sample before the live index");
    rd_index = 40'd5000;
    wait_state(ST_HOLD, 2);
    rd_index = wr_index;

    // hold timeout: REACQUIRE, mark cleared, then reacquire timeout: ESTIMATE with oldest mark
    t0 = cycle;
    wait_state(ST_REACQUIRE, 40);
    if (cycle - t0 > 10 * 3 + 1) $fatal(1, "hold timeout late");
    expect_pulse("ev_timeout", ev_timeout);
    expect_pulse("mark_clear", mark_clear);
    if (deliver) $fatal(1, "delivery on in REACQUIRE");
    wait_state(ST_ESTIMATE, 50);
    expect_pulse("ev_timeout", ev_timeout);
    expect_pulse("mark_oldest", mark_oldest);

    // presence rising again while estimating keeps the mark taken at the oldest sample
    presence = 1'b0;
    step(2);
    presence = 1'b1;
    step();
    if (mark_set) $fatal(1, "presence rise moved a valid mark in ESTIMATE");

    // invalid estimate: PRESENCE with est_fail
    run_estimate(1'b0, '0);
    wait_state(ST_PRESENCE, 3);
    expect_pulse("ev_est_fail", ev_est_fail);

    // immediate restarts while presence holds, then the blind retry. The first restart replaces
    // the mark at the oldest sample, and the second keeps the mark the first one took.
    for (int r = 0; r < RETRY_MAX; r++) begin
      wait_state(ST_ESTIMATE, 2);
      if (r == 0) expect_pulse("mark_set", mark_set);
      else if (mark_set) $fatal(1, "estimate restart moved the mark of the previous restart");
      if (ev_timeout || mark_oldest) $fatal(1, "estimate restart %0d taken as a blind retry", r);
      run_estimate(1'b0, '0);
      wait_state(ST_PRESENCE, 3);
    end
    step(10);
    if (state != ST_PRESENCE) $fatal(1, "estimate restarted beyond its budget");
    wait_state(ST_ESTIMATE, 70);
    expect_pulse("mark_oldest", mark_oldest);
    expect_pulse("ev_timeout", ev_timeout);

    // estimate timeout
    wait_state(ST_PRESENCE, 100);
    expect_pulse("ev_timeout", ev_timeout);

    // pull-in timeout, then verify loss and verify timeout
    presence = 1'b0;
    set_lock(1'b0);
    wait_state(ST_ESTIMATE, 70);
    run_estimate(1'b1, 32'sd5);
    wait_state(ST_PULLIN, 3);
    wait_state(ST_ESTIMATE, 60);
    expect_pulse("ev_timeout", ev_timeout);
    run_estimate(1'b1, 32'sd5);
    wait_state(ST_PULLIN, 3);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    step(2);
    tim_lock = 1'b0;
    wait_state(ST_REACQUIRE, 2);
    if (ev_timeout || ev_false_lock || est_start || nco_est_load || nco_rescale || mark_clear ||
        mark_set || mark_oldest)
      $fatal(1, "pulse on the verify fallback");
    step(3);
    tim_lock = 1'b1;
    wait_state(ST_VERIFY, 2);
    step(2);
    tim_lock = 1'b0;
    wait_state(ST_ESTIMATE, 2);
    if (ev_timeout) $fatal(1, "verify loss counted as a timeout");
    expect_pulse("est_start", est_start);

    // verify fallback, then the reacquire timeout starts an estimate
    tim_lock = 1'b1;
    run_estimate(1'b1, 32'sd5);
    wait_state(ST_VERIFY, 5);
    step(2);
    set_lock(1'b0);
    wait_state(ST_REACQUIRE, 2);
    t0 = cycle;
    wait_state(ST_ESTIMATE, 60);
    expect_pulse("ev_timeout", ev_timeout);
    if (cycle - t0 != 14 * 3 + 1) $fatal(1, "reacquire after a fallback took %0d cycles", cycle - t0);
    set_lock(1'b1);
    cfg.verify_window = 16'd40;
    run_estimate(1'b1, 32'sd5);
    wait_state(ST_VERIFY, 5);
    wait_state(ST_ESTIMATE, 60);
    expect_pulse("ev_timeout", ev_timeout);
    cfg.verify_window = 16'd4;

    // rate change in TRACK: REACQUIRE with rescale
    enable = 1'b0;
    step(2);
    if (state != ST_IDLE) $fatal(1, "disable did not reach IDLE");
    acquire(32'sd77);
    rate_change = 1'b1;
    step(3);
    if (state != ST_TRACK) $fatal(1, "rate change without an epoch");
    tim_epoch = 1'b1;
    step();
    tim_epoch   = 1'b0;
    rate_change = 1'b0;
    if (state != ST_REACQUIRE || !nco_rescale || !mark_clear) $fatal(1, "rate change");
    set_lock(1'b0);
    step(20);
    set_lock(1'b1);
    wait_state(ST_TRACK, 40);

    // periodic estimates with ramp preload: rate and ramp from two estimates
    cfg.est_periodic = 1'b1;
    cfg.ramp_preload = 1'b1;
    cfg.false_lock_thresh = 32'hFFFF_FFFF;
    cfg.est_period = 32'd64;  // longer than the check sequence
    for (int n = 0; n < 3; n++) begin
      run_estimate(1'b1, 32'sd715_827_883 + n * 32'sd71_583);
    end
    step(RAMP_AT + 10);
    if (doppler_rate != $signed(
            to_word(32'sd715_971_049, nco_scale) - to_word(32'sd715_899_466, nco_scale)
        ))
      $fatal(1, "doppler rate %0d", doppler_rate);
    if (ramp_loads != 2) $fatal(1, "%0d ramp preloads, expected 2", ramp_loads);
    // 5/3 * delta * NCO_SCALE / EST_PERIOD in F_ext LSB per sample, within the 5/3 rounding
    ideal_ramp = longint'(doppler_rate) * 251658 * 5 / 3 / longint'(cfg.est_period);
    if (last_ramp - ideal_ramp > ideal_ramp / 50000 + 2 ||
        ideal_ramp - last_ramp > ideal_ramp / 50000 + 2)
      $fatal(1, "ramp preload %0d for rate %0d", last_ramp, doppler_rate);
    cfg.est_periodic = 1'b0;
    cfg.ramp_preload = 1'b0;
    cfg.false_lock_thresh = 32'd2_147_484;
    cfg.est_period = 32'd16;

    // clear from TRACK
    clear = 1'b1;
    step();
    if (state != ST_IDLE || !mark_clear) $fatal(1, "clear from TRACK");
    step(3);
    clear = 1'b0;
    wait_state(ST_PRESENCE, 3);

    // replay hold from the mark to the presence decision point
    presence = 1'b0;
    set_lock(1'b0);
    wr_index = 40'd9000;
    rd_index = 40'd9000;
    step(2);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    expect_pulse("mark_set", mark_set);
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    nco_freq = to_word(32'sd715_827_883, nco_scale);
    step(REF_AT);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wr_index = 40'd12000;
    rd_index = 40'd12000;
    wait_state(ST_TRACK, 40);
    step();
    rewind_busy = 1'b1;
    step();
    if (!replay_hold) $fatal(1, "no replay hold in the first cycle of a rewind");
    step();
    if (replay_hold) $fatal(1, "replay hold in a settle pass past the decision point");
    rd_index = 40'd8000;
    step(2);
    if (!replay_hold) $fatal(1, "no replay hold in the rewind before the decision point");
    rewind_busy = 1'b0;
    rd_index = 40'd8999;
    step(2);
    if (!replay_hold) $fatal(1, "no replay hold one sample before the decision point");
    set_lock(1'b0);
    step(2);
    if (state != ST_TRACK) $fatal(1, "lock loss taken while replaying");
    set_lock(1'b1);
    rd_index = 40'd9000;
    step(2);
    if (replay_hold) $fatal(1, "replay hold at the decision point");
    rd_index = 40'd12000;
    step(2);
    rewind_busy = 1'b1;
    rd_index = 40'd8000;
    step(2);
    if (replay_hold) $fatal(1, "replay hold after the reader was live again");
    rewind_busy = 1'b0;
    rd_index = 40'd12000;
    clear = 1'b1;
    step(4);
    clear = 1'b0;
    wait_state(ST_PRESENCE, 3);
  endtask

  // VERIFY FREQUENCY CHECK
  // Reach VERIFY with the NCO a given distance from the loaded estimate.
  task automatic reach_verify(input logic signed [31:0] freq, input logic [31:0] offset);
    reach_pullin(freq);
    nco_freq = to_word(freq, nco_scale) + offset;
    step(REF_AT);  // reference ready before VERIFY
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
  endtask

  task automatic verify_check();
    int t0;
    int count;
    logic [31:0] held;
    logic [31:0] thresh = cfg.false_lock_thresh;

    // exactly at the threshold: TRACK
    reach_verify(32'sd715_827_883, thresh);
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);
    enable = 1'b0;
    step(2);

    // one word over, below the loaded word: ESTIMATE with a false lock, not a timeout
    count = false_locks;
    reach_verify(-32'sd715_827_883, -(thresh + 1));
    t0 = cycle;
    wait_state(ST_ESTIMATE, 40);
    expect_pulse("ev_false_lock", ev_false_lock);
    if (ev_timeout || ev_lock) $fatal(1, "verify failure reported as timeout or lock");
    if (cycle - t0 != 4 * 3 + 1) $fatal(1, "verify failure took %0d cycles", cycle - t0);
    step();
    if (false_locks != count + 1) $fatal(1, "verify failure not counted as a false lock");

    // lock in PULLIN before the reference is ready, zero window: VERIFY waits for the compare
    cfg.verify_window = 16'd0;
    run_estimate(1'b1, 32'sd1_000_000);
    wait_state(ST_PULLIN, 3);
    nco_freq = to_word(32'sd1_000_000, nco_scale) + thresh + 1;
    wait_state(ST_VERIFY, 3);
    step();
    if (state != ST_VERIFY) $fatal(1, "VERIFY left before the frequency compare");
    wait_state(ST_ESTIMATE, REF_AT + 6);
    expect_pulse("ev_false_lock", ev_false_lock);
    cfg.verify_window = 16'd4;
    enable = 1'b0;
    step(2);

    // VERIFY from REACQUIRE after a hold timeout, NCO moved by one word over: ESTIMATE
    acquire(32'sd400_000_000);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    wait_state(ST_REACQUIRE, 40);
    nco_freq = nco_freq + thresh + 1;
    step(2);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_ESTIMATE, 40);
    expect_pulse("ev_false_lock", ev_false_lock);
    enable = 1'b0;
    step(2);

    // a loss in VERIFY after a hold timeout has no recent estimate to fall back on
    acquire(32'sd400_000_000);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    wait_state(ST_REACQUIRE, 40);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    step(2);
    set_lock(1'b0);
    wait_state(ST_ESTIMATE, 2);
    enable = 1'b0;
    step(2);

    // the same with the NCO moved by exactly the threshold: TRACK
    acquire(32'sd400_000_000);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    wait_state(ST_REACQUIRE, 40);
    nco_freq = nco_freq - thresh;
    step(2);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);

    // rate change to half the bit rate: VERIFY checks against the held word times RATE_RATIO,
    // not against the old word
    rate_ratio  = 32'h8000_0000;
    held        = nco_freq;
    rate_epoch();
    if (state != ST_REACQUIRE || !nco_rescale) $fatal(1, "rate change");
    nco_freq = rescaled(held, rate_ratio) + thresh;
    set_lock(1'b0);
    step(20);
    set_lock(1'b1);
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);

    // zero window, NCO showing the rescaled word 44 cycles after the decision: the compare
    // waits for it
    cfg.verify_window = 16'd0;
    rate_ratio  = 32'h2000_0000;
    held        = nco_freq;
    rate_epoch();
    set_lock(1'b0);
    step(20);
    set_lock(1'b1);
    step(23);
    if (state != ST_VERIFY) $fatal(1, "VERIFY left before the rescaled reference");
    nco_freq = rescaled(held, rate_ratio) - thresh;
    wait_state(ST_TRACK, 20);
    cfg.verify_window = 16'd4;

    // rate change followed by a loss of lock, the loop pulled one word past the threshold:
    // ESTIMATE with a false lock
    count       = false_locks;
    rate_ratio  = 32'h5555_5555;
    held        = nco_freq;
    rate_epoch();
    set_lock(1'b0);
    step(20);
    if (state != ST_REACQUIRE) $fatal(1, "left REACQUIRE without lock");
    nco_freq = rescaled(held, rate_ratio) + thresh + 1;
    step(10);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_ESTIMATE, 40);
    expect_pulse("ev_false_lock", ev_false_lock);
    step();
    if (false_locks != count + 1) $fatal(1, "rescaled verify failure not counted once");

    // the same within the threshold: TRACK
    enable = 1'b0;
    step(2);
    acquire(-32'sd300_000_000);
    rate_ratio  = 32'h6000_0000;
    held        = nco_freq;
    rate_epoch();
    set_lock(1'b0);
    step(20);
    nco_freq = rescaled(held, rate_ratio) - thresh;
    step(10);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);
    rate_ratio = 32'h4000_0000;

    // clear from HOLD, so that the clear arc of every state is taken whatever the random run does
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    clear = 1'b1;
    step();
    if (state != ST_IDLE || !mark_clear) $fatal(1, "clear from HOLD");
    step(3);
    clear = 1'b0;
    enable = 1'b0;
    step(2);
    nco_freq = '0;
  endtask

  // Enable at a ring index, raise presence and expect the mark of that rise
  task automatic mark_at_presence(input logic [INDEX_W-1:0] index);
    presence = 1'b0;
    set_lock(1'b0);
    wr_index = index;
    rd_index = index;
    enable   = 1'b1;
    wait_state(ST_PRESENCE, 5);
    step(3);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    expect_pulse("mark_set", mark_set);
  endtask

  // MARK KEPT THROUGH A FADE
  // Presence falls and rises again after the mark was set, in ESTIMATE and in REACQUIRE after a
  // verify fallback. The mark and its decision point stay. Once TRACK is left the mark is clear,
  // and a presence rise in REACQUIRE sets it again.
  task automatic mark_through_fade();
    mark_at_presence(40'd20000);

    // fade in ESTIMATE
    step(2);
    presence = 1'b0;
    wr_index = 40'd20500;
    rd_index = 40'd20500;
    step(4);
    presence = 1'b1;
    step(2);
    if (mark_set || mark_oldest) $fatal(1, "presence rise after a fade moved the mark in ESTIMATE");
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    nco_freq = to_word(32'sd715_827_883, nco_scale);
    step(REF_AT);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    step(2);
    set_lock(1'b0);
    wait_state(ST_REACQUIRE, 2);

    // fade in REACQUIRE after the fallback
    presence = 1'b0;
    wr_index = 40'd21000;
    rd_index = 40'd21000;
    step(4);
    presence = 1'b1;
    step(2);
    if (mark_set || mark_oldest) $fatal(1, "presence rise moved a valid mark in REACQUIRE");
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wr_index = 40'd22000;
    rd_index = 40'd22000;
    wait_state(ST_TRACK, 40);
    expect_pulse("rewind_req", rewind_req);

    // the replay is held up to the first decision point, not the later rises
    step();
    rewind_busy = 1'b1;
    rd_index = 40'd19800;
    step(2);
    if (!replay_hold) $fatal(1, "no replay hold before the first decision point");
    rewind_busy = 1'b0;
    rd_index = 40'd20000;
    step(2);
    if (replay_hold) $fatal(1, "replay hold past the first decision point");
    rd_index = 40'd22000;
    step(2);

    // leaving TRACK frees the mark
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    wait_state(ST_REACQUIRE, 40);
    expect_pulse("mark_clear", mark_clear);
    presence = 1'b0;
    step(2);
    presence = 1'b1;
    step();
    expect_pulse("mark_set", mark_set);
    enable = 1'b0;
    step(2);
    presence = 1'b0;
    nco_freq = '0;
  endtask

  // MARK KEPT THROUGH AN ESTIMATE RESTART
  // The first estimate after a presence rise fails with presence still high. The restart keeps
  // the mark and decision point of the rise, so the replay is held up to that point.
  task automatic restart_keeps_mark();
    mark_at_presence(40'd30000);
    wr_index = 40'd31000;
    rd_index = 40'd31000;
    run_estimate(1'b0, '0);
    wait_state(ST_PRESENCE, 3);
    wait_state(ST_ESTIMATE, 2);
    if (mark_set || mark_oldest) $fatal(1, "estimate restart moved the mark of the onset");
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    nco_freq = to_word(32'sd715_827_883, nco_scale);
    step(REF_AT);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wr_index = 40'd32000;
    rd_index = 40'd32000;
    wait_state(ST_TRACK, 40);
    expect_pulse("rewind_req", rewind_req);
    step();
    rewind_busy = 1'b1;
    rd_index = 40'd29900;
    step(2);
    rewind_busy = 1'b0;
    rd_index = 40'd30500;
    step(2);
    if (!replay_hold) $fatal(1, "replay not held up to the decision point of the onset");
    rd_index = 40'd32000;
    step(2);
    enable = 1'b0;
    step(2);
    presence = 1'b0;
    set_lock(1'b0);
    nco_freq = '0;
  endtask

  // DECISION POINT FAR BEHIND THE WRITER
  // Presence is held while the writer runs two ring lengths past the decision point, and later
  // 2^39 samples past it, where the modulo compare turns over. A rewind in TRACK must then not be
  // held, and the same replay with the writer one ring length on must be.
  task automatic decision_wrap();
    logic [INDEX_W-1:0] point;
    presence = 1'b0;
    set_lock(1'b0);
    point    = 40'd30000;
    wr_index = point;
    rd_index = point;
    enable   = 1'b1;
    wait_state(ST_PRESENCE, 5);
    step(3);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    expect_pulse("mark_set", mark_set);
    step(2);
    wr_index = point + 40'd131072 + 40'd5;
    step(2);
    wr_index = point + (40'd1 << 39) + 40'd4000;
    rd_index = wr_index;
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    nco_freq = to_word(32'sd715_827_883, nco_scale);
    step(REF_AT);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    step();
    rewind_busy = 1'b1;
    rd_index = point + (40'd1 << 39) + 40'd100;
    step(3);
    if (replay_hold) $fatal(1, "replay hold from a decision point 2^39 samples old");
    rewind_busy = 1'b0;
    rd_index = wr_index;
    enable = 1'b0;
    step(2);

    // one ring length on, the point is kept
    wr_index = point;
    rd_index = point;
    enable   = 1'b1;
    wait_state(ST_PRESENCE, 5);
    presence = 1'b0;
    step(3);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    step(2);
    wr_index = point + 40'd65536;
    rd_index = wr_index;
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    step(REF_AT);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    step();
    rewind_busy = 1'b1;
    rd_index = point - 40'd100;
    step(3);
    if (!replay_hold) $fatal(1, "no replay hold from a decision point one ring length back");
    rewind_busy = 1'b0;
    rd_index = wr_index;
    enable = 1'b0;
    step(2);
    presence = 1'b0;
    nco_freq = '0;
  endtask

  // RATE EPOCH RIGHT AFTER AN ESTIMATE LOAD
  // The epoch comes four cycles after o_nco_est_load, while the NCO still shows the word before
  // the load. The rescale must wait until the NCO shows the estimate, LOAD_AT cycles after the
  // pulse, and VERIFY must then check against the rescaled estimate.
  task automatic epoch_after_load();
    logic [31:0] loaded;
    logic [31:0] thresh = cfg.false_lock_thresh;
    presence   = 1'b0;
    set_lock(1'b0);
    nco_freq   = 32'd1_234_567_890;
    rate_ratio = 32'h8000_0000;
    loaded     = to_word(32'sd715_827_883, nco_scale);
    enable     = 1'b1;
    wait_state(ST_PRESENCE, 5);
    step(3);
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    run_estimate(1'b1, 32'sd715_827_883);
    wait_state(ST_PULLIN, 3);
    expect_pulse("nco_est_load", nco_est_load);
    step(4);
    rate_epoch();
    for (int n = 5; n < LOAD_AT; n++) begin
      if (nco_rescale || state != ST_PULLIN)
        $fatal(1, "rate epoch taken %0d cycles after the estimate load", n);
      step();
    end
    nco_freq = loaded;
    step();
    if (state != ST_REACQUIRE || !nco_rescale)
      $fatal(1, "rate epoch not taken once the estimate is in the NCO");
    nco_freq = rescaled(loaded, rate_ratio) + thresh;
    step(20);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);
    enable = 1'b0;
    step(2);
    presence   = 1'b0;
    nco_freq   = '0;
    rate_ratio = 32'h4000_0000;
  endtask

  // RATE EPOCH DURING THE IN-TRACK CHECK
  // Periodic estimates with ramp preload, and a rate epoch while the check forms the ramp on the
  // shared multiplier. The reference rescale takes the multiplier, the check must stop and no ramp
  // load may follow, also after the controller is back in TRACK. VERIFY must pass on the rescaled
  // held word.
  task automatic epoch_during_check();
    int          loads;
    logic [31:0] held;
    acquire(32'sd715_827_883);
    cfg.est_periodic      = 1'b1;
    cfg.ramp_preload      = 1'b1;
    cfg.false_lock_thresh = 32'hFFFF_FFFF;
    cfg.est_period        = 32'd64;
    run_estimate(1'b1, 32'sd715_827_883);
    run_estimate(1'b1, 32'sd715_899_466);
    step(RAMP_AT + 5);
    loads = ramp_loads;
    run_estimate(1'b1, 32'sd715_971_049);
    step(CHECK_AT + 10);
    if (loads == 0 || dut.u_check.calc_r == dut.u_check.CALC_IDLE)
      $fatal(1, "no ramp sequence running at the rate epoch");
    rate_ratio  = 32'h8000_0000;
    held        = nco_freq;
    rate_epoch();
    if (state != ST_REACQUIRE || !nco_rescale) $fatal(1, "rate epoch during the check");
    cfg.false_lock_thresh = 32'd2_147_484;
    nco_freq = rescaled(held, rate_ratio);
    set_lock(1'b0);
    step(20);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    step(RAMP_AT);
    if (ramp_loads != loads) $fatal(1, "ramp load after a rate epoch during the check");
    cfg.est_periodic = 1'b0;
    cfg.ramp_preload = 1'b0;
    cfg.est_period   = 32'd16;
    enable = 1'b0;
    step(2);
    presence   = 1'b0;
    nco_freq   = '0;
    rate_ratio = 32'h4000_0000;
  endtask

  // STALE LOCK AFTER A RATE EPOCH
  // A rate epoch in TRACK with both lock levels still high: REACQUIRE passes to VERIFY at once, and
  // the loss of lock that follows must take the fallback to REACQUIRE, not a new estimate. The
  // loops then lock from the rescaled word and reach TRACK. A second loss in that VERIFY runs the
  // estimate.
  task automatic stale_lock_after_epoch();
    logic [31:0] held;
    acquire(32'sd715_827_883);
    rate_ratio  = 32'h8000_0000;
    held        = nco_freq;
    rate_epoch();
    if (state != ST_REACQUIRE || !nco_rescale) $fatal(1, "rate epoch in TRACK");
    nco_freq = rescaled(held, rate_ratio);
    wait_state(ST_VERIFY, 3);
    step(5);
    set_lock(1'b0);
    wait_state(ST_REACQUIRE, 2);
    if (est_start || ev_timeout || ev_false_lock) $fatal(1, "pulse on the fallback after a rate epoch");
    step(20);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);
    expect_pulse("ev_lock", ev_lock);

    // two fallbacks per epoch: the third loss after the next epoch runs the estimate
    rate_epoch();
    wait_state(ST_VERIFY, 3);
    for (int n = 0; n < 2; n++) begin
      step(2);
      set_lock(1'b0);
      wait_state(ST_REACQUIRE, 2);
      step(5);
      set_lock(1'b1);
      wait_state(ST_VERIFY, 3);
    end
    step(2);
    set_lock(1'b0);
    wait_state(ST_ESTIMATE, 2);
    expect_pulse("est_start", est_start);
    enable = 1'b0;
    step(2);
    presence   = 1'b0;
    nco_freq   = '0;
    rate_ratio = 32'h4000_0000;
  endtask

  // HELD STATE AND HOLD
  // The NCO and timing inputs stand for loops that keep running in HOLD. The held words must stay
  // those of the HOLD entry, come back at REACQUIRE entry, and be the verify reference there.
  task automatic hold_walk();
    logic [31:0] word;
    logic [31:0] thresh = cfg.false_lock_thresh;
    logic [FREQ_FRAC_W-1:0] frac = 24'h5A_5A5A;
    logic [31:0] ramp = 32'hFFFF_F123;
    logic [31:0] rate = 32'h4812_3456;
    int r2;

    // return to TRACK needs both locks and the present flag
    acquire(32'sd400_000_000);
    word = nco_freq;
    nco_freq_frac = frac;
    nco_ramp_now = ramp;
    tim_rate_now = rate;
    step(2);
    present = 1'b0;
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    if (nco_held_freq !== {word, frac} || tim_rate_held !== rate)
      $fatal(1, "held state not taken at HOLD entry");
    nco_freq = word + 32'd50_000_000;
    nco_freq_frac = '0;
    nco_ramp_now = 32'd777;
    tim_rate_now = 32'h4000_0000;
    set_lock(1'b1);
    step(5);
    if (state != ST_HOLD) $fatal(1, "TRACK from HOLD without the present flag");
    tim_lock = 1'b0;
    present = 1'b1;
    step(5);
    if (state != ST_HOLD) $fatal(1, "TRACK from HOLD on carrier lock alone");
    if (nco_held_freq !== {word, frac} || tim_rate_held !== rate)
      $fatal(1, "held state moved in HOLD");
    tim_lock = 1'b1;
    wait_state(ST_TRACK, 2);

    // hold timeout: the held words come back, and VERIFY judges the NCO against the held word
    nco_freq = word;
    nco_freq_frac = frac;
    nco_ramp_now = ramp;
    tim_rate_now = rate;
    step(2);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    nco_freq = word + 32'd50_000_000;
    nco_ramp_now = 32'd777;
    tim_rate_now = 32'h4000_0000;
    wait_state(ST_REACQUIRE, 40);
    if (!nco_held_load || nco_held_freq !== {word, frac} || !nco_ramp_load || nco_ramp !== ramp ||
        !tim_rate_load || tim_rate_held !== rate || nco_rescale)
      $fatal(1, "held load at REACQUIRE entry after a hold timeout");
    step();
    if (nco_held_load || tim_rate_load || nco_ramp_load) $fatal(1, "held load longer than a cycle");
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_ESTIMATE, 40);
    expect_pulse("ev_false_lock", ev_false_lock);
    enable = 1'b0;
    step(2);
    acquire(32'sd400_000_000);
    nco_freq_frac = frac;
    step(2);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    nco_freq = word + 32'd50_000_000;
    wait_state(ST_REACQUIRE, 40);
    nco_freq = word + thresh;
    step(2);
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);

    // a present rise restarts the hold timer twice, and the third rise is ignored
    step(2);
    present = 1'b0;
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    step(20);
    present = 1'b1;
    step();
    present = 1'b0;
    step(20);
    r2 = cycle;
    present = 1'b1;
    step();
    present = 1'b0;
    step(20);
    present = 1'b1;
    step();
    present = 1'b0;
    wait_state(ST_REACQUIRE, 40);
    if (cycle - r2 != 10 * 3 + 2)
      $fatal(1, "hold ended %0d cycles after the second restart, expected %0d", cycle - r2,
             10 * 3 + 2);
    present = 1'b1;
    enable = 1'b0;
    step(2);

    // rate epoch in HOLD: the held words are loaded, then rescaled, and VERIFY judges the
    // rescaled held word
    acquire(32'sd400_000_000);
    nco_freq_frac = frac;
    nco_ramp_now = ramp;
    tim_rate_now = rate;
    step(2);
    set_lock(1'b0);
    wait_state(ST_HOLD, 2);
    nco_freq = word + 32'd50_000_000;
    rate_ratio  = 32'h8000_0000;
    step(2);
    rate_epoch();
    if (state != ST_REACQUIRE || !nco_held_load || nco_rescale || tim_rate_load || !mark_clear ||
        nco_ramp !== ramp)
      $fatal(1, "held load on a rate epoch in HOLD");
    step();
    expect_pulse("nco_rescale", nco_rescale);
    nco_freq = rescaled(word, rate_ratio) + thresh;
    step(30);  // VERIFY then waits for the rescaled reference
    set_lock(1'b1);
    wait_state(ST_VERIFY, 3);
    wait_state(ST_TRACK, 40);

    // rate epoch in TRACK: the held state is taken there, and nothing is loaded
    nco_freq = word - 32'd1234;
    tim_rate_now = 32'h3000_0001;
    step(2);
    rate_epoch();
    if (state != ST_REACQUIRE || !nco_rescale || nco_held_load || tim_rate_load ||
        nco_held_freq !== {word - 32'd1234, frac} || tim_rate_held !== 32'h3000_0001)
      $fatal(1, "held state on a rate epoch in TRACK");
    enable = 1'b0;
    step(2);
    rate_ratio = 32'h4000_0000;

    // the estimate takes its lead only when its start ends PRESENCE
    presence = 1'b0;
    enable = 1'b1;
    wait_state(ST_PRESENCE, 5);
    step(3);
    if (!est_collect) $fatal(1, "no collection in PRESENCE");
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    if (!est_start || !est_collect) $fatal(1, "estimate start without the collection");
    step();
    if (est_collect) $fatal(1, "collection after the start");
    enable = 1'b0;
    step(2);
    presence = 1'b0;
    enable = 1'b1;
    wait_state(ST_PRESENCE, 5);
    step(3);
    est_busy = 1'b1;
    presence = 1'b1;
    wait_state(ST_ESTIMATE, 3);
    step(3);
    est_busy = 1'b0;
    step();
    if (!est_start || est_collect) $fatal(1, "late estimate start with the collection");
    enable = 1'b0;
    step(2);
    presence = 1'b0;
    nco_freq = '0;
    nco_freq_frac = '0;
    nco_ramp_now = '0;
  endtask

  // RANDOM INPUTS
  // A steady run keeps lock for long stretches so that periodic estimates chain up.
  task automatic random_inputs(input int cycles, input logic steady);
    int flip = steady ? 3000 : 30;
    for (int n = 0; n < cycles; n++) begin
      if (($urandom % 40) == 0) presence = !presence;
      if (($urandom % 40) == 0) present = !present;
      nco_freq_frac = FREQ_FRAC_W'($urandom);
      if (($urandom % 50) == 0) nco_ramp_now = $urandom;
      if (($urandom % 50) == 0) tim_rate_now = $urandom;
      if (($urandom % flip) == 0) car_lock = !car_lock;
      if (($urandom % flip) == 0) tim_lock = !tim_lock;
      if (steady && !(car_lock && tim_lock) && ($urandom % 100) == 0) set_lock(1'b1);
      est_done  = ($urandom % 24) == 0;
      est_valid = ($urandom % 3) != 0;
      if (!steady) est_freq = $signed($urandom) >>> ($urandom % 8);
      else if (($urandom % 200) == 0) est_freq = est_freq + 32'($signed($urandom) >>> 20);
      est_request = ($urandom % (steady ? 2000 : 50)) == 0;
      if (($urandom % 20) == 0) est_busy = !est_busy && !(steady && ($urandom % 8) != 0);
      tim_epoch   = ($urandom % (steady ? 5000 : 200)) == 0;
      rate_change = ($urandom % 2) == 0;
      if (($urandom % 60) == 0) rewind_busy = !rewind_busy;
      rewind_done = ($urandom % 100) == 0;
      wr_index = wr_index + INDEX_W'($urandom % 2);
      if (($urandom % 3000) == 0) rd_index = wr_index - INDEX_W'($urandom % 100);
      else if (rd_index != wr_index) rd_index = rd_index + 1'b1;
      clear = ($urandom % 3000) == 0;
      if (($urandom % 5000) == 0) enable = !enable;
      else if (!enable && ($urandom % 50) == 0) enable = 1'b1;
      nco_freq = to_word(est_freq, nco_scale) + 32'(($urandom % (steady ? 2 : 8)) * 400_000);
      if (($urandom % 400) == 0) rate_ratio = $urandom;
      if (($urandom % 500) == 0 && state != ST_TRACK) begin
        cfg.tick_div     = 16'($urandom % 5);
        cfg.est_periodic = steady || 1'($urandom);
        cfg.ramp_preload = steady || 1'($urandom);
        cfg.est_period   = 32'(1 << ($urandom % 5));
      end
      if (($urandom % 20000) == 0) begin
        rst_n = 1'b0;
        step(2);
        rst_n = 1'b1;
      end
      step();
    end
  endtask

  // MAIN
  initial begin
    void'($urandom(32'd7349));
    rst_n = 1'b0;
    default_inputs();
    default_cfg();
    m_reset();
    step(3);
    rst_n = 1'b1;
    step();
    if (state != ST_IDLE) $fatal(1, "not idle after reset");

    directed();
    verify_check();
    mark_through_fade();
    restart_keeps_mark();
    decision_wrap();
    epoch_after_load();
    epoch_during_check();
    stale_lock_after_epoch();
    hold_walk();

    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    default_inputs();
    random_inputs(RANDOM_CYCLES, 1'b0);
    cfg.est_periodic = 1'b1;
    cfg.ramp_preload = 1'b1;
    random_inputs(RANDOM_CYCLES / 3, 1'b1);

    if (errors != 0) $fatal(1, "%0d mismatches against the model", errors);
    for (int s = 1; s < 8; s++) begin
      if (visits[s] == 0) $fatal(1, "state %0d never visited", s);
    end
    // every arc of the state table, and the clear arcs
    for (int a = 0; a < 8; a++) begin
      if (a != int'(ST_IDLE) && transitions[a][ST_IDLE] == 0)
        $fatal(1, "no clear from state %0d", a);
    end
    if (transitions[ST_IDLE][ST_PRESENCE] == 0 || transitions[ST_PRESENCE][ST_ESTIMATE] == 0 ||
        transitions[ST_ESTIMATE][ST_PRESENCE] == 0 || transitions[ST_ESTIMATE][ST_PULLIN] == 0 ||
        transitions[ST_PULLIN][ST_VERIFY] == 0 || transitions[ST_PULLIN][ST_ESTIMATE] == 0 ||
        transitions[ST_PULLIN][ST_REACQUIRE] == 0 || transitions[ST_VERIFY][ST_TRACK] == 0 ||
        transitions[ST_VERIFY][ST_ESTIMATE] == 0 || transitions[ST_VERIFY][ST_REACQUIRE] == 0 ||
        transitions[ST_TRACK][ST_HOLD] == 0 || transitions[ST_TRACK][ST_REACQUIRE] == 0 ||
        transitions[ST_HOLD][ST_TRACK] == 0 || transitions[ST_HOLD][ST_REACQUIRE] == 0 ||
        transitions[ST_REACQUIRE][ST_VERIFY] == 0 || transitions[ST_REACQUIRE][ST_ESTIMATE] == 0)
      $fatal(1, "a transition of the state table was never taken");
    if (false_locks == 0 || ramp_loads < 10 || fallbacks < 10 || early_gears == 0 || retries < 10 ||
        hold_restarts < 10 || held_loads < 10)
      $fatal(1, "false locks %0d, ramp loads %0d, verify fallbacks %0d, early track gear %0d, estimate restarts %0d, hold timer restarts %0d, held loads %0d",
             false_locks, ramp_loads, fallbacks, early_gears, retries, hold_restarts, held_loads);
    $display("false locks %0d, ramp preloads %0d, verify fallbacks %0d, %0d cycles of track gear in PULLIN or REACQUIRE, %0d estimate restarts, %0d hold timer restarts, %0d held loads",
             false_locks, ramp_loads, fallbacks, early_gears, retries, hold_restarts, held_loads);
    $display("transitions seen:");
    for (int a = 0; a < 8; a++) begin
      for (int b = 0; b < 8; b++) begin
        if (a != b && transitions[a][b] != 0)
          $display("  %s -> %s: %0d", bgm_state_e'(a), bgm_state_e'(b), transitions[a][b]);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
