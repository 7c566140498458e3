// Programmable C0 matched filter on both arms at four samples per bit.
module bgm_c0_filter
  import bgm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic        [C0_TAPS-1:0][15:0] i_taps,
    input  logic                            i_valid,
    input  bgm_bb_smp_t                     i_smp,
    output logic                            o_valid,
    output bgm_bb_smp_t                     o_smp
);

  localparam int CENTRE = C0_TAPS / 2;
  localparam int PROD_W = 2 * BB_W;
  localparam int N1 = (C0_TAPS + 1) / 2;
  localparam int N2 = (N1 + 1) / 2;
  localparam int N3 = (N2 + 1) / 2;
  localparam int N4 = (N3 + 1) / 2;
  localparam int N5 = (N4 + 1) / 2;
  localparam int SUM_W = PROD_W + 5;
  localparam int OUT_SHIFT = 15;
  localparam int STAGES = 7;  // product, five adder levels, round

  typedef logic signed [SUM_W-1:0] sum_t;

  // Sticky flags are ORed over the span, the others come from the centre tap.
  function automatic bgm_flags_t span_flags(input bgm_flags_t centre,
                                            input bgm_flags_t [C0_TAPS-1:0] line);
    bgm_flags_t f;
    f = centre;
    for (int k = 0; k < C0_TAPS; k++) begin
      f.ovr = f.ovr | line[k].ovr;
      f.gap = f.gap | line[k].gap;
      f.lowq = f.lowq | line[k].lowq;
      f.parity = f.parity | line[k].parity;
      f.excursion = f.excursion | line[k].excursion;
    end
    return f;
  endfunction

  function automatic logic signed [BB_W-1:0] round_sat(input sum_t sum);
    sum_t rounded;
    rounded = (sum + (sum_t'(1) <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    if (rounded > sum_t'(2 ** (BB_W - 1) - 1)) return {1'b0, {(BB_W - 1) {1'b1}}};
    if (rounded < -sum_t'(2 ** (BB_W - 1))) return {1'b1, {(BB_W - 1) {1'b0}}};
    return rounded[BB_W-1:0];
  endfunction

  // DELAY LINE
  logic signed [C0_TAPS-1:0][BB_W-1:0] line_i_r;
  logic signed [C0_TAPS-1:0][BB_W-1:0] line_q_r;
  bgm_flags_t [C0_TAPS-1:0] line_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      line_i_r <= '0;
      line_q_r <= '0;
      line_flags_r <= '0;
    end else if (i_valid) begin
      line_i_r <= {line_i_r[C0_TAPS-2:0], i_smp.i};
      line_q_r <= {line_q_r[C0_TAPS-2:0], i_smp.q};
      line_flags_r <= {line_flags_r[C0_TAPS-2:0], i_smp.flags};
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

  // PRODUCTS
  logic signed [C0_TAPS-1:0][PROD_W-1:0] prod_i_nxt;
  logic signed [C0_TAPS-1:0][PROD_W-1:0] prod_q_nxt;
  logic signed [C0_TAPS-1:0][PROD_W-1:0] prod_i_r;
  logic signed [C0_TAPS-1:0][PROD_W-1:0] prod_q_r;
  bgm_flags_t [STAGES-1:0] flags_r;
  bgm_flags_t [STAGES-1:0] flags_nxt;

  always_comb begin
    for (int k = 0; k < C0_TAPS; k++) begin
      prod_i_nxt[k] = $signed(line_i_r[k]) * $signed(i_taps[k]);
      prod_q_nxt[k] = $signed(line_q_r[k]) * $signed(i_taps[k]);
    end
  end

  // ADDER TREE
  sum_t [N1-1:0] sum1_i_r, sum1_q_r, sum1_i_nxt, sum1_q_nxt;
  sum_t [N2-1:0] sum2_i_r, sum2_q_r, sum2_i_nxt, sum2_q_nxt;
  sum_t [N3-1:0] sum3_i_r, sum3_q_r, sum3_i_nxt, sum3_q_nxt;
  sum_t [N4-1:0] sum4_i_r, sum4_q_r, sum4_i_nxt, sum4_q_nxt;
  sum_t [N5-1:0] sum5_i_r, sum5_q_r, sum5_i_nxt, sum5_q_nxt;

  always_comb begin
    for (int k = 0; k < N1; k++) begin
      sum1_i_nxt[k] = sum_t'($signed(prod_i_r[2*k]));
      sum1_q_nxt[k] = sum_t'($signed(prod_q_r[2*k]));
      if (2 * k + 1 < C0_TAPS) begin
        sum1_i_nxt[k] = sum1_i_nxt[k] + sum_t'($signed(prod_i_r[2*k+1]));
        sum1_q_nxt[k] = sum1_q_nxt[k] + sum_t'($signed(prod_q_r[2*k+1]));
      end
    end
    for (int k = 0; k < N2; k++) begin
      sum2_i_nxt[k] = sum1_i_r[2*k];
      sum2_q_nxt[k] = sum1_q_r[2*k];
      if (2 * k + 1 < N1) begin
        sum2_i_nxt[k] = sum2_i_nxt[k] + sum1_i_r[2*k+1];
        sum2_q_nxt[k] = sum2_q_nxt[k] + sum1_q_r[2*k+1];
      end
    end
    for (int k = 0; k < N3; k++) begin
      sum3_i_nxt[k] = sum2_i_r[2*k];
      sum3_q_nxt[k] = sum2_q_r[2*k];
      if (2 * k + 1 < N2) begin
        sum3_i_nxt[k] = sum3_i_nxt[k] + sum2_i_r[2*k+1];
        sum3_q_nxt[k] = sum3_q_nxt[k] + sum2_q_r[2*k+1];
      end
    end
    for (int k = 0; k < N4; k++) begin
      sum4_i_nxt[k] = sum3_i_r[2*k];
      sum4_q_nxt[k] = sum3_q_r[2*k];
      if (2 * k + 1 < N3) begin
        sum4_i_nxt[k] = sum4_i_nxt[k] + sum3_i_r[2*k+1];
        sum4_q_nxt[k] = sum4_q_nxt[k] + sum3_q_r[2*k+1];
      end
    end
    for (int k = 0; k < N5; k++) begin
      sum5_i_nxt[k] = sum4_i_r[2*k];
      sum5_q_nxt[k] = sum4_q_r[2*k];
      if (2 * k + 1 < N4) begin
        sum5_i_nxt[k] = sum5_i_nxt[k] + sum4_i_r[2*k+1];
        sum5_q_nxt[k] = sum5_q_nxt[k] + sum4_q_r[2*k+1];
      end
    end
  end

  // FLAG PIPELINE
  always_comb begin
    flags_nxt = {flags_r[STAGES-2:0], span_flags(line_flags_r[CENTRE], line_flags_r)};
  end

  // DATAPATH REGISTERS
  bgm_bb_smp_t out_nxt;
  bgm_bb_smp_t out_r;

  always_comb begin
    out_nxt.i = round_sat(sum5_i_r[0]);
    out_nxt.q = round_sat(sum5_q_r[0]);
    out_nxt.flags = flags_r[STAGES-2];
  end

  always_ff @(posedge i_clk) begin
    prod_i_r <= prod_i_nxt;
    prod_q_r <= prod_q_nxt;
    sum1_i_r <= sum1_i_nxt;
    sum1_q_r <= sum1_q_nxt;
    sum2_i_r <= sum2_i_nxt;
    sum2_q_r <= sum2_q_nxt;
    sum3_i_r <= sum3_i_nxt;
    sum3_q_r <= sum3_q_nxt;
    sum4_i_r <= sum4_i_nxt;
    sum4_q_r <= sum4_q_nxt;
    sum5_i_r <= sum5_i_nxt;
    sum5_q_r <= sum5_q_nxt;
    flags_r <= flags_nxt;
    out_r <= out_nxt;
  end

  assign o_valid = valid_r[STAGES];
  assign o_smp   = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> valid_r == '0);
`endif

endmodule
