// Timing loop gains on the delayed detector error, paced by the Farrow's output instants.
module bgm_timing_loop
  import bgm_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_issue,     // advances every stage by one entry
    input  logic               i_strobe,
    input  logic               i_track,     // entry from the active-arm detector
    input  logic               i_hold,      // integrator held for this entry
    input  logic signed [15:0] i_err,
    input  logic signed [31:0] i_jump,      // added to the step of this instant, 2^-30 input samples
    input  logic        [15:0] i_ratio,     // active FARROW_RATIO, UQ2.14
    input  bgm_gain_t          i_kp_pull,
    input  bgm_gain_t          i_ki_pull,
    input  bgm_gain_t          i_kp_track,
    input  bgm_gain_t          i_ki_track,
    output logic signed [31:0] o_step,      // 2^-30 input samples
    output logic signed [31:0] o_rate,      // 2^-38 input samples per output sample
    output logic signed [31:0] o_rate_rel  // o_rate at a ratio of 1.0
);

  localparam int RATIO_W = 16;  // UQ2.14 copy of the ratio for gain scaling
  localparam int SCALED_W = 16 + RATIO_W + 1;
  localparam int PROD_W = 16 + GAIN_MANT_W + RATIO_W + 1;
  localparam int WIDE_W = PROD_W + 2;
  localparam logic signed [31:0] STEP_LIMIT = 32'sd1 <<< 29;  // half an input sample

  // GAIN SELECTION
  // Every stage below moves only on an output instant, so the delay from push to use counts
  // output samples and not clocks. The error is scaled by the Farrow ratio so that the gains are
  // set in output samples and do not change with the decimation. The ratio product is formed once
  // for both gains, and each mantissa is applied after it.
  logic strobe_r;
  logic hold_r;
  logic signed [15:0] err_r;
  logic signed [SCALED_W-1:0] err_scaled_r;
  logic [GAIN_MANT_W-1:0] kp_mant_r;
  logic [GAIN_MANT_W-1:0] ki_mant_r;
  logic [GAIN_SHIFT_W-1:0] kp_shift_r;
  logic [GAIN_SHIFT_W-1:0] ki_shift_r;
  bgm_gain_t kp_sel;
  bgm_gain_t ki_sel;

  assign kp_sel = i_track ? i_kp_track : i_kp_pull;
  assign ki_sel = i_track ? i_ki_track : i_ki_pull;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      strobe_r <= 1'b0;
    end else if (i_issue) begin
      strobe_r <= i_strobe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      hold_r       <= i_hold;
      err_r        <= i_err;
      err_scaled_r <= i_err * $signed({1'b0, i_ratio});
      kp_mant_r    <= kp_sel.mant;
      ki_mant_r    <= ki_sel.mant;
      kp_shift_r   <= kp_sel.shift;
      ki_shift_r   <= ki_sel.shift;
    end
  end

  // PRODUCTS
  logic use_p_r;
  logic use_i_r;
  logic signed [PROD_W-1:0] prod_p_r;
  logic signed [PROD_W-1:0] prod_i_r;
  logic signed [PROD_W-1:0] prod_rel_r;
  logic [GAIN_SHIFT_W-1:0] kp_shift_d_r;
  logic [GAIN_SHIFT_W-1:0] ki_shift_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      use_p_r <= 1'b0;
      use_i_r <= 1'b0;
    end else if (i_issue) begin
      use_p_r <= strobe_r;
      use_i_r <= strobe_r && !hold_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      prod_p_r     <= err_scaled_r * $signed({1'b0, kp_mant_r});
      prod_i_r     <= err_scaled_r * $signed({1'b0, ki_mant_r});
      prod_rel_r   <= PROD_W'(err_r * $signed({1'b0, ki_mant_r})) <<< (RATIO_W - 2);
      kp_shift_d_r <= kp_shift_r;
      ki_shift_d_r <= ki_shift_r;
    end
  end

  // SHIFT
  logic use_p_s_r;
  logic use_i_s_r;
  logic signed [WIDE_W-1:0] shift_p_r;
  logic signed [WIDE_W-1:0] shift_i_r;
  logic signed [WIDE_W-1:0] shift_rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      use_p_s_r <= 1'b0;
      use_i_s_r <= 1'b0;
    end else if (i_issue) begin
      use_p_s_r <= use_p_r;
      use_i_s_r <= use_i_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      shift_p_r <= (WIDE_W'(prod_p_r) <<< 2) >>> kp_shift_d_r;
      shift_i_r <= (WIDE_W'(prod_i_r) <<< 2) >>> ki_shift_d_r;
      shift_rel_r <= (WIDE_W'(prod_rel_r) <<< 2) >>> ki_shift_d_r;
    end
  end

  // SIGN AND LIMIT
  logic signed [WIDE_W-1:0] step_full;
  logic signed [WIDE_W-1:0] rate_full;
  logic signed [WIDE_W-1:0] rate_rel_full;
  logic signed [31:0] step_nxt;
  logic signed [31:0] rate_nxt;
  logic signed [31:0] rate_rel_nxt;

  assign step_full = WIDE_W'(i_jump) - (use_p_s_r ? shift_p_r : '0);
  assign rate_full = -shift_i_r;
  assign rate_rel_full = -shift_rel_r;

  always_comb begin
    step_nxt = '0;
    rate_nxt = '0;
    rate_rel_nxt = '0;
    if (step_full > WIDE_W'(STEP_LIMIT)) begin
      step_nxt = STEP_LIMIT;
    end else if (step_full < -WIDE_W'(STEP_LIMIT)) begin
      step_nxt = -STEP_LIMIT;
    end else begin
      step_nxt = 32'(step_full);
    end
    if (use_i_s_r) begin
      if (rate_full > WIDE_W'(32'sh7fff_ffff)) begin
        rate_nxt = 32'sh7fff_ffff;
      end else if (rate_full < -WIDE_W'(32'sh7fff_ffff)) begin
        rate_nxt = -32'sh7fff_ffff;
      end else begin
        rate_nxt = 32'(rate_full);
      end
      if (rate_rel_full > WIDE_W'(32'sh7fff_ffff)) begin
        rate_rel_nxt = 32'sh7fff_ffff;
      end else if (rate_rel_full < -WIDE_W'(32'sh7fff_ffff)) begin
        rate_rel_nxt = -32'sh7fff_ffff;
      end else begin
        rate_rel_nxt = 32'(rate_rel_full);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_step     <= '0;
      o_rate     <= '0;
      o_rate_rel <= '0;
    end else if (i_issue) begin
      o_step     <= step_nxt;
      o_rate     <= rate_nxt;
      o_rate_rel <= rate_rel_nxt;
    end
  end

`ifndef SYNTHESIS
  a_step_limited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_step <= STEP_LIMIT) && (o_step >= -STEP_LIMIT));

  a_held_entry_no_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_issue && hold_r |=> !use_i_r);
`endif

endmodule
