// Formal harness for the controller bounds at reduced timeout and tick widths.
module fv_acq_ctrl
  import bgm_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_clear,
    input logic                          i_enable,
    input bgm_acfg_t                     i_cfg,
    input logic                          i_rate_change,
    input logic                          i_presence,
    input logic                          i_est_busy,
    input logic                          i_est_done,
    input logic                          i_est_valid,
    input logic signed [           31:0] i_est_freq,
    input logic                          i_est_request,
    input logic                          i_car_lock,
    input logic                          i_tim_lock,
    input logic                          i_present,
    input logic                          i_tim_epoch,
    input logic                          i_rewind_busy,
    input logic                          i_rewind_done,
    input logic        [    INDEX_W-1:0] i_rd_index,
    input logic        [    INDEX_W-1:0] i_wr_index,
    input logic        [           31:0] i_nco_freq,
    input logic        [FREQ_FRAC_W-1:0] i_nco_freq_frac,
    input logic        [           31:0] i_nco_ramp,
    input logic        [           31:0] i_tim_rate,
    input logic        [           31:0] i_nco_scale,
    input logic        [           31:0] i_rate_ratio
);

  // RESET IN THE FIRST CYCLE
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // UNIT
  bgm_acq_ctrl #(
      .TO_W  (3),
      .TICK_W(2)
  ) u_acq_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_enable       (i_enable),
      .i_cfg          (i_cfg),
      .i_rate_change  (i_rate_change),
      .i_presence     (i_presence),
      .o_est_collect  (),
      .o_est_start    (),
      .i_est_busy     (i_est_busy),
      .i_est_done     (i_est_done),
      .i_est_valid    (i_est_valid),
      .i_est_freq     (i_est_freq),
      .i_est_request  (i_est_request),
      .i_car_lock     (i_car_lock),
      .i_tim_lock     (i_tim_lock),
      .i_present      (i_present),
      .i_tim_epoch    (i_tim_epoch),
      .i_rewind_busy  (i_rewind_busy),
      .i_rewind_done  (i_rewind_done),
      .i_rd_index     (i_rd_index),
      .i_wr_index     (i_wr_index),
      .i_nco_freq     (i_nco_freq),
      .i_nco_freq_frac(i_nco_freq_frac),
      .i_nco_ramp     (i_nco_ramp),
      .i_tim_rate     (i_tim_rate),
      .i_nco_scale    (i_nco_scale),
      .i_rate_ratio   (i_rate_ratio),
      .o_state        (),
      .o_mark_set     (),
      .o_mark_clear   (),
      .o_mark_oldest  (),
      .o_rewind_req   (),
      .o_deliver      (),
      .o_track        (),
      .o_car_mode     (),
      .o_gear         (),
      .o_freeze       (),
      .o_tim_freeze   (),
      .o_lock_en      (),
      .o_replay_hold  (),
      .o_nco_est_load (),
      .o_nco_rescale  (),
      .o_nco_ramp_load(),
      .o_nco_ramp     (),
      .o_doppler_rate (),
      .o_nco_held_load(),
      .o_nco_held_freq(),
      .o_tim_rate_load(),
      .o_tim_rate     (),
      .o_ev_lock      (),
      .o_ev_lock_loss (),
      .o_ev_false_lock(),
      .o_ev_est_fail  (),
      .o_ev_timeout   ()
  );

endmodule
