// Formal harness for the NCO phase accumulator: free inputs, spaced loads, reset first.
module bgm_nco_phase_formal
  import bgm_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear,
    input logic                      i_valid,
    input logic                      i_rewind,
    input logic                      i_settle,
    input bgm_lead_t                 i_lead,
    input logic signed [PHASE_W-1:0] i_corr_phase,
    input logic signed [       39:0] i_corr_dfreq,
    input logic signed [       31:0] i_corr_dramp,
    input logic                      i_corr_coast,
    input logic                      i_est_load,
    input logic signed [       31:0] i_est_freq,
    input logic        [       31:0] i_nco_scale,
    input logic                      i_rescale,
    input logic        [       31:0] i_rate_ratio,
    input logic                      i_ramp_load,
    input logic signed [       31:0] i_ramp,
    input logic                      i_held_load,
    input logic signed [FREQ_EXT_W-1:0] i_held_freq
);

  logic [PHASE_W-1:0] phase;
  logic signed [FREQ_EXT_W-1:0] freq_ext;
  logic signed [RAMP_EXT_W-1:0] ramp_ext;
  logic busy;

  bgm_nco_phase u_phase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_valid     (i_valid),
      .i_rewind    (i_rewind),
      .i_settle    (i_settle),
      .i_lead      (i_lead),
      .i_corr_phase(i_corr_phase),
      .i_corr_dfreq(i_corr_dfreq),
      .i_corr_dramp(i_corr_dramp),
      .i_corr_coast(i_corr_coast),
      .i_est_load  (i_est_load),
      .i_est_freq  (i_est_freq),
      .i_nco_scale (i_nco_scale),
      .i_rescale   (i_rescale),
      .i_rate_ratio(i_rate_ratio),
      .i_ramp_load (i_ramp_load),
      .i_ramp      (i_ramp),
      .i_held_load (i_held_load),
      .i_held_freq (i_held_freq),
      .o_phase     (phase),
      .o_freq_ext  (freq_ext),
      .o_ramp_ext  (ramp_ext),
      .o_busy      (busy)
  );

  // ENVIRONMENT
  // The harness starts in reset and issues a word load only when the previous one is done,
  // as the controller does. The Farrow head start never exceeds the settle samples after the
  // first, which the harness counts as the unit does.
  logic started_r = 1'b0;
  logic prev_settle_r;
  logic [LEAD_W-1:0] settled_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prev_settle_r <= 1'b0;
      settled_r <= '0;
    end else if (i_valid) begin
      prev_settle_r <= i_settle;
      if (i_rewind && !prev_settle_r) settled_r <= '0;
      else if (i_settle && settled_r != '1) settled_r <= settled_r + LEAD_W'(1);
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (busy) begin
      assume (!i_est_load && !i_rescale && !i_held_load);
    end
    if (i_valid && i_rewind && prev_settle_r) begin
      assume (i_lead <= settled_r);
    end
  end

  // The counts agree, which the induction needs as a step.
  always_comb begin
    if (i_rst_n && started_r) begin
      assert (settled_r == u_phase.head_count_r && prev_settle_r == u_phase.prev_settle_r);
    end
  end

endmodule
