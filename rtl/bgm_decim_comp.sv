// Droop-compensating FIR decimating by two, with one multiplier per rail shared over the taps.
module bgm_decim_comp
  import bgm_pkg::*;
#(
    parameter int TAPS   = 13,
    parameter int COEF_W = 16,
    parameter int FRAC_W = 15,
    parameter int HALF   = (TAPS - 1) / 2
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    input  logic        [HALF:0][COEF_W-1:0] i_coef,   // centre tap first
    input  logic                             i_valid,
    input  bgm_fe_smp_t                      i_smp,
    output logic                             o_valid,
    output bgm_fe_smp_t                      o_smp
);

  localparam int PRE_W = FE_W + 1;
  localparam int PROD_W = PRE_W + COEF_W;
  localparam int NPROD = HALF + 1;
  localparam int ACC_W = PROD_W + 3;
  localparam int FILL_W = $clog2(TAPS + 1);
  localparam int IDX_W = $clog2(NPROD);
  localparam bgm_flags_t OR_MASK = '{
      ovr: 1'b1,
      gap: 1'b1,
      lowq: 1'b1,
      parity: 1'b1,
      excursion: 1'b1,
      default: 1'b0
  };

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // DELAY LINE
  logic signed [FE_W-1:0] line_i_r[TAPS];
  logic signed [FE_W-1:0] line_q_r[TAPS];
  bgm_flags_t line_flags_r[TAPS];
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic phase_r;
  logic phase_nxt;
  logic fire_r;
  logic fire_nxt;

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
  pre_t pre_i_r[NPROD];
  pre_t pre_q_r[NPROD];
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

  // TAP SEQUENCER
  // Each output issues one product per clock, so fires must be at least NPROD clocks apart.
  logic issue_r;
  logic issue_nxt;
  logic [IDX_W-1:0] index_r;
  logic [IDX_W-1:0] index_nxt;
  logic issue_last;

  assign issue_last = (index_r == IDX_W'(NPROD - 1));

  always_comb begin
    issue_nxt = issue_r && !issue_last;
    index_nxt = issue_r ? index_r + 1'b1 : index_r;
    if (fire_r) begin
      issue_nxt = 1'b1;
      index_nxt = '0;
    end
    if (i_flush) begin
      issue_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      index_r <= '0;
    end else begin
      issue_r <= issue_nxt;
      index_r <= index_nxt;
    end
  end

  // MULTIPLY
  logic signed [PROD_W-1:0] prod_i_r;
  logic signed [PROD_W-1:0] prod_q_r;
  logic prod_valid_r;
  logic prod_first_r;
  logic prod_last_r;
  bgm_flags_t prod_flags_r;

  always_ff @(posedge i_clk) begin
    prod_i_r     <= pre_i_r[index_r] * $signed(i_coef[index_r]);
    prod_q_r     <= pre_q_r[index_r] * $signed(i_coef[index_r]);
    prod_first_r <= (index_r == '0);
    prod_last_r  <= issue_last;
    if (issue_r && index_r == '0) begin
      prod_flags_r <= pre_flags_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= issue_r;
    end
  end

  // ACCUMULATE
  // The rounding constant is loaded with the first product.
  acc_t acc_i_r;
  acc_t acc_q_r;
  logic done_r;
  bgm_flags_t acc_flags_r;

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      acc_i_r <= (prod_first_r ? acc_t'(1) <<< (FRAC_W - 1) : acc_i_r) + ACC_W'(prod_i_r);
      acc_q_r <= (prod_first_r ? acc_t'(1) <<< (FRAC_W - 1) : acc_q_r) + ACC_W'(prod_q_r);
      if (prod_first_r) begin
        acc_flags_r <= prod_flags_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_r <= 1'b0;
    end else begin
      done_r <= prod_valid_r && prod_last_r;
    end
  end

  // ROUND AND SATURATE
  bgm_fe_smp_t out_r;
  logic out_valid_r;

  function automatic logic signed [FE_W-1:0] saturate(input acc_t value);
    acc_t shifted;
    shifted = value >>> FRAC_W;
    if (shifted > acc_t'(2 ** (FE_W - 1) - 1)) begin
      return {1'b0, {(FE_W - 1) {1'b1}}};
    end else if (shifted < -acc_t'(2 ** (FE_W - 1))) begin
      return {1'b1, {(FE_W - 1) {1'b0}}};
    end
    return shifted[FE_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (done_r) begin
      out_r.i     <= saturate(acc_i_r);
      out_r.q     <= saturate(acc_q_r);
      out_r.flags <= acc_flags_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= done_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_smp   = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (TAPS % 2 == 1)
    else $fatal(1, "TAPS must be odd");
  end

  // A new output may start only on the last product of the previous one.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire_r |-> !issue_r || issue_last);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
