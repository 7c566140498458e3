// Delay line, decimation control and symmetric pre-add shared by the decimating FIR filters.
module bgm_fir_front
  import bgm_pkg::*;
#(
    parameter int TAPS  = 11,
    parameter int NPRE  = (TAPS + 1) / 2,
    parameter int PRE_W = FE_W + 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_valid,
    input  bgm_fe_smp_t             i_smp,
    output logic                    o_fire,
    output logic signed [PRE_W-1:0] o_pre_i     [NPRE],  // centre tap first
    output logic signed [PRE_W-1:0] o_pre_q     [NPRE],
    output bgm_flags_t              o_span_flags
);

  localparam int HALF = NPRE - 1;
  localparam int FILL_W = $clog2(TAPS + 1);
  localparam bgm_flags_t OR_MASK = '{
      ovr: 1'b1,
      gap: 1'b1,
      lowq: 1'b1,
      parity: 1'b1,
      excursion: 1'b1,
      default: 1'b0
  };

  // DELAY LINE
  logic signed [  FE_W-1:0] line_i_r    [TAPS];
  logic signed [  FE_W-1:0] line_q_r    [TAPS];
  bgm_flags_t               line_flags_r[TAPS];
  logic        [FILL_W-1:0] fill_r;
  logic        [FILL_W-1:0] fill_nxt;
  logic                     phase_r;
  logic                     phase_nxt;
  logic                     fire_r;
  logic                     fire_nxt;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      line_i_r[0] <= i_smp.i;
      line_q_r[0] <= i_smp.q;
      line_flags_r[0] <= i_smp.flags & OR_MASK;
      for (int k = 1; k < TAPS; k++) begin
        line_i_r[k] <= line_i_r[k-1];
        line_q_r[k] <= line_q_r[k-1];
        line_flags_r[k] <= line_flags_r[k-1];
      end
    end
  end

  // Outputs start once the line holds TAPS samples taken after the flush.
  always_comb begin
    fill_nxt  = fill_r;
    phase_nxt = phase_r;
    fire_nxt  = 1'b0;
    if (i_valid) begin
      phase_nxt = ~phase_r;
      if (fill_r != FILL_W'(TAPS)) begin
        fill_nxt = fill_r + 1'b1;
      end
      fire_nxt = phase_r && (fill_nxt == FILL_W'(TAPS));
    end
    if (i_flush) begin
      fill_nxt  = '0;
      phase_nxt = 1'b0;
      fire_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r  <= '0;
      phase_r <= 1'b0;
      fire_r  <= 1'b0;
    end else begin
      fill_r  <= fill_nxt;
      phase_r <= phase_nxt;
      fire_r  <= fire_nxt;
    end
  end

  // PRE-ADD SYMMETRIC PAIRS
  logic signed [PRE_W-1:0] pre_i_r[NPRE];
  logic signed [PRE_W-1:0] pre_q_r[NPRE];
  bgm_flags_t pre_flags_r;
  bgm_flags_t span_flags;

  always_comb begin
    span_flags = '0;
    for (int k = 0; k < TAPS; k++) begin
      span_flags = span_flags | line_flags_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire_r) begin
      pre_i_r[0] <= PRE_W'(line_i_r[HALF]);
      pre_q_r[0] <= PRE_W'(line_q_r[HALF]);
      for (int k = 1; k <= HALF; k++) begin
        pre_i_r[k] <= PRE_W'(line_i_r[HALF-k]) + PRE_W'(line_i_r[HALF+k]);
        pre_q_r[k] <= PRE_W'(line_q_r[HALF-k]) + PRE_W'(line_q_r[HALF+k]);
      end
      pre_flags_r <= span_flags;
    end
  end

  assign o_fire       = fire_r;
  assign o_pre_i      = pre_i_r;
  assign o_pre_q      = pre_q_r;
  assign o_span_flags = pre_flags_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (TAPS % 2 == 1)
    else $fatal(1, "TAPS must be odd");
    assert (NPRE == (TAPS + 1) / 2)
    else $fatal(1, "NPRE must be (TAPS + 1) / 2");
  end

  // A decimate-by-two filter never fires on consecutive clocks.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire_r |=> !fire_r);
`endif

endmodule
