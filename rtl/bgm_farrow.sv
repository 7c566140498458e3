// Farrow resampler: the control picks the taps and instants, the interpolator forms the output.
module bgm_farrow
  import bgm_pkg::*;
#(
    parameter int FRAC_W = 30,  // fraction bits of positions and rates
    parameter int NU_W   = 40   // rate integrator, FRAC_W + 8 fraction bits
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic          [    31:0] i_ratio,         // active FARROW_RATIO, UQ2.30
    input  logic                     i_rate_reset,    // integrator back to zero
    input  logic                     i_nu_load,       // integrator set to i_nu
    input  logic signed   [NU_W-1:0] i_nu,
    input  logic          [     1:0] i_rd_count,
    input  bgm_ring_smp_t            i_rd_smp0,
    input  bgm_ring_smp_t            i_rd_smp1,
    output logic          [     1:0] o_rd_take,
    output logic                     o_epoch_take,
    output logic                     o_issue,         // one output instant, pops one correction
    input  logic signed   [    31:0] i_corr_step,     // position step, 2^-30 input samples
    input  logic signed   [    31:0] i_corr_rate,     // rate step, 2^-38 input samples per output
    output logic                     o_valid,
    output bgm_bb_smp_t              o_smp,
    output logic          [    31:0] o_rate,
    output bgm_lead_t                o_lead,          // head start of the delivery pass in outputs
    output logic                     o_probe_strobe,  // strobe instant issued, mu in o_probe_mu
    output logic signed   [    33:0] o_probe_mu
);

  localparam int TAP_FRAC_W = 16;

  // CONTROL
  logic signed [3:0][RING_W-1:0] tap_i;
  logic signed [3:0][RING_W-1:0] tap_q;
  logic [TAP_FRAC_W-1:0] tap_frac;
  bgm_flags_t tap_flags;

  bgm_farrow_control #(
      .FRAC_W(FRAC_W),
      .NU_W  (NU_W)
  ) u_control (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_ratio       (i_ratio),
      .i_rate_reset  (i_rate_reset),
      .i_nu_load     (i_nu_load),
      .i_nu          (i_nu),
      .i_rd_count    (i_rd_count),
      .i_rd_smp0     (i_rd_smp0),
      .i_rd_smp1     (i_rd_smp1),
      .o_rd_take     (o_rd_take),
      .o_epoch_take  (o_epoch_take),
      .o_issue       (o_issue),
      .i_corr_step   (i_corr_step),
      .i_corr_rate   (i_corr_rate),
      .o_tap_i       (tap_i),
      .o_tap_q       (tap_q),
      .o_tap_frac    (tap_frac),
      .o_tap_flags   (tap_flags),
      .o_rate        (o_rate),
      .o_lead        (o_lead),
      .o_probe_strobe(o_probe_strobe),
      .o_probe_mu    (o_probe_mu)
  );

  // INTERPOLATOR
  bgm_farrow_interp #(
      .FRAC_W(TAP_FRAC_W)
  ) u_interp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(o_issue),
      .i_tap_i(tap_i),
      .i_tap_q(tap_q),
      .i_frac (tap_frac),
      .i_flags(tap_flags),
      .o_valid(o_valid),
      .o_smp  (o_smp)
  );

  // ASSERTIONS
  // The interpolator answers every instant exactly nine clocks later.
`ifndef SYNTHESIS
  localparam int INTERP_LATENCY = 9;

  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic [3:0] since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  a_ring_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_take <= i_rd_count);
  a_valid_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 4'(INTERP_LATENCY))
      o_valid |-> $past(
      o_issue, INTERP_LATENCY
  ));
  a_issue_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_issue |-> ##INTERP_LATENCY (
      o_valid || $past(
      i_clear, INTERP_LATENCY - 1
  )));
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_issue, o_rd_take, o_epoch_take}
  ));
  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
