// Timing loop filter: proportional step and integrator step for the Farrow, one per sample.
module bgm_timing_loop
  import bgm_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_valid,
    input  logic               i_strobe,
    input  logic               i_freeze,  // integrator held for this sample
    input  logic signed [15:0] i_err,
    input  logic        [15:0] i_ratio,   // active FARROW_RATIO, UQ2.14
    input  bgm_gain_t          i_kp,
    input  bgm_gain_t          i_ki,
    output logic               o_push,
    output logic signed [31:0] o_step,    // 2^-30 input samples
    output logic signed [31:0] o_rate     // 2^-38 input samples per output sample
);

  localparam int RATIO_W = 16;  // UQ2.14 copy of the ratio for gain scaling
  localparam int EFF_W = GAIN_MANT_W + RATIO_W;
  localparam int PROD_W = 16 + EFF_W + 1;
  localparam int WIDE_W = PROD_W + 2;
  localparam logic signed [31:0] STEP_LIMIT = 32'sd1 <<< 29;  // half an input sample

  // EFFECTIVE GAINS
  // The error is scaled by the Farrow ratio so that the gains are set in output samples
  // and do not change with the decimation.
  logic [EFF_W-1:0] kp_eff_r;
  logic [EFF_W-1:0] ki_eff_r;
  logic [GAIN_SHIFT_W-1:0] kp_shift_r;
  logic [GAIN_SHIFT_W-1:0] ki_shift_r;

  always_ff @(posedge i_clk) begin
    kp_eff_r   <= i_kp.mant * i_ratio;
    ki_eff_r   <= i_ki.mant * i_ratio;
    kp_shift_r <= i_kp.shift;
    ki_shift_r <= i_ki.shift;
  end

  // PRODUCTS
  logic valid_r;
  logic use_p_r;
  logic use_i_r;
  logic signed [PROD_W-1:0] prod_p_r;
  logic signed [PROD_W-1:0] prod_i_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_p_r <= i_err * $signed({1'b0, kp_eff_r});
    prod_i_r <= i_err * $signed({1'b0, ki_eff_r});
    use_p_r  <= i_strobe;
    use_i_r  <= i_strobe && !i_freeze;
  end

  // SHIFT
  logic valid_s_r;
  logic use_p_s_r;
  logic use_i_s_r;
  logic signed [WIDE_W-1:0] shift_p_r;
  logic signed [WIDE_W-1:0] shift_i_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_s_r <= 1'b0;
    end else begin
      valid_s_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_p_r <= (WIDE_W'(prod_p_r) <<< 2) >>> kp_shift_r;
    shift_i_r <= (WIDE_W'(prod_i_r) <<< 2) >>> ki_shift_r;
    use_p_s_r <= use_p_r;
    use_i_s_r <= use_i_r;
  end

  // SIGN AND LIMIT
  logic signed [WIDE_W-1:0] step_full;
  logic signed [WIDE_W-1:0] rate_full;

  assign step_full = -shift_p_r;
  assign rate_full = -shift_i_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_push <= 1'b0;
    end else begin
      o_push <= valid_s_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_step <= '0;
    o_rate <= '0;
    if (use_p_s_r) begin
      if (step_full > WIDE_W'(STEP_LIMIT)) begin
        o_step <= STEP_LIMIT;
      end else if (step_full < -WIDE_W'(STEP_LIMIT)) begin
        o_step <= -STEP_LIMIT;
      end else begin
        o_step <= 32'(step_full);
      end
    end
    if (use_i_s_r) begin
      if (rate_full > WIDE_W'(32'sh7fff_ffff)) begin
        o_rate <= 32'sh7fff_ffff;
      end else if (rate_full < -WIDE_W'(32'sh7fff_ffff)) begin
        o_rate <= -32'sh7fff_ffff;
      end else begin
        o_rate <= 32'(rate_full);
      end
    end
  end

`ifndef SYNTHESIS
  a_step_limited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push |-> (o_step <= STEP_LIMIT) && (o_step >= -STEP_LIMIT));
`endif

endmodule
