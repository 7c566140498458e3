// Cubic Lagrange interpolator in Farrow form, one complex output per clock.
module bgm_farrow_interp
  import bgm_pkg::*;
#(
    parameter int FRAC_W = 16
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    input  logic                                 i_valid,
    input  logic signed [       3:0][RING_W-1:0] i_tap_i,  // positions -1, 0, 1, 2
    input  logic signed [       3:0][RING_W-1:0] i_tap_q,
    input  logic        [FRAC_W-1:0]             i_frac,
    input  bgm_flags_t                           i_flags,
    output logic                                 o_valid,
    output bgm_bb_smp_t                          o_smp
);

  localparam int STAGES = 8;
  localparam int FRAC_STAGES = 5;  // up to the last Horner step

  // VALID AND FLAG PIPE
  logic [STAGES-1:0] valid_r;
  bgm_flags_t flags_r[STAGES];
  logic [FRAC_W-1:0] frac_r[FRAC_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r[0] <= i_flags;
    for (int s = 1; s < STAGES; s++) begin
      flags_r[s] <= flags_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    frac_r[0] <= i_frac;
    for (int s = 1; s < FRAC_STAGES; s++) begin
      frac_r[s] <= frac_r[s-1];
    end
  end

  // ONE ARM PER COMPONENT
  logic signed [BB_W-1:0] arm_i;
  logic signed [BB_W-1:0] arm_q;

  bgm_farrow_arm #(
      .FRAC_W(FRAC_W)
  ) u_arm_i (
      .i_clk  (i_clk),
      .i_tap  (i_tap_i),
      .i_frac3(frac_r[0]),
      .i_frac2(frac_r[2]),
      .i_frac1(frac_r[4]),
      .o_smp  (arm_i)
  );

  bgm_farrow_arm #(
      .FRAC_W(FRAC_W)
  ) u_arm_q (
      .i_clk  (i_clk),
      .i_tap  (i_tap_q),
      .i_frac3(frac_r[0]),
      .i_frac2(frac_r[2]),
      .i_frac1(frac_r[4]),
      .o_smp  (arm_q)
  );

  // OUTPUT REGISTER
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= valid_r[STAGES-1];
    end
  end

  assign o_valid = out_valid_r;

  // The arms register their own output.
  bgm_flags_t out_flags_r;

  always_ff @(posedge i_clk) begin
    out_flags_r <= flags_r[STAGES-1];
  end

  assign o_smp.i = arm_i;
  assign o_smp.q = arm_q;
  assign o_smp.flags = out_flags_r;

`ifndef SYNTHESIS
  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
