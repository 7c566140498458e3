// One coherent GMSK demodulator instance, from complex baseband to framed soft bits.
module bgm_top
  import bgm_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // SAMPLE INPUT
  input  logic                      i_smp_valid,
  input  logic signed [IN_W-1:0]    i_smp_i,
  input  logic signed [IN_W-1:0]    i_smp_q,
  input  logic                      i_smp_ovr,

  // APB4 SLAVE
  input  logic                      i_psel,
  input  logic                      i_penable,
  input  logic                      i_pwrite,
  input  logic [APB_AW-1:0]         i_paddr,
  input  logic [APB_DW-1:0]         i_pwdata,
  input  logic [APB_DW/8-1:0]       i_pstrb,
  input  logic [2:0]                i_pprot,
  output logic                      o_pready,
  output logic [APB_DW-1:0]         o_prdata,
  output logic                      o_pslverr,

  // AXI4-STREAM MASTER
  output logic                      o_tvalid,
  input  logic                      i_tready,
  output logic [AXIS_DW-1:0]        o_tdata,
  output logic                      o_tlast,
  output logic [AXIS_UW-1:0]        o_tuser,

  output logic                      o_irq
);

  // CONFIGURATION AND CONTROL
  bgm_wcfg_t   wcfg;
  bgm_rcfg_t   rcfg_pend;
  bgm_fcfg_t   fcfg_pend;
  bgm_acfg_t   acfg;
  logic        cfg_load;
  logic        epoch_mark;
  logic        enable;
  logic        dp_clear;
  logic        close_req;
  logic        est_request;
  bgm_events_t events;
  bgm_status_t status;

  // FRONT END STREAMS
  logic          cond_valid;
  bgm_fe_smp_t   cond_smp;
  logic          burst;
  logic          burst_event;
  logic          dec_valid;
  bgm_fe_smp_t   dec_smp;
  logic          agc_valid;
  bgm_ring_smp_t agc_smp;
  logic [15:0]   agc_gain;
  logic          presence;
  logic [15:0]   presence_latency;

  // RING READ
  logic [1:0]         rd_count;
  bgm_ring_smp_t      rd_smp0;
  bgm_ring_smp_t      rd_smp1;
  logic [1:0]         rd_take;
  logic               rewind_busy;
  logic               rewind_done;
  logic               ring_overrun;
  logic               ring_head_lost;
  logic [LEVEL_W-1:0] ring_level;
  logic [INDEX_W-1:0] ring_rd_index;
  logic [INDEX_W-1:0] ring_wr_index;

  // DEMODULATOR STREAMS
  logic          far_valid;
  bgm_bb_smp_t   far_smp;
  logic          der_valid;
  bgm_bb_smp_t   der_smp;
  logic          c0_valid;
  bgm_bb_smp_t   c0_smp;
  bgm_car_corr_t corr;
  logic          bit_valid;
  bgm_bit_t      bit_out;
  logic          beat_valid;
  bgm_beat_t     beat;

  // LOOP STATUS
  logic                   tim_lock;
  logic [31:0]            tim_rate;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   tim_epoch;  // the controller takes the epoch at the NCO input instead
  logic                   tim_probe_strobe;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [33:0]     tim_probe_mu;  // low bits below the probe fraction unused
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   nco_epoch;
  logic                   car_lock;
  logic signed [15:0]     car_phase_err;
  logic                   car_phase_err_valid;
  logic [31:0]            nco_freq;
  logic [FREQ_FRAC_W-1:0] nco_freq_frac;
  logic [31:0]            nco_ramp;
  logic [PHASE_W-1:0]     nco_phase;
  logic                   nco_phase_valid;
  bgm_lead_t              tim_lead;
  logic [15:0]            ebn0;

  // FRAME AND OUTPUT STATUS
  logic       fs_locked;
  logic       fs_boundary;
  logic       fs_fcfg_done;
  logic       fs_closed;
  logic [1:0] fs_rotation;
  logic       fs_slip;
  logic       fs_frame_good;
  logic       fs_frame_flagged;
  logic       fs_lock_event;
  logic       fs_loss_event;
  logic       fs_skip_event;
  logic       out_credit;
  logic       out_drained;

  // ESTIMATOR
  logic               est_start;
  logic               est_collect;
  logic               est_busy;
  logic               est_done;
  logic               est_peak_valid;
  logic signed [31:0] est_freq;
  logic [31:0]        est_peak;
  logic [31:0]        est_mean;

  // CONTROLLER OUTPUTS
  bgm_state_e         state;
  logic               mark_set;
  logic               mark_clear;
  logic               mark_oldest;
  logic               rewind_req;
  logic               deliver;
  logic               track;
  logic               car_mode;
  logic               gear;
  logic               freeze;
  logic               lock_en;
  logic               tim_freeze;
  logic               replay_hold;
  logic               nco_est_load;
  logic               nco_rescale;
  logic               nco_ramp_load;
  logic signed [31:0] nco_ramp_value;
  logic signed [31:0] doppler_rate;
  logic               loop_present_r;
  logic               nco_held_load;
  logic signed [FREQ_EXT_W-1:0] nco_held_freq;
  logic               tim_rate_load;
  logic [31:0]        tim_held_rate;
  logic               ev_lock;
  logic               ev_lock_loss;
  logic               ev_false_lock;
  logic               ev_est_fail;
  logic               ev_timeout;

  // INPUT CONDITIONING
  bgm_cond_front u_cond_front (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (dp_clear),
    .i_cfg         (wcfg),
    .i_valid       (i_smp_valid),
    .i_i           (i_smp_i),
    .i_q           (i_smp_q),
    .i_ovr         (i_smp_ovr),
    .o_valid       (cond_valid),
    .o_smp         (cond_smp),
    .o_burst       (burst),
    .o_burst_event (burst_event)
  );

  bgm_decim u_decim (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_clear (dp_clear),
    .i_cfg   (wcfg),
    .i_epoch (epoch_mark),
    .i_valid (cond_valid),
    .i_smp   (cond_smp),
    .o_valid (dec_valid),
    .o_smp   (dec_smp)
  );

  bgm_agc u_agc (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_clear  (dp_clear),
    .i_cfg    (wcfg),
    .i_freeze (burst),
    .i_valid  (dec_valid),
    .i_smp    (dec_smp),
    .o_valid  (agc_valid),
    .o_smp    (agc_smp),
    .o_gain   (agc_gain)
  );

  bgm_presence u_presence (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_clear   (dp_clear),
    .i_cfg     (wcfg),
    .i_valid   (agc_valid),
    .i_smp     (agc_smp),
    .o_present (presence),
    .o_latency (presence_latency)
  );

  // COARSE ESTIMATOR
  bgm_estimator u_estimator (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (dp_clear),
    .i_cfg      (wcfg),
    .i_valid    (agc_valid),
    .i_smp      (agc_smp),
    .i_collect  (est_collect),
    .i_start    (est_start),
    .o_busy     (est_busy),
    .o_done     (est_done),
    .o_valid    (est_peak_valid),
    .o_freq     (est_freq),
    .o_peak     (est_peak),
    .o_mean     (est_mean)
  );

  // REPLAY RING
  bgm_replay u_replay (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (dp_clear),
    .i_cfg          (wcfg),
    .i_settle_len   (acfg.settle_len),
    .i_farrow_ratio (rcfg_pend.farrow_ratio),
    .i_lock_window  (rcfg_pend.tim_lock.window),
    .i_cfg_load     (cfg_load),
    .i_wr_valid     (agc_valid),
    .i_wr_smp       (agc_smp),
    .o_rd_count     (rd_count),
    .o_rd_smp0      (rd_smp0),
    .o_rd_smp1      (rd_smp1),
    .i_rd_take      (rd_take),
    .i_credit       (out_credit),
    .i_mark_set     (mark_set),
    .i_mark_backdate(presence_latency),
    .i_mark_clear   (mark_clear),
    .i_mark_oldest  (mark_oldest),
    .i_presence     (presence),
    .i_rewind_req   (rewind_req),
    .i_deliver      (deliver),
    .i_track        (track),
    .i_car_lock     (car_lock),
    .i_tim_lock     (tim_lock),
    .o_rewind_busy  (rewind_busy),
    .o_rewind_done  (rewind_done),
    .o_overrun      (ring_overrun),
    .o_head_lost    (ring_head_lost),
    .o_level        (ring_level),
    .o_rd_index     (ring_rd_index),
    .o_wr_index     (ring_wr_index)
  );

  // TIMING RECOVERY
  bgm_timing u_timing (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_clear     (dp_clear),
    .i_rcfg      (rcfg_pend),
    .i_cfg_load  (cfg_load),
    .i_rd_count  (rd_count),
    .i_rd_smp0   (rd_smp0),
    .i_rd_smp1   (rd_smp1),
    .o_rd_take   (rd_take),
    .o_valid     (far_valid),
    .o_smp       (far_smp),
    .i_c0_valid  (c0_valid),
    .i_c0        (c0_smp),
    .i_gear      (gear),
    .i_freeze    (tim_freeze),
    .i_hold      (freeze),
    .i_replay_hold(replay_hold),
    .i_rate_reset(nco_est_load),
    .i_rate_load (tim_rate_load),
    .i_rate      (tim_held_rate),
    .o_lock      (tim_lock),
    .o_rate      (tim_rate),
    .o_lead      (tim_lead),
    .o_epoch     (tim_epoch),
    .o_probe_strobe(tim_probe_strobe),
    .o_probe_mu  (tim_probe_mu)
  );

  // NCO AND DEROTATOR
  bgm_nco u_nco (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (dp_clear),
    .i_rcfg        (rcfg_pend),
    .i_cfg_load    (cfg_load),
    .i_valid       (far_valid),
    .i_smp         (far_smp),
    .o_valid       (der_valid),
    .o_smp         (der_smp),
    .i_corr        (corr),
    .i_lead        (tim_lead),
    .i_est_load    (nco_est_load),
    .i_est_freq    (est_freq),
    .i_rescale     (nco_rescale),
    .i_ramp_load   (nco_ramp_load),
    .i_ramp        (nco_ramp_value),
    .i_held_load   (nco_held_load),
    .i_held_freq   (nco_held_freq),
    .o_freq        (nco_freq),
    .o_freq_frac   (nco_freq_frac),
    .o_ramp        (nco_ramp),
    .o_phase       (nco_phase),
    .o_phase_valid (nco_phase_valid)
  );

  // CARRIER LOOP
  bgm_carrier u_carrier (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_clear       (dp_clear),
    .i_rcfg        (rcfg_pend),
    .i_cfg_load    (cfg_load),
    .i_valid       (der_valid),
    .i_smp         (der_smp),
    .o_c0_valid    (c0_valid),
    .o_c0          (c0_smp),
    .i_nco_valid   (far_valid),
    .o_corr        (corr),
    .i_mode        (car_mode),
    .i_gear        (gear),
    .i_freeze      (freeze),
    .i_replay_hold (replay_hold),
    .i_lock_en     (lock_en),
    .o_lock        (car_lock),
    .o_err_valid   (car_phase_err_valid),
    .o_err         (car_phase_err)
  );

  // DETECTOR
  bgm_detector u_detector (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (dp_clear),
    .i_rcfg     (rcfg_pend),
    .i_cfg_load (cfg_load),
    .i_valid    (c0_valid),
    .i_smp      (c0_smp),
    .i_freeze   (freeze),
    .o_valid    (bit_valid),
    .o_bit      (bit_out),
    .o_ebn0     (ebn0)
  );

  // FRAME SYNCHRONIZER
  // A replay mark lies at most one presence window and 16 samples before the onset, which is half
  // the presence latency plus 8 samples. A bit takes at least 4 decimated samples.
  logic [15:0] search_margin;

  bgm_framesync_margin u_margin (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_latency     (presence_latency),
    .i_farrow_ratio(rcfg_pend.farrow_ratio),
    .o_margin      (search_margin)
  );

  bgm_framesync u_framesync (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_clear         (dp_clear),
    .i_fcfg          (fcfg_pend),
    .i_cfg_load      (cfg_load),
    .i_valid         (bit_valid),
    .i_bit           (bit_out),
    .i_close_req     (close_req),
    .i_search_margin (search_margin),
    .o_closed        (fs_closed),
    .o_beat_valid    (beat_valid),
    .o_beat          (beat),
    .o_locked        (fs_locked),
    .o_boundary      (fs_boundary),
    .o_fcfg_done     (fs_fcfg_done),
    .o_rotation      (fs_rotation),
    .o_slip          (fs_slip),
    .o_frame_good    (fs_frame_good),
    .o_frame_flagged (fs_frame_flagged),
    .o_lock_event    (fs_lock_event),
    .o_loss_event    (fs_loss_event),
    .o_skip_event    (fs_skip_event)
  );

  // OUTPUT
  bgm_output u_output (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_beat_valid (beat_valid),
    .i_beat       (beat),
    .o_credit     (out_credit),
    .o_drained    (out_drained),
    .o_tvalid     (o_tvalid),
    .i_tready     (i_tready),
    .o_tdata      (o_tdata),
    .o_tlast      (o_tlast),
    .o_tuser      (o_tuser)
  );

  // ACQUISITION CONTROLLER
  // A rate epoch is taken as the flagged sample enters the NCO, which loads RATE_RATIO from it.
  // Taken at the Farrow input, the rescale reached the NCO before the new ratio and scaled the held
  // word by the old one.
  assign nco_epoch = far_valid && far_smp.flags.epoch;

  // HOLD acts on presence as the loops see it, because the reader can lag the writer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_present_r <= 1'b0;
    end else if (far_valid) begin
      loop_present_r <= far_smp.flags.present;
    end
  end

  bgm_acq_ctrl u_acq_ctrl (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_clear         (dp_clear),
    .i_enable        (enable),
    .i_cfg           (acfg),
    .i_rate_change   (rcfg_pend.rate_change),
    .i_presence      (presence),
    .o_est_collect   (est_collect),
    .o_est_start     (est_start),
    .i_est_busy      (est_busy),
    .i_est_done      (est_done),
    .i_est_valid     (est_peak_valid),
    .i_est_freq      (est_freq),
    .i_est_request   (est_request),
    .i_car_lock      (car_lock),
    .i_tim_lock      (tim_lock),
    .i_present       (loop_present_r),
    .i_tim_epoch     (nco_epoch),
    .i_rewind_busy   (rewind_busy),
    .i_rewind_done   (rewind_done),
    .i_rd_index      (ring_rd_index),
    .i_wr_index      (ring_wr_index),
    .i_nco_freq      (nco_freq),
    .i_nco_freq_frac (nco_freq_frac),
    .i_nco_ramp      (nco_ramp),
    .i_tim_rate      (tim_rate),
    .i_nco_scale     (rcfg_pend.nco_scale),
    .i_rate_ratio    (rcfg_pend.rate_ratio),
    .o_state         (state),
    .o_mark_set      (mark_set),
    .o_mark_clear    (mark_clear),
    .o_mark_oldest   (mark_oldest),
    .o_rewind_req    (rewind_req),
    .o_deliver       (deliver),
    .o_track         (track),
    .o_car_mode      (car_mode),
    .o_gear          (gear),
    .o_freeze        (freeze),
    .o_tim_freeze    (tim_freeze),
    .o_lock_en       (lock_en),
    .o_replay_hold   (replay_hold),
    .o_nco_est_load  (nco_est_load),
    .o_nco_rescale   (nco_rescale),
    .o_nco_ramp_load (nco_ramp_load),
    .o_nco_ramp      (nco_ramp_value),
    .o_doppler_rate  (doppler_rate),
    .o_nco_held_load (nco_held_load),
    .o_nco_held_freq (nco_held_freq),
    .o_tim_rate_load (tim_rate_load),
    .o_tim_rate      (tim_held_rate),
    .o_ev_lock       (ev_lock),
    .o_ev_lock_loss  (ev_lock_loss),
    .o_ev_false_lock (ev_false_lock),
    .o_ev_est_fail   (ev_est_fail),
    .o_ev_timeout    (ev_timeout)
  );

  // REGISTER FILE
  always_comb begin
    events               = '0;
    events.slip          = fs_slip;
    events.lock_loss     = ev_lock_loss;
    events.frame_good    = fs_frame_good;
    events.frame_flagged = fs_frame_flagged;
    events.overflow      = ring_overrun;
    events.head_lost     = ring_head_lost;
    events.false_lock    = ev_false_lock;
    events.est_fail      = ev_est_fail;
    events.timeout       = ev_timeout;
    events.ovr_burst     = burst_event;
    events.lock          = ev_lock;
    events.frame_lock    = fs_lock_event;
    events.frame_loss    = fs_loss_event;
    events.est_done      = est_done;
    events.frame_skip    = fs_skip_event;
  end

  always_comb begin
    status              = '0;
    status.state        = state;
    status.presence     = presence;
    status.car_lock     = car_lock;
    status.tim_lock     = tim_lock;
    status.frame_lock   = fs_locked;
    status.rotation     = fs_rotation;
    status.rewind_busy  = rewind_busy;
    status.burst        = burst;
    status.freq         = nco_freq;
    status.freq_frac    = nco_freq_frac;
    status.ramp         = nco_ramp;
    status.tim_rate     = tim_rate;
    status.agc_gain     = agc_gain;
    status.ebn0         = ebn0;
    status.est_freq     = est_freq;
    status.est_peak     = est_peak;
    status.est_mean     = est_mean;
    status.doppler_rate = doppler_rate;
    status.ring_level   = ring_level;
  end

  bgm_regs u_regs (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_pready      (o_pready),
    .o_prdata      (o_prdata),
    .o_pslverr     (o_pslverr),
    .o_wcfg        (wcfg),
    .o_rcfg_pend   (rcfg_pend),
    .o_fcfg_pend   (fcfg_pend),
    .o_acfg        (acfg),
    .o_cfg_load    (cfg_load),
    .o_epoch_mark  (epoch_mark),
    .o_enable      (enable),
    .o_dp_clear    (dp_clear),
    .o_close_req   (close_req),
    .i_fs_closed   (fs_closed),
    .i_out_drained (out_drained),
    .i_frame_locked(fs_locked),
    .i_boundary    (fs_boundary),
    .i_fcfg_done   (fs_fcfg_done),
    .o_est_request (est_request),
    .i_events      (events),
    .i_status      (status),
    .o_irq         (o_irq)
  );

  // VERIFICATION PROBES
  // These nets are named in the interface document so that the testbench can read the NCO phase and
  // ring indices without reaching into unit bodies. Nothing inside the block reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_W-1:0] probe_nco_phase;
  logic               probe_nco_phase_valid;
  logic [INDEX_W-1:0] probe_ring_rd_index;
  logic [INDEX_W-1:0] probe_ring_wr_index;
  logic signed [15:0] probe_car_err;
  logic               probe_car_err_valid;
  logic               probe_tim_valid;
  logic [INDEX_W-1:0] probe_tim_index;
  logic        [15:0] probe_tim_frac;
  logic               probe_tim_lock;

  assign probe_nco_phase       = nco_phase;
  assign probe_nco_phase_valid = nco_phase_valid;
  assign probe_ring_rd_index   = ring_rd_index;
  assign probe_ring_wr_index   = ring_wr_index;
  assign probe_car_err         = car_phase_err;
  assign probe_car_err_valid   = car_phase_err_valid;

  // The strobe instant sits mu after the third newest sample of the Farrow window, which is four
  // before the first sample the ring presents after this clock's take.
  assign probe_tim_valid = tim_probe_strobe;
  assign probe_tim_index = ring_rd_index + INDEX_W'(rd_take) - INDEX_W'(4) +
      INDEX_W'(signed'(tim_probe_mu[33:30]));
  assign probe_tim_frac  = tim_probe_mu[29:14];
  assign probe_tim_lock  = tim_lock;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  logic access_cycle;

  assign access_cycle = i_psel && i_penable;

  // Reset and the first cycle after it
  a_reset_gated :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_tvalid);
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n ##1 1'b1 |-> !o_pready && !o_tvalid && !o_irq && !o_tlast);

  // APB4, no wait states
  a_apb_ready :
  assert property (@(posedge i_clk) i_rst_n ##1 i_rst_n && access_cycle |-> o_pready);
  a_apb_error_in_access :
  assert property (@(posedge i_clk) o_pslverr |-> access_cycle && o_pready);
  a_apb_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access_cycle && o_pready |-> !$isunknown({o_pslverr, o_prdata}));

  // AXI4-Stream master
  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tvalid && !i_tready |=> o_tvalid && $stable(o_tdata) && $stable(o_tlast)
                   && $stable(o_tuser));
  a_axis_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tvalid |-> !$isunknown({o_tdata, o_tlast, o_tuser}));
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_tvalid, o_pready, o_irq}));

  // Ring read
  a_ring_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_take <= rd_count);
`endif

endmodule
