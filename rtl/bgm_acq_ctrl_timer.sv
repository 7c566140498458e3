// State timers, hold timer restarts and retry budgets of the acquisition controller.
module bgm_acq_ctrl_timer
  import bgm_pkg::*;
#(
    parameter int TO_W   = 16,  // timeout and verify window bits used, 16 in the design
    parameter int TICK_W = 16   // TICK_DIV bits used, 16 in the design
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_clear,
    input logic          i_enable,
    // Only the tick divider, the timeouts and the verify window are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bgm_acfg_t     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input bgm_acq_step_t i_step,
    input logic          i_presence,
    input logic          i_present,
    input logic          i_epoch,     // rate epoch passed by the Farrow
    input logic          i_est_load,  // estimate load decided
    input logic          i_rescale,   // rescale decided
    input logic          i_retry,
    input logic          i_fallback,

    output logic o_tick,
    output logic o_timeout,
    output logic o_window_done,
    output logic o_rate_epoch,
    output logic o_retry_left,    // an estimate restart is still allowed
    output logic o_fallback_left  // a verify fallback is still allowed
);

  localparam logic [TO_W-1:0] TIMER_MAX = '1;
  localparam int LOAD_WAIT = 15;  // NCO writes an estimate load 15 clocks after the pulse
  localparam logic [1:0] RETRY_MAX = 2'd2;  // estimate restarts in a row while presence holds
  localparam logic [1:0] RESTART_MAX = 2'd2;  // hold timer restarts per HOLD entry

  bgm_state_e state;  // controller state
  bgm_state_e state_nxt;
  logic       state_change;

  assign state        = i_step.state;
  assign state_nxt    = i_step.state_nxt;
  assign state_change = i_step.change;

  // MICROSECOND TICK
  // The tick divider restarts at every state entry and at a restart of the hold timer, so a
  // timeout of T lands exactly T * TICK_DIV cycles after either. TICK_DIV = 0 behaves as 1.
  logic [TICK_W-1:0] tick_count_r;
  logic [TICK_W-1:0] tick_count_nxt;
  logic [  TO_W-1:0] timer_r;
  logic [  TO_W-1:0] timer_nxt;
  logic              tick;
  logic              hold_restart;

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
    case (state)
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

  // RATE EPOCH AFTER AN ESTIMATE LOAD
  // The NCO cannot take a rescale until it has written the estimate, and the reference must
  // rescale the estimate, not the word before it. A rate epoch that comes sooner is held until the
  // loaded word is visible.
  logic [3:0] load_wait_r;
  logic [3:0] load_wait_nxt;
  logic       epoch_held_r;
  logic       epoch_held_nxt;
  logic       rate_epoch;

  assign rate_epoch = (i_epoch || epoch_held_r) && load_wait_r == '0;

  always_comb begin
    if (i_clear || !i_enable) begin
      load_wait_nxt  = '0;
      epoch_held_nxt = 1'b0;
    end else begin
      load_wait_nxt  = (load_wait_r == '0) ? '0 : load_wait_r - 1'b1;
      epoch_held_nxt = (i_epoch || epoch_held_r) && load_wait_r != '0;
      if (i_est_load) begin
        load_wait_nxt = 4'(LOAD_WAIT);
      end
    end
  end

  // HOLD TIMER RESTART
  // A rise of the present flag inside HOLD restarts the timer, at most twice per entry, so
  // that a second dropout in HOLD gets its own hold time and HOLD still ends within three.
  logic       present_d_r;
  logic       present_rise;
  logic [1:0] restart_left_r;
  logic [1:0] restart_left_nxt;

  assign present_rise = i_present && !present_d_r;
  assign hold_restart = state == ST_HOLD && !state_change && present_rise && restart_left_r != '0;

  always_comb begin
    restart_left_nxt = restart_left_r;
    if (state_nxt != ST_HOLD || state_change) begin
      restart_left_nxt = RESTART_MAX;
    end else if (hold_restart) begin
      restart_left_nxt = restart_left_r - 1'b1;
    end
  end

  // ESTIMATE RETRY
  // PRESENCE is entered with presence high only after an estimate has failed or timed out, and
  // then a new estimate starts at once. The budget is restored when presence falls or an estimate
  // is loaded, so a signal that never gives a peak runs at most RETRY_MAX extra estimates and then
  // waits for a presence rise or the blind retry.
  logic [1:0] retry_left_r;  // estimate restarts still allowed
  logic [1:0] retry_left_nxt;

  always_comb begin
    retry_left_nxt = retry_left_r;
    if (i_retry) begin
      retry_left_nxt = retry_left_r - 1'b1;
    end
    if (i_clear || !i_enable || !i_presence || i_est_load) begin
      retry_left_nxt = RETRY_MAX;
    end
  end

  // VERIFY FALLBACK
  // A loss of lock in VERIFY after an estimate load goes back to REACQUIRE once, where the loops
  // pull in again from the NCO words they reached. A later loss runs a new estimate.
  // A rescale allows two fallbacks. Both lock levels still hold the lock from before the epoch, so
  // REACQUIRE passes to VERIFY at once, and the carrier and timing detectors each drop once as
  // they judge samples at the new rate.
  logic [1:0] fallback_left_r;  // verify fallbacks still allowed
  logic [1:0] fallback_left_nxt;

  always_comb begin
    fallback_left_nxt = fallback_left_r;
    if (i_est_load) begin
      fallback_left_nxt = 2'd1;
    end
    if (i_rescale) begin
      fallback_left_nxt = 2'd2;
    end
    if (i_fallback) begin
      fallback_left_nxt = fallback_left_r - 1'b1;
    end
    if (!(state_nxt inside {ST_PULLIN, ST_VERIFY, ST_REACQUIRE})) begin
      fallback_left_nxt = '0;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r    <= '0;
      timer_r         <= '0;
      fallback_left_r <= '0;
      retry_left_r    <= RETRY_MAX;
      load_wait_r     <= '0;
      epoch_held_r    <= 1'b0;
      present_d_r     <= 1'b0;
      restart_left_r  <= RESTART_MAX;
    end else begin
      tick_count_r    <= tick_count_nxt;
      timer_r         <= timer_nxt;
      fallback_left_r <= fallback_left_nxt;
      retry_left_r    <= retry_left_nxt;
      load_wait_r     <= load_wait_nxt;
      epoch_held_r    <= epoch_held_nxt;
      present_d_r     <= i_present;
      restart_left_r  <= restart_left_nxt;
    end
  end

  // OUTPUTS
  assign o_tick          = tick;
  assign o_timeout       = timeout;
  assign o_window_done   = window_done;
  assign o_rate_epoch    = rate_epoch;
  assign o_retry_left    = retry_left_r != '0;
  assign o_fallback_left = fallback_left_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic       est_load_d_r;  // the controller's estimate load pulse
  logic [4:0] since_load_r;  // cycles since that pulse, saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_load_d_r <= 1'b0;
      since_load_r <= '1;
    end else begin
      est_load_d_r <= i_est_load;
      if (est_load_d_r) begin
        since_load_r <= 5'd1;
      end else if (since_load_r != '1) begin
        since_load_r <= since_load_r + 1'b1;
      end
    end
  end

  // One expression each so that the formal flow can read them
  ap_hold_restarts :
  assert property (@(posedge i_clk) !i_rst_n || !(state == ST_HOLD && restart_left_r > RESTART_MAX));
  ap_rescale_after_load :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(i_rescale && (est_load_d_r || since_load_r < 5'(LOAD_WAIT))));
  ap_retry_presence :
  assert property (@(posedge i_clk) !i_rst_n || !(i_retry && (!i_presence || retry_left_r == '0)));
  ap_retry_budget :
  assert property (@(posedge i_clk) !i_rst_n || !(retry_left_r > RETRY_MAX));
`endif

endmodule
