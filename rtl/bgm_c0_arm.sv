// One arm of the folded C0 filter, from the delay line to the saturated output.
module bgm_c0_arm
  import bgm_pkg::*;
#(
    parameter int TAPS = C0_TAPS  // fewer only for a reduced layout, which uses the centre taps
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    input  logic        [C0_COEFS-1:0][15:0] i_taps,
    input  logic                             i_valid,
    input  logic signed [    BB_W-1:0]       i_smp,
    output logic signed [    BB_W-1:0]       o_smp
);

  localparam int COEFS = TAPS / 2 + 1;

  // The three parts are separate layout units, so the arm holds no logic of its own.
  logic [COEFS-1:0][BB_W:0] pre;
  logic signed [COEFS-1:0][BB_W+16:0] prod;

  bgm_c0_fold #(
      .TAPS(TAPS)
  ) u_fold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_valid(i_valid),
      .i_smp  (i_smp),
      .o_pre  (pre)
  );

  bgm_c0_products #(
      .TAPS(TAPS)
  ) u_products (
      .i_clk (i_clk),
      .i_taps(i_taps),
      .i_pre (pre),
      .o_prod(prod)
  );

  bgm_c0_sum #(
      .TAPS(TAPS)
  ) u_sum (
      .i_clk (i_clk),
      .i_prod(prod),
      .o_smp (o_smp)
  );

  // ASSERTIONS
  // The products take one clock and the adder tree, rounding and saturation six. The valid pipe
  // of the C0 filter is built for that latency.
`ifndef SYNTHESIS
  localparam int LATENCY = 7;

  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic [2:0] since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  a_latency :
  assert property (@(posedge i_clk) 1'b1 ##(LATENCY+1) $past(
      {i_taps, pre}, LATENCY
  ) == $past(
      {i_taps, pre}, LATENCY + 1
  ) |-> $stable(
      o_smp
  ));
  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_smp));
  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 3'(LATENCY)) !$isunknown(
      $past({i_taps, pre}, LATENCY)
  ) |-> !$isunknown(
      o_smp
  ));
`endif

endmodule
