// Digital AGC on the decimated stream, regulating the complex RMS to a programmed target.
module bgm_agc
  import bgm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_wcfg_t            i_cfg,     // shared writer configuration, own fields read only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_freeze,
    input  logic                 i_valid,
    input  bgm_fe_smp_t          i_smp,
    output logic                 o_valid,
    output bgm_ring_smp_t        o_smp,
    output logic          [15:0] o_gain
);

  localparam int GAIN_W = 24;  // UQ6.18
  localparam int GAIN_FRAC = 18;
  localparam int MUL_W = 16;  // UQ6.10, also the readable gain
  localparam int MUL_FRAC = 10;
  localparam int ERR_FRAC = 14;  // normalized power error, Q1.14
  localparam int BLOCK_LOG2 = 5;  // power is measured over blocks of 32 samples
  localparam int POWER_W = 2 * RING_W;
  localparam int SUM_W = POWER_W + BLOCK_LOG2;
  localparam int ERR_W = POWER_W + 2;
  localparam int PROD_W = FE_W + MUL_W + 1;
  localparam int DELTA_W = 26;
  localparam int PIPE = 9;
  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;
  localparam logic [GAIN_W-1:0] GAIN_MIN = GAIN_W'(1) << (GAIN_W - MUL_W);
  localparam logic [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};

  typedef logic signed [DELTA_W-1:0] delta_t;

  // TARGET POWER AND NORMALIZING SHIFT
  // The power error is scaled by 2^-2m, m the index of the target's top bit, to avoid a divide.
  logic [11:0] target;
  logic [POWER_W-1:0] target_power_r;
  logic [4:0] norm_shift_r;
  logic [4:0] norm_shift_nxt;

  assign target = (i_cfg.agc_target == '0) ? 12'd1 : i_cfg.agc_target;

  always_comb begin
    norm_shift_nxt = '0;
    for (int b = 0; b < 12; b++) begin
      if (target[b]) norm_shift_nxt = 5'(2 * b);
    end
  end

  always_ff @(posedge i_clk) begin
    target_power_r <= target * target;
    norm_shift_r   <= norm_shift_nxt;
  end

  // BLOCK POSITION AND FREEZE AT THE INPUT
  // i_freeze runs on the input clock grid, so a pulse between two decimated samples is kept and
  // applied to the next sample rather than lost.
  logic accept;
  logic frozen;
  logic freeze_seen_r;
  logic [BLOCK_LOG2-1:0] block_pos_r;
  logic block_last;

  assign accept     = i_valid && !i_clear;
  assign frozen     = i_freeze || freeze_seen_r || i_cfg.agc_hold;
  assign block_last = (block_pos_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      block_pos_r   <= '0;
      freeze_seen_r <= 1'b0;
    end else begin
      freeze_seen_r <= !accept && (freeze_seen_r || i_freeze);
      if (accept) begin
        block_pos_r <= block_pos_r + 1'b1;
      end
    end
  end

  // CORRECTION HAND-OVER
  // The correction measured over block b is added after the last sample of block b+1, so the
  // gain is constant over each block and the loop delay is one block at any sample spacing.
  // The first block after a clear pops a zero correction.
  logic   pending_r;
  logic   pending_void_r;
  delta_t pending_delta_r;
  logic   primed_r;
  logic   push;
  logic   push_void;
  delta_t push_delta;
  logic   pop;
  logic   pop_use;

  assign pop     = accept && block_last;
  assign pop_use = pop && primed_r && pending_r && !pending_void_r && !frozen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pending_r      <= 1'b0;
      pending_void_r <= 1'b0;
      primed_r       <= 1'b0;
    end else begin
      if (pop) begin
        primed_r  <= 1'b1;
        pending_r <= 1'b0;
      end
      if (push) begin
        pending_r      <= 1'b1;
        pending_void_r <= push_void;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      pending_delta_r <= push_delta;
    end
  end

  // GAIN REGISTER
  logic [GAIN_W-1:0] gain_r;
  logic [GAIN_W-1:0] gain_nxt;
  logic signed [GAIN_W+1:0] gain_sum;

  assign gain_sum = $signed({2'b00, gain_r}) + (GAIN_W + 2)'(pending_delta_r);

  always_comb begin
    gain_nxt = gain_r;
    if (pop_use) begin
      if (gain_sum > $signed({2'b00, GAIN_MAX})) begin
        gain_nxt = GAIN_MAX;
      end else if (gain_sum < $signed({2'b00, GAIN_MIN})) begin
        gain_nxt = GAIN_MIN;
      end else begin
        gain_nxt = gain_sum[GAIN_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      gain_r <= GAIN_ONE;
    end else begin
      gain_r <= gain_nxt;
    end
  end

  assign o_gain = gain_r[GAIN_W-1-:MUL_W];

  // PIPELINE TAGS
  logic [PIPE-1:0] valid_r;
  logic [PIPE-1:0] last_r;
  logic [4:0] frozen_r;
  logic [MUL_W-1:0] mul_r[PIPE-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PIPE-2:0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    last_r   <= {last_r[PIPE-2:0], block_last};
    frozen_r <= {frozen_r[3:0], frozen};
    mul_r[0] <= gain_r[GAIN_W-1-:MUL_W];
    for (int k = 1; k < PIPE - 1; k++) begin
      mul_r[k] <= mul_r[k-1];
    end
  end

  // APPLY GAIN
  bgm_fe_smp_t in_r;
  logic signed [PROD_W-1:0] prod_i_r;
  logic signed [PROD_W-1:0] prod_q_r;
  bgm_flags_t flags_p1_r;

  always_ff @(posedge i_clk) begin
    in_r       <= i_smp;
    prod_i_r   <= in_r.i * $signed({1'b0, mul_r[0]});
    prod_q_r   <= in_r.q * $signed({1'b0, mul_r[0]});
    flags_p1_r <= in_r.flags;
  end

  // ROUND AND SATURATE TO RING_W
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1) <<< (MUL_FRAC - 1);
  localparam logic signed [PROD_W-1:0] RING_HI = PROD_W'(2 ** (RING_W - 1) - 1);
  localparam logic signed [PROD_W-1:0] RING_LO = -PROD_W'(2 ** (RING_W - 1));

  logic signed [PROD_W-1:0] scaled_i;
  logic signed [PROD_W-1:0] scaled_q;
  logic clip_i;
  logic clip_q;
  bgm_ring_smp_t out_r;

  assign scaled_i = (prod_i_r + ROUND) >>> MUL_FRAC;
  assign scaled_q = (prod_q_r + ROUND) >>> MUL_FRAC;
  assign clip_i   = (scaled_i > RING_HI) || (scaled_i < RING_LO);
  assign clip_q   = (scaled_q > RING_HI) || (scaled_q < RING_LO);

  always_ff @(posedge i_clk) begin
    out_r.i <= clip_i ? (scaled_i[PROD_W-1] ? RING_W'(RING_LO) : RING_W'(RING_HI))
                      : scaled_i[RING_W-1:0];
    out_r.q <= clip_q ? (scaled_q[PROD_W-1] ? RING_W'(RING_LO) : RING_W'(RING_HI))
                      : scaled_q[RING_W-1:0];
    out_r.flags <= flags_p1_r;
    out_r.flags.ovr <= flags_p1_r.ovr || clip_i || clip_q;
  end

  assign o_valid = valid_r[2];
  assign o_smp   = out_r;

  // BLOCK POWER
  logic [POWER_W-2:0] square_i_r;
  logic [POWER_W-2:0] square_q_r;
  logic [POWER_W-1:0] power_r;
  logic [SUM_W-1:0] acc_r;
  logic [POWER_W-1:0] block_power_r;
  logic block_void_r;
  logic acc_void_r;

  always_ff @(posedge i_clk) begin
    square_i_r <= (POWER_W - 1)'(out_r.i * out_r.i);
    square_q_r <= (POWER_W - 1)'(out_r.q * out_r.q);
    power_r    <= POWER_W'(square_i_r) + POWER_W'(square_q_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_r      <= '0;
      acc_void_r <= 1'b0;
    end else if (valid_r[4]) begin
      acc_r      <= last_r[4] ? '0 : acc_r + SUM_W'(power_r);
      acc_void_r <= last_r[4] ? 1'b0 : (acc_void_r || frozen_r[4]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4] && last_r[4]) begin
      block_power_r <= POWER_W'((acc_r + SUM_W'(power_r)) >> BLOCK_LOG2);
      block_void_r  <= acc_void_r || frozen_r[4];
    end
  end

  // NORMALIZED ERROR
  // Attack applies while the block power is above twice the target power, decay otherwise, so
  // noise on the power estimate does not bias the settled level. The error is limited to -1 so
  // that two corrections in flight cannot take more than half the gain at attack shifts of 2 and up.
  logic signed [ERR_W-1:0] error_r;
  logic overload_r;
  logic signed [ERR_W+ERR_FRAC-1:0] error_wide;
  logic signed [15:0] norm_error_r;
  logic overload_p7_r;
  always_ff @(posedge i_clk) begin
    error_r    <= $signed({2'b00, target_power_r}) - $signed({2'b00, block_power_r});
    overload_r <= {1'b0, block_power_r} > {target_power_r, 1'b0};
  end

  assign error_wide = ((ERR_W + ERR_FRAC)'(error_r) <<< ERR_FRAC) >>> norm_shift_r;

  always_ff @(posedge i_clk) begin
    overload_p7_r <= overload_r;
    if (error_wide > 32767) begin
      norm_error_r <= 16'sh7fff;
    end else if (error_wide < -16384) begin
      norm_error_r <= -16'sh4000;
    end else begin
      norm_error_r <= error_wide[15:0];
    end
  end

  // GAIN CORRECTION
  // delta = gain * normalized error * 2^-shift
  logic signed [MUL_W+16:0] corr_r;
  logic overload_p8_r;
  logic [4:0] step_shift;

  always_ff @(posedge i_clk) begin
    corr_r        <= $signed({1'b0, mul_r[7]}) * norm_error_r;
    overload_p8_r <= overload_p7_r;
  end

  assign step_shift = 5'(MUL_FRAC + ERR_FRAC - GAIN_FRAC) +
      (overload_p8_r ? 5'(i_cfg.agc_attack) : 5'(i_cfg.agc_decay));

  assign push = valid_r[8] && last_r[8];
  assign push_delta = DELTA_W'(corr_r >>> step_shift);

  logic void_p6_r;
  logic void_p7_r;
  logic void_p8_r;

  always_ff @(posedge i_clk) begin
    void_p6_r <= block_void_r;
    void_p7_r <= void_p6_r;
    void_p8_r <= void_p7_r;
  end

  assign push_void = void_p8_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A block's correction is ready before the next block ends.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && primed_r |-> pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !pending_r || pop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen |=> gain_r == $past(
      gain_r
  ) || $past(
      i_clear
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_r >= GAIN_MIN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
`endif

endmodule
