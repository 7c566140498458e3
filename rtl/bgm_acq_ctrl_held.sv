// Held NCO and timing state of the acquisition controller, with the verify frequency reference.
module bgm_acq_ctrl_held
  import bgm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_enable,
    input bgm_acq_step_t i_step,
    input logic i_est_load,  // estimate load decided
    input logic i_rescale,  // rescale decided
    input logic i_hold_rescale,  // rescale decided in HOLD, after the held load
    input logic i_fallback,
    input logic [31:0] i_thresh,
    input logic signed [31:0] i_est_freq,
    input logic [31:0] i_nco_freq,
    input logic [FREQ_FRAC_W-1:0] i_nco_freq_frac,
    input logic [31:0] i_nco_ramp,
    input logic [31:0] i_tim_rate,
    input logic [31:0] i_nco_scale,
    input logic [31:0] i_rate_ratio,

    // IN-TRACK CHECK
    input  logic signed [31:0] i_est_word,
    input  logic signed [31:0] i_check_ramp,
    input  logic               i_check_ramp_load,
    input  logic               i_check_mul_start,
    input  logic signed [31:0] i_check_mul_a,
    input  logic        [31:0] i_check_mul_b,
    output logic               o_check_mul_valid,  // result of the check's own start
    output logic signed [63:0] o_mul_p,
    output logic               o_ctrl_mul_start,

    // VERIFY COMPARE
    output logic o_ref_use,
    output logic o_freq_far,
    output logic o_freq_checked,

    // LOADS
    output logic                         o_nco_ramp_load,
    output logic signed [          31:0] o_nco_ramp,
    output logic                         o_nco_held_load,
    output logic signed [FREQ_EXT_W-1:0] o_nco_held_freq,
    output logic                         o_tim_rate_load,
    output logic        [          31:0] o_tim_rate
);

  localparam int RESCALE_WAIT = 48;  // decision to rescaled reference, NCO rescale takes 44

  bgm_state_e state;  // controller state
  bgm_state_e state_nxt;
  logic       state_change;

  assign state        = i_step.state;
  assign state_nxt    = i_step.state_nxt;
  assign state_change = i_step.change;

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
    freq_far_r  <= freq_mag_r > i_thresh;
  end

  assign ref_armed = ref_ready_r && ref_wait_r == '0;

  always_comb begin
    if (state_change || state != ST_VERIFY || !ref_armed) begin
      cmp_fill_nxt = '0;
    end else begin
      cmp_fill_nxt = (cmp_fill_r == 2'd3) ? cmp_fill_r : cmp_fill_r + 1'b1;
    end
  end

  assign freq_checked = !ref_use_r || cmp_fill_r == 2'd3;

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

  assign held_take         = state == ST_TRACK && state_nxt inside {ST_HOLD, ST_REACQUIRE};
  assign nco_held_load_nxt = state == ST_HOLD && state_nxt == ST_REACQUIRE;
  assign tim_rate_load_nxt = nco_held_load_nxt && !i_hold_rescale;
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

  assign ref_load    = state == ST_ESTIMATE && state_nxt == ST_PULLIN;
  assign ref_rescale = i_rescale;

  // SHARED MULTIPLIER
  // The reference loads come only with a state change or in REACQUIRE, and the check starts only
  // in TRACK without one, so the two never compete. A start replaces the multiply in flight.
  logic               ctrl_mul_start;
  logic               mul_start;
  logic signed [31:0] mul_a;
  logic        [31:0] mul_b;
  logic               mul_valid;
  logic signed [63:0] mul_p;
  logic               mul_check_r;  // the check started the multiply in flight

  assign ctrl_mul_start = ref_load || ref_rescale;
  assign mul_start      = ctrl_mul_start || i_check_mul_start;

  always_comb begin
    if (ref_load) begin
      mul_a = i_est_freq;
      mul_b = i_nco_scale;
    end else if (ref_rescale) begin
      mul_a = (state == ST_HOLD) ? held_word : i_nco_freq;
      mul_b = i_rate_ratio;
    end else begin
      mul_a = i_check_mul_a;
      mul_b = i_check_mul_b;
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
    end else if (state_nxt == ST_REACQUIRE && state_change && !i_fallback) begin
      ref_pend_nxt  = 1'b0;
      ref_use_nxt   = 1'b1;
      ref_ready_nxt = 1'b1;
      ref_wait_nxt  = '0;
      ref_nxt       = i_est_load ? i_est_word : held_word;
    end

    if (i_clear || !i_enable) begin
      ref_pend_nxt  = 1'b0;
      ref_use_nxt   = 1'b0;
      ref_ready_nxt = 1'b0;
      ref_wait_nxt  = '0;
    end
  end

  // REGISTERS
  logic nco_held_load_r;
  logic tim_rate_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_pend_r      <= 1'b0;
      ref_use_r       <= 1'b0;
      ref_ready_r     <= 1'b0;
      ref_rescaled_r  <= 1'b0;
      ref_wait_r      <= '0;
      cmp_fill_r      <= '0;
      nco_held_load_r <= 1'b0;
      tim_rate_load_r <= 1'b0;
    end else begin
      ref_pend_r      <= ref_pend_nxt;
      ref_use_r       <= ref_use_nxt;
      ref_ready_r     <= ref_ready_nxt;
      ref_rescaled_r  <= ref_rescaled_nxt;
      ref_wait_r      <= ref_wait_nxt;
      cmp_fill_r      <= cmp_fill_nxt;
      nco_held_load_r <= nco_held_load_nxt;
      tim_rate_load_r <= tim_rate_load_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_r <= ref_nxt;
  end

  // OUTPUTS
  assign o_check_mul_valid = mul_valid && mul_check_r;
  assign o_mul_p           = mul_p;
  assign o_ctrl_mul_start  = ctrl_mul_start;
  assign o_ref_use         = ref_use_r;
  assign o_freq_far        = freq_far_r;
  assign o_freq_checked    = freq_checked;
  assign o_nco_ramp_load   = i_check_ramp_load || nco_held_load_r;
  assign o_nco_ramp        = nco_held_load_r ? signed'(held_ramp_r) : i_check_ramp;
  assign o_nco_held_load   = nco_held_load_r;
  assign o_nco_held_freq   = held_freq_r;
  assign o_tim_rate_load   = tim_rate_load_r;
  assign o_tim_rate        = held_rate_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // One expression each so that the formal flow can read them
  ap_held_load :
  assert property (@(posedge i_clk) !i_rst_n || !(o_nco_held_load && state != ST_REACQUIRE));
  ap_mul_owner :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(i_check_mul_start && (ctrl_mul_start || ref_pend_r)));
  ap_ramp_own_product :
  assert property (@(posedge i_clk) !i_rst_n || !(i_check_ramp_load && !mul_check_r));

`ifndef FORMAL
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nco_held_load |-> o_nco_ramp_load && o_nco_ramp == signed'(held_ramp_r))
  else $error("held load without the held ramp");
`endif
`endif

endmodule
