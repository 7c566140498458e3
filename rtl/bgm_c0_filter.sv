// Programmable symmetric C0 matched filter on both arms at four samples per bit.
module bgm_c0_filter
  import bgm_pkg::*;
#(
    parameter int TAPS = C0_TAPS  // fewer only for a reduced layout, which uses the centre taps
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    input  logic        [C0_COEFS-1:0][15:0] i_taps,
    input  logic                             i_valid,
    input  bgm_bb_smp_t                      i_smp,
    output logic                             o_valid,
    output bgm_bb_smp_t                      o_smp
);

  localparam int CENTRE = TAPS / 2;
  localparam int STAGES = 7;  // product, four adder levels, round, saturate

  // Sticky flags are ORed over the span, the others come from the centre tap.
  function automatic bgm_flags_t span_flags(input bgm_flags_t centre,
                                            input bgm_flags_t [TAPS-1:0] line);
    bgm_flags_t f;
    f = centre;
    for (int k = 0; k < TAPS; k++) begin
      f.ovr = f.ovr | line[k].ovr;
      f.gap = f.gap | line[k].gap;
      f.lowq = f.lowq | line[k].lowq;
      f.parity = f.parity | line[k].parity;
      f.excursion = f.excursion | line[k].excursion;
    end
    return f;
  endfunction

  // ARMS
  logic [BB_W-1:0] arm_i;
  logic [BB_W-1:0] arm_q;

  bgm_c0_arm #(
      .TAPS(TAPS)
  ) u_arm_i (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_taps (i_taps),
      .i_valid(i_valid),
      .i_smp  (i_smp.i),
      .o_smp  (arm_i)
  );

  bgm_c0_arm #(
      .TAPS(TAPS)
  ) u_arm_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_taps (i_taps),
      .i_valid(i_valid),
      .i_smp  (i_smp.q),
      .o_smp  (arm_q)
  );

  // FLAG LINE
  bgm_flags_t [TAPS-1:0] line_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      line_flags_r <= '0;
    end else if (i_valid) begin
      line_flags_r <= {line_flags_r[TAPS-2:0], i_smp.flags};
    end
  end

  // VALID PIPELINE
  logic [STAGES:0] valid_r;
  logic [STAGES:0] valid_nxt;

  always_comb begin
    valid_nxt = {valid_r[STAGES-1:0], i_valid};
    if (i_clear) valid_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  // FLAG PIPELINE
  // The arms register their own output, so the flags take the output stage here.
  bgm_flags_t [STAGES-2:0] flags_r;
  bgm_flags_t [STAGES-2:0] flags_nxt;
  bgm_flags_t out_flags_r;

  always_comb begin
    flags_nxt = {flags_r[STAGES-3:0], span_flags(line_flags_r[CENTRE], line_flags_r)};
  end

  always_ff @(posedge i_clk) begin
    flags_r <= flags_nxt;
    out_flags_r <= flags_r[STAGES-2];
  end

  assign o_valid = valid_r[STAGES];
  assign o_smp.i = arm_i;
  assign o_smp.q = arm_q;
  assign o_smp.flags = out_flags_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_coefs_fold :
    assert (C0_TAPS % 2 == 1 && C0_COEFS == C0_TAPS / 2 + 1)
    else $fatal(1, "C0_COEFS must be C0_TAPS / 2 + 1 for an odd C0_TAPS");
  end
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> valid_r == '0);
`endif

endmodule
