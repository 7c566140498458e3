// Carrier NCO and derotator in the four-samples-per-bit domain.
module bgm_nco
  import bgm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    // Only the NCO fields are used, the rest belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_rcfg_t                       i_rcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_cfg_load,
    input  logic                            i_valid,
    input  bgm_bb_smp_t                     i_smp,
    output logic                            o_valid,
    output bgm_bb_smp_t                     o_smp,
    input  bgm_car_corr_t                   i_corr,
    input  bgm_lead_t                       i_lead,        // Farrow head start of the delivery pass
    input  logic                            i_est_load,
    input  logic signed   [           31:0] i_est_freq,
    input  logic                            i_rescale,
    input  logic                            i_ramp_load,
    input  logic signed   [           31:0] i_ramp,
    input  logic                            i_held_load,
    input  logic signed   [FREQ_EXT_W-1:0] i_held_freq,
    output logic          [           31:0] o_freq,
    output logic          [FREQ_FRAC_W-1:0] o_freq_frac,
    output logic          [           31:0] o_ramp,
    output logic          [    PHASE_W-1:0] o_phase,       // top-level probe and unit bench
    output logic                            o_phase_valid  // top-level probe and unit bench
);

  localparam int LAT = 5;  // phase register, two table stages, two derotator stages

  // ACTIVE CONFIGURATION
  logic [31:0] nco_scale_r;
  logic [31:0] rate_ratio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_load || (i_valid && i_smp.flags.epoch)) begin
      nco_scale_r  <= i_rcfg.nco_scale;
      rate_ratio_r <= i_rcfg.rate_ratio;
    end
  end

  // PHASE ACCUMULATOR
  logic [PHASE_W-1:0] phase_now;
  logic load_busy;
  logic signed [FREQ_EXT_W-1:0] freq_ext;
  // The ramp fraction bits below the RAMP register are internal only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [RAMP_EXT_W-1:0] ramp_ext;
  /* verilator lint_on UNUSEDSIGNAL */

  bgm_nco_phase u_phase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_valid     (i_valid),
      .i_rewind    (i_smp.flags.rewind),
      .i_settle    (i_smp.flags.settle),
      .i_lead      (i_lead),
      .i_corr_phase(i_corr.phase),
      .i_corr_dfreq(i_corr.dfreq),
      .i_corr_dramp(i_corr.dramp),
      .i_corr_coast(i_corr.coast),
      .i_est_load  (i_est_load),
      .i_est_freq  (i_est_freq),
      .i_nco_scale (nco_scale_r),
      .i_rescale   (i_rescale),
      .i_rate_ratio(rate_ratio_r),
      .i_ramp_load (i_ramp_load),
      .i_ramp      (i_ramp),
      .i_held_load (i_held_load),
      .i_held_freq (i_held_freq),
      .o_phase     (phase_now),
      .o_freq_ext  (freq_ext),
      .o_ramp_ext  (ramp_ext),
      .o_busy      (load_busy)
  );

  assign o_freq = freq_ext[FREQ_EXT_W-1:FREQ_FRAC_W];
  assign o_freq_frac = freq_ext[FREQ_FRAC_W-1:0];
  assign o_ramp = ramp_ext[RAMP_EXT_W-1:RAMP_FRAC_W];

  // SAMPLE PIPE
  logic [LAT-1:0] valid_r;
  bgm_bb_smp_t smp_r[LAT];
  logic [PHASE_W-1:0] phase_r[LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    smp_r[0]   <= i_smp;
    phase_r[0] <= phase_now;
    for (int s = 1; s < LAT; s++) begin
      smp_r[s]   <= smp_r[s-1];
      phase_r[s] <= phase_r[s-1];
    end
  end

  // SINE AND COSINE
  logic signed [15:0] sin_value;
  logic signed [15:0] cos_value;

  bgm_sincos u_sincos (
      .i_clk  (i_clk),
      .i_phase(phase_r[0]),
      .o_sin  (sin_value),
      .o_cos  (cos_value)
  );

  // DEROTATION
  bgm_derotator u_derotator (
      .i_clk(i_clk),
      .i_i  (smp_r[2].i),
      .i_q  (smp_r[2].q),
      .i_sin(sin_value),
      .i_cos(cos_value),
      .o_i  (o_smp.i),
      .o_q  (o_smp.q)
  );

  assign o_smp.flags = smp_r[LAT-1].flags;
  assign o_valid = valid_r[LAT-1];
  assign o_phase = phase_r[LAT-1];
  assign o_phase_valid = valid_r[LAT-1];

`ifndef SYNTHESIS
  a_load_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_est_load || i_rescale) |-> !load_busy)
  else $error("NCO word load issued while the previous one is still being multiplied");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
