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
  localparam int IDX_W = $clog2(NPROD);

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // DELAY LINE AND PRE-ADD
  logic fire_r;
  pre_t pre_i_r[NPROD];
  pre_t pre_q_r[NPROD];
  bgm_flags_t pre_flags_r;

  bgm_fir_front #(
      .TAPS (TAPS),
      .NPRE (NPROD),
      .PRE_W(PRE_W)
  ) u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (i_valid),
      .i_smp       (i_smp),
      .o_fire      (fire_r),
      .o_pre_i     (pre_i_r),
      .o_pre_q     (pre_q_r),
      .o_span_flags(pre_flags_r)
  );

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

  typedef bgm_arith_pkg::bgm_front#(ACC_W, FRAC_W) front;

  always_ff @(posedge i_clk) begin
    if (done_r) begin
      out_r.i     <= front::saturate(acc_i_r);
      out_r.q     <= front::saturate(acc_q_r);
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
