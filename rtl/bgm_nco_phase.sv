// NCO phase accumulator with frequency and ramp words, loads and rewind step-back.
module bgm_nco_phase
  import bgm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic                         i_valid,
    input  logic                         i_rewind,
    input  logic                         i_settle,
    input  bgm_lead_t                    i_lead,        // Farrow head start of the delivery pass
    input  logic signed [   PHASE_W-1:0] i_corr_phase,
    input  logic signed [          47:0] i_corr_dfreq,
    input  logic signed [          39:0] i_corr_dramp,
    input  logic                         i_corr_coast,  // no signal in HOLD
    input  logic                         i_est_load,
    input  logic signed [          31:0] i_est_freq,
    input  logic        [          31:0] i_nco_scale,
    input  logic                         i_rescale,
    input  logic        [          31:0] i_rate_ratio,
    input  logic                         i_ramp_load,
    input  logic signed [          31:0] i_ramp,
    input  logic                         i_held_load,   // frequency word back to its held value
    input  logic signed [FREQ_EXT_W-1:0] i_held_freq,
    output logic        [   PHASE_W-1:0] o_phase,       // phase applied to this sample
    output logic signed [FREQ_EXT_W-1:0] o_freq_ext,
    output logic signed [RAMP_EXT_W-1:0] o_ramp_ext,
    output logic                         o_busy         // a load is being multiplied, checks only
);

  localparam int RATIO_FRAC = 30;
  localparam int SPLIT_MIN = 4096;  // shortest settle span split for the restart estimate
  localparam int COUNT_W = 17;
  localparam int HEAD_N = (1 << LEAD_W) - 1;  // largest head start

  typedef logic signed [FREQ_EXT_W-1:0] freq_t;
  typedef logic signed [RAMP_EXT_W-1:0] ramp_t;

  // STATE
  logic [PHASE_W-1:0] phase_r;  // phase of the last sample
  logic [PHASE_W-1:0] phase_nxt;
  logic [PHASE_W-1:0] replay_r;  // phase the delivery pass starts from
  logic [PHASE_W-1:0] replay_nxt;
  logic prev_settle_r;
  logic prev_settle_nxt;
  logic [HEAD_N-1:0][PHASE_W-1:0] head_r;  // increments of settle samples 1 to 7, summed
  logic [HEAD_N-1:0][PHASE_W-1:0] head_nxt;
  logic [LEAD_W-1:0] head_count_r;  // settle samples after the first, up to 7
  logic [LEAD_W-1:0] head_count_nxt;
  logic [COUNT_W-1:0] count_r;  // settle corrections summed into replay_r, saturated
  logic [COUNT_W-1:0] count_nxt;
  logic [PHASE_W-1:0] half_r;  // replay_r when count_r last reached a power of two
  logic [PHASE_W-1:0] half_nxt;
  logic [PHASE_W-1:0] split_r;  // restart phase with the held frequency error taken out
  logic [PHASE_W-1:0] split_nxt;
  logic split_valid_r;
  logic split_valid_nxt;
  freq_t freq_r;
  freq_t freq_nxt;
  ramp_t ramp_r;
  ramp_t ramp_nxt;

  // PHASE OF THIS SAMPLE
  // At the first sample of the delivery pass the phase restarts from the settle pass start
  // plus the loop corrections made during that pass. The Farrow starts that pass i_lead
  // outputs into the settle pass timing, so the increments of the first i_lead settle
  // samples after the start are added back. The lead is 4 to 7 when the Farrow moved the
  // start on by a bit.
  // The frequency word is held through the settle pass, so once the loop has settled each
  // correction also makes up the held word's error, and the plain sum would start the delivery
  // pass that error times the pass length off (43 degrees for 1.2 kHz over 0.1 ms). From
  // SPLIT_MIN on, the sum over the longest power-of-two span P that the pass ran past is taken
  // instead, less twice the sum over its second half, which holds that error for P/2 samples.
  logic [PHASE_W-1:0] freq_word;
  logic [PHASE_W-1:0] restart_base;
  logic split_point;
  logic [PHASE_W-1:0] head;
  logic [PHASE_W-1:0] head_prev;
  logic pass2;
  logic [PHASE_W-1:0] phase_base;
  logic [PHASE_W-1:0] phase_now;

  assign freq_word = PHASE_W'(freq_r >>> FREQ_FRAC_W);
  assign pass2 = i_rewind && prev_settle_r;
  assign head = (i_lead == '0) ? '0 : head_r[i_lead-LEAD_W'(1)];
  assign head_prev = (head_count_r == '0) ? '0 : head_r[head_count_r-LEAD_W'(1)];
  assign restart_base = split_valid_r ? split_r : replay_r;
  assign phase_base = pass2 ? restart_base + head : phase_r + freq_word;
  assign split_point = (count_r != '0) && ((count_r & (count_r - COUNT_W'(1))) == '0);
  assign phase_now = phase_base + i_corr_phase;

  // WORD LOADS
  // Loads are rare, so one sequential multiplier serves them: an estimate load takes one
  // product, a rescale three (ratio squared, then F_ext and R_ext). The new words are written
  // when the last product is ready. Per-sample updates made meanwhile are overwritten, so the
  // controller issues loads while the loop integrators are held.
  typedef enum logic [2:0] {
    LD_IDLE,
    LD_EST,
    LD_SQUARE,
    LD_FREQ,
    LD_RAMP
  } load_e;

  localparam int MUL_A_W = FREQ_EXT_W;
  localparam int MUL_B_W = 34;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;

  load_e load_r;
  load_e load_nxt;
  freq_t freq_hold_r;
  freq_t freq_hold_nxt;
  ramp_t ramp_hold_r;
  ramp_t ramp_hold_nxt;
  logic [31:0] ratio_r;
  logic [31:0] ratio_nxt;
  logic [MUL_B_W-1:0] ratio_sq_r;  // UQ4.30
  logic [MUL_B_W-1:0] ratio_sq_nxt;
  freq_t freq_new_r;
  freq_t freq_new_nxt;
  logic mul_start;
  logic signed [MUL_A_W-1:0] mul_a;
  logic [MUL_B_W-1:0] mul_b;
  logic mul_busy;
  logic mul_done;
  logic signed [MUL_P_W-1:0] mul_product;
  logic write_est;
  logic write_rescale;
  logic busy;

  always_comb begin
    load_nxt = load_r;
    freq_hold_nxt = freq_hold_r;
    ramp_hold_nxt = ramp_hold_r;
    ratio_nxt = ratio_r;
    ratio_sq_nxt = ratio_sq_r;
    freq_new_nxt = freq_new_r;
    mul_start = 1'b0;
    mul_a = '0;
    mul_b = '0;
    write_est = 1'b0;
    write_rescale = 1'b0;

    unique case (load_r)
      LD_IDLE: begin
        if (i_est_load) begin
          mul_start = 1'b1;
          mul_a = MUL_A_W'(i_est_freq);
          mul_b = MUL_B_W'(i_nco_scale);
          load_nxt = LD_EST;
        end else if (i_rescale) begin
          mul_start = 1'b1;
          mul_a = MUL_A_W'({1'b0, i_rate_ratio});
          mul_b = MUL_B_W'(i_rate_ratio);
          freq_hold_nxt = freq_r;
          ramp_hold_nxt = ramp_r;
          ratio_nxt = i_rate_ratio;
          load_nxt = LD_SQUARE;
        end
      end
      LD_EST: begin
        if (mul_done) begin
          write_est = 1'b1;
          load_nxt  = LD_IDLE;
        end
      end
      LD_SQUARE: begin
        if (mul_done) begin
          ratio_sq_nxt = MUL_B_W'(mul_product >>> RATIO_FRAC);
          mul_start = 1'b1;
          mul_a = freq_hold_r;
          mul_b = MUL_B_W'(ratio_r);
          load_nxt = LD_FREQ;
        end
      end
      LD_FREQ: begin
        if (mul_done) begin
          freq_new_nxt = freq_t'(mul_product >>> RATIO_FRAC);
          mul_start = 1'b1;
          mul_a = MUL_A_W'(ramp_hold_r);
          mul_b = ratio_sq_r;
          load_nxt = LD_RAMP;
        end
      end
      default: begin
        if (mul_done) begin
          write_rescale = 1'b1;
          load_nxt = LD_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      load_r <= LD_IDLE;
    end else begin
      load_r <= load_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    freq_hold_r <= freq_hold_nxt;
    ramp_hold_r <= ramp_hold_nxt;
    ratio_r     <= ratio_nxt;
    ratio_sq_r  <= ratio_sq_nxt;
    freq_new_r  <= freq_new_nxt;
  end

  bgm_nco_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_clear),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_busy   (mul_busy),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  assign busy = (load_r != LD_IDLE);

  // SMOOTHED FREQUENCY
  // In track at 90 Mbit/s the loop integrator wanders by about 2 kHz RMS, and after a loss the
  // loop runs on noise for up to some 460 bits until the present flag falls. F_ext at the first
  // absent sample is therefore a poor word to coast on. The coast takes instead the mean of F_ext
  // over the two blocks of 2^SMOOTH_LOG2 samples before the newest complete block, so those
  // blocks end at least 1,024 bits before the coast starts. Every word write restarts the blocks,
  // and until three blocks are complete the coast keeps F_ext.
  localparam int SMOOTH_LOG2 = 12;  // 1,024 bits at four samples per bit
  localparam int SMOOTH_DROP = 16;  // F_ext fraction bits left out of the sums
  localparam int MEAN_W = FREQ_EXT_W - SMOOTH_DROP;
  localparam int SUM_W = MEAN_W + SMOOTH_LOG2;

  typedef logic signed [MEAN_W-1:0] mean_t;

  logic signed [SUM_W-1:0] block_sum_r;
  logic signed [SUM_W-1:0] block_sum;
  logic [SMOOTH_LOG2-1:0] block_count_r;
  logic [1:0] blocks_r;  // complete blocks since the last restart, up to 3
  logic block_end;
  mean_t mean_new_r;  // newest complete block
  mean_t mean_mid_r;
  mean_t coast_word_r;  // mean of the two blocks before the newest
  logic coast_prev_r;
  logic coast_load;
  logic smooth_restart;

  assign block_sum = block_sum_r + SUM_W'(freq_r >>> SMOOTH_DROP);
  assign block_end = i_valid && block_count_r == '1;
  assign coast_load = i_valid && i_corr_coast && !coast_prev_r && blocks_r == 2'd3;
  assign smooth_restart = coast_load || i_held_load || write_rescale || write_est;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || smooth_restart) begin
      block_sum_r <= '0;
      block_count_r <= '0;
      blocks_r <= '0;
    end else if (i_valid) begin
      block_sum_r <= block_end ? '0 : block_sum;
      block_count_r <= block_count_r + 1'b1;
      if (block_end && blocks_r != 2'd3) blocks_r <= blocks_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_end) begin
      mean_new_r <= mean_t'(block_sum >>> SMOOTH_LOG2);
      mean_mid_r <= mean_new_r;
      coast_word_r <= mean_t'(((MEAN_W + 1)'(mean_new_r) + (MEAN_W + 1)'(mean_mid_r)) >>> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) coast_prev_r <= 1'b0;
    else if (i_valid) coast_prev_r <= i_corr_coast;
  end

  // STATE UPDATE
  always_comb begin
    phase_nxt = phase_r;
    replay_nxt = replay_r;
    prev_settle_nxt = prev_settle_r;
    head_nxt = head_r;
    head_count_nxt = head_count_r;
    count_nxt = count_r;
    half_nxt = half_r;
    split_nxt = split_r;
    split_valid_nxt = split_valid_r;
    freq_nxt = freq_r;
    ramp_nxt = ramp_r;

    if (i_valid) begin
      phase_nxt = phase_now;
      prev_settle_nxt = i_settle;
      freq_nxt = freq_r + freq_t'(ramp_t'(ramp_r >>> RAMP_FRAC_W)) + freq_t'(i_corr_dfreq);
      if (coast_load) freq_nxt = {coast_word_r, SMOOTH_DROP'(0)};
      ramp_nxt = ramp_r + ramp_t'(i_corr_dramp);
      if (i_rewind && !pass2) begin
        replay_nxt = phase_now;
        head_count_nxt = '0;
        count_nxt = '0;
        split_valid_nxt = 1'b0;
      end else if (i_settle) begin
        replay_nxt = replay_r + i_corr_phase;
        if (count_r != '1) begin
          count_nxt = count_r + COUNT_W'(1);
        end
        // Split at P once the pass runs past it: start + 2 * sum(1..P/2) - sum(1..P)
        if (split_point) begin
          half_nxt = replay_r;
          if (32'(count_r) >= SPLIT_MIN) begin
            split_nxt = (half_r << 1) - replay_r;
            split_valid_nxt = 1'b1;
          end
        end
        if (head_count_r != LEAD_W'(HEAD_N)) begin
          head_nxt[head_count_r] = freq_word + head_prev;
          head_count_nxt = head_count_r + LEAD_W'(1);
        end
      end
    end

    if (i_ramp_load) begin
      ramp_nxt = {i_ramp, RAMP_FRAC_W'(0)};
    end
    if (i_held_load) begin
      freq_nxt = i_held_freq;
    end
    if (write_rescale) begin
      freq_nxt = freq_new_r;
      ramp_nxt = ramp_t'(mul_product >>> RATIO_FRAC);
    end
    if (write_est) begin
      freq_nxt = freq_t'(mul_product);
      ramp_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_r       <= '0;
      replay_r      <= '0;
      prev_settle_r <= 1'b0;
      head_r        <= '0;
      head_count_r  <= '0;
      count_r       <= '0;
      half_r        <= '0;
      split_r       <= '0;
      split_valid_r <= 1'b0;
      freq_r        <= '0;
      ramp_r        <= '0;
    end else begin
      phase_r       <= phase_nxt;
      replay_r      <= replay_nxt;
      prev_settle_r <= prev_settle_nxt;
      head_r        <= head_nxt;
      head_count_r  <= head_count_nxt;
      count_r       <= count_nxt;
      half_r        <= half_nxt;
      split_r       <= split_nxt;
      split_valid_r <= split_valid_nxt;
      freq_r        <= freq_nxt;
      ramp_r        <= ramp_nxt;
    end
  end

  assign o_phase = phase_now;
  assign o_freq_ext = freq_r;
  assign o_ramp_ext = ramp_r;
  assign o_busy = busy;

`ifndef SYNTHESIS
  // PHASE CONTINUITY
  // The checker keeps its own copy of the last phase and the increment that was due, so
  // a frequency load, rescale or ramp load can never move the phase.
  logic chk_armed_r;
  logic chk_rewind_r;
  logic [PHASE_W-1:0] chk_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      chk_armed_r <= 1'b0;
    end else begin
      chk_armed_r <= 1'b1;
    end
    chk_rewind_r <= i_valid && pass2;
    chk_expect_r <= i_valid ? phase_r + freq_r[FREQ_EXT_W-1-:PHASE_W] + i_corr_phase : phase_r;
  end

  a_phase_continuous :
  assert property (@(posedge i_clk) !i_rst_n || !chk_armed_r || chk_rewind_r
    || phase_r == chk_expect_r);

  a_split_past_span :
  assert property (@(posedge i_clk) !i_rst_n || !split_valid_r || (32'(count_r) > SPLIT_MIN));

  a_head_recorded :
  assert property (@(posedge i_clk) !i_rst_n || !(i_valid && pass2) || i_lead <= head_count_r);

  a_load_when_idle :
  assert property (@(posedge i_clk) !i_rst_n || !(i_est_load || i_rescale) || !busy);
  assert property (@(posedge i_clk) !i_rst_n || !i_held_load || !busy);

  a_multiplier_owned :
  assert property (@(posedge i_clk) !i_rst_n
    || ((load_r == LD_IDLE) ? !mul_busy && !mul_done : mul_busy || mul_done));

  a_multiplier_free :
  assert property (@(posedge i_clk) !i_rst_n || !mul_start || !mul_busy);
`endif

endmodule
