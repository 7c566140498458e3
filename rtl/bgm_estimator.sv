// Coarse carrier frequency estimator: square, decimate, FFT and peak search.
module bgm_estimator
  import bgm_pkg::*;
  import bgm_est_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    /* verilator lint_off UNUSEDSIGNAL */  // other units' fields, and the sample flags
    input  bgm_wcfg_t            i_cfg,
    input  logic                 i_valid,
    input  bgm_ring_smp_t        i_smp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_collect,
    input  logic                 i_start,
    output logic                 o_busy,
    output logic                 o_done,
    output logic                 o_valid,
    output logic signed   [31:0] o_freq,
    output logic          [31:0] o_peak,
    output logic          [31:0] o_mean
);

  localparam int FILL_W = FFT_AW + 1;
  localparam int TAIL_CYCLES = 16;  // virtual arrivals plus the peak pipeline
  localparam int MERGE_AT = 2;  // tail count at which the search result is taken
  localparam int TAIL_W = $clog2(TAIL_CYCLES + 1);
  localparam int COUNT_W = BIN_W + 1;
  localparam int PEAK_W = MAG_W + MEAN_FRAC;
  localparam int CHECK_W = PEAK_W + 8;
  localparam int MEAN_W = PEAK_W;
  localparam int SPLIT = 13;  // threshold product in two partial multiplies

  typedef enum logic [2:0] {
    EST_IDLE,
    EST_FILL,
    EST_FFT,
    EST_TAIL,
    EST_DIVIDE,
    EST_CHECK,
    EST_REPORT
  } est_state_e;

  // FRONT
  // Samples flagged ovr enter the front as missing ones. A clipped square spreads many times the
  // line's energy over the band, and the AGC clips for tens of microseconds after a strong onset.
  logic front_in_valid;
  logic front_valid;
  bgm_est_cplx_t front_data;

  assign front_in_valid = i_valid && !i_smp.flags.ovr;

  bgm_est_front u_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_shift(i_cfg.est_shift),
      .i_dlog2(i_cfg.dlog2),
      .i_valid(front_in_valid),
      .i_i    (i_smp.i),
      .i_q    (i_smp.q),
      .o_valid(front_valid),
      .o_data (front_data)
  );

  // SETTINGS HELD FOR ONE ESTIMATE
  logic [3:0] cfg_log2n;
  logic [3:0] log2n_r;
  logic [3:0] log2n_nxt;
  logic signed [BIN_W-1:0] lo_r;
  logic signed [BIN_W-1:0] lo_nxt;
  logic signed [BIN_W-1:0] hi_r;
  logic signed [BIN_W-1:0] hi_nxt;
  logic [THRESH_W-1:0] thresh_r;
  logic [THRESH_W-1:0] thresh_nxt;
  logic [FFT_AW-1:0] size_mask;
  logic signed [BIN_W-1:0] half_size;
  logic signed [BIN_W-1:0] bin_floor;
  logic signed [BIN_W-1:0] bin_ceiling;

  // The reserved size code 3 runs as 4,096 points.
  assign cfg_log2n   = (i_cfg.est_size == 2'd3) ? 4'(FFT_LOG2_MAX) : 4'(FFT_LOG2_MIN) + 4'(i_cfg.est_size);
  assign size_mask = FFT_AW'((1 << log2n_r) - 1);
  assign half_size = BIN_W'(1 << (cfg_log2n - 1'b1));
  assign bin_floor = BIN_W'(1) - half_size;
  assign bin_ceiling = half_size - BIN_W'(2);

  // SEQUENCER
  est_state_e state_r;
  est_state_e state_nxt;
  logic [FFT_AW-1:0] wp_r;
  logic [FFT_AW-1:0] wp_nxt;
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic [FILL_W-1:0] remain_r;
  logic [FILL_W-1:0] remain_nxt;
  logic [FFT_AW-1:0] base_r;
  logic [FFT_AW-1:0] base_nxt;
  logic [TAIL_W-1:0] tail_r;
  logic [TAIL_W-1:0] tail_nxt;
  logic [FILL_W-1:0] lead;
  logic write_en;
  logic fft_start;
  logic fft_busy;
  logic fft_out_valid;
  logic fft_out_last;
  logic peak_init;
  logic div_start;
  logic div_done;
  logic check_done;

  always_comb begin
    lead = FILL_W'((1 << cfg_log2n) - 1);
    if (32'(i_cfg.est_lead) < 32'(lead)) begin
      lead = FILL_W'(i_cfg.est_lead);
    end
    if (!i_collect || (cfg_log2n != log2n_r)) begin
      lead = '0;
    end else if (fill_r < lead) begin
      lead = fill_r;
    end
  end

  always_comb begin
    state_nxt  = state_r;
    log2n_nxt  = log2n_r;
    lo_nxt     = lo_r;
    hi_nxt     = hi_r;
    thresh_nxt = thresh_r;
    wp_nxt     = wp_r;
    fill_nxt   = fill_r;
    remain_nxt = remain_r;
    base_nxt   = base_r;
    tail_nxt   = tail_r;
    write_en   = 1'b0;
    fft_start  = 1'b0;
    peak_init  = 1'b0;
    div_start  = 1'b0;
    case (state_r)
      EST_IDLE: begin
        log2n_nxt = cfg_log2n;
        if (!i_collect || (cfg_log2n != log2n_r)) begin
          fill_nxt = '0;
        end else if (front_valid) begin
          write_en = 1'b1;
          wp_nxt   = (wp_r + 1'b1) & size_mask;
          if (fill_r != FILL_W'(1 << log2n_r)) begin
            fill_nxt = fill_r + 1'b1;
          end
        end
        if (i_start) begin
          state_nxt  = EST_FILL;
          lo_nxt     = (i_cfg.est_bin_lo < bin_floor) ? bin_floor : i_cfg.est_bin_lo;
          hi_nxt     = (i_cfg.est_bin_hi > bin_ceiling) ? bin_ceiling : i_cfg.est_bin_hi;
          thresh_nxt = i_cfg.est_thresh;
          base_nxt   = FFT_AW'(wp_r - FFT_AW'(lead)) & FFT_AW'((1 << cfg_log2n) - 1);
          remain_nxt = FILL_W'(1 << cfg_log2n) - lead;
          if (write_en) begin
            remain_nxt = remain_nxt - 1'b1;
          end
          fill_nxt  = '0;
          peak_init = 1'b1;
        end
      end
      EST_FILL: begin
        if (remain_r == '0) begin
          state_nxt = EST_FFT;
          fft_start = 1'b1;
        end else if (front_valid) begin
          write_en   = 1'b1;
          wp_nxt     = (wp_r + 1'b1) & size_mask;
          remain_nxt = remain_r - 1'b1;
        end
      end
      EST_FFT: begin
        if (fft_out_valid && fft_out_last) begin
          state_nxt = EST_TAIL;
          tail_nxt  = TAIL_W'(TAIL_CYCLES);
        end
      end
      EST_TAIL: begin
        tail_nxt = tail_r - 1'b1;
        if (tail_r == '0) begin
          state_nxt = EST_DIVIDE;
          div_start = 1'b1;
        end
      end
      EST_DIVIDE: begin
        if (div_done) begin
          state_nxt = EST_CHECK;
        end
      end
      EST_CHECK: begin
        if (check_done) begin
          state_nxt = EST_REPORT;
        end
      end
      default: begin
        if (!fft_busy) begin
          state_nxt = EST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r  <= EST_IDLE;
      log2n_r  <= 4'(FFT_LOG2_MIN);
      lo_r     <= '0;
      hi_r     <= '0;
      thresh_r <= '0;
      wp_r     <= '0;
      fill_r   <= '0;
      remain_r <= '0;
      base_r   <= '0;
      tail_r   <= '0;
    end else begin
      state_r  <= state_nxt;
      log2n_r  <= log2n_nxt;
      lo_r     <= lo_nxt;
      hi_r     <= hi_nxt;
      thresh_r <= thresh_nxt;
      wp_r     <= wp_nxt;
      fill_r   <= fill_nxt;
      remain_r <= remain_nxt;
      base_r   <= base_nxt;
      tail_r   <= tail_nxt;
    end
  end

  // FFT
  bgm_fft_cplx_t out_pos;
  bgm_fft_cplx_t out_neg;

  bgm_fft u_fft (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_wr_en    (write_en),
      .i_wr_addr  (wp_r),
      .i_wr_data  (front_data),
      .i_start    (fft_start),
      .i_log2n    (log2n_r),
      .i_base     (base_r),
      .o_busy     (fft_busy),
      .o_out_valid(fft_out_valid),
      .o_out_pos  (out_pos),
      .o_out_neg  (out_neg),
      .o_out_last (fft_out_last)
  );

  // STREAM INDICES
  // The positive half carries bins 0 to N/2-1, the negative half -N/2 to -1, both in step.
  logic signed [BIN_W-1:0] pos_bin_r;
  logic signed [BIN_W-1:0] neg_bin;
  bgm_fft_cplx_t bin0_r;
  bgm_fft_cplx_t bin1_r;

  assign neg_bin = pos_bin_r - BIN_W'(1 << (log2n_r - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || peak_init) begin
      pos_bin_r <= '0;
    end else if (fft_out_valid) begin
      pos_bin_r <= pos_bin_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fft_out_valid && (pos_bin_r == BIN_W'(0))) begin
      bin0_r <= out_pos;
    end
    if (fft_out_valid && (pos_bin_r == BIN_W'(1))) begin
      bin1_r <= out_pos;
    end
  end

  // The negative half enters the search one clock after the positive half. Bins 0 and 1 are
  // replayed into the negative half at the end, so the pairs that straddle zero are searched there.
  logic neg_pending_r;
  logic signed [BIN_W-1:0] neg_bin_r;
  bgm_fft_cplx_t neg_x_r;
  logic neg_eval_bin_r;
  logic neg_eval_half_r;
  logic replay_zero;
  logic replay_one;
  logic search_valid;
  logic search_neg;
  logic signed [BIN_W-1:0] search_bin;
  bgm_fft_cplx_t search_x;
  logic search_eval_bin;
  logic search_eval_half;
  logic search_accum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      neg_pending_r <= 1'b0;
    end else begin
      neg_pending_r <= fft_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    neg_bin_r       <= neg_bin;
    neg_x_r         <= out_neg;
    neg_eval_bin_r  <= (pos_bin_r >= BIN_W'(2));
    neg_eval_half_r <= (pos_bin_r >= BIN_W'(1));
  end

  assign replay_zero = (state_r == EST_TAIL) && (tail_r == TAIL_W'(TAIL_CYCLES - 1));
  assign replay_one  = (state_r == EST_TAIL) && (tail_r == TAIL_W'(TAIL_CYCLES - 2));

  always_comb begin
    search_valid     = fft_out_valid;
    search_neg       = 1'b0;
    search_bin       = pos_bin_r;
    search_x         = out_pos;
    search_eval_bin  = (pos_bin_r >= BIN_W'(2));
    search_eval_half = (pos_bin_r >= BIN_W'(1));
    search_accum     = 1'b1;
    if (neg_pending_r) begin
      search_valid     = 1'b1;
      search_neg       = 1'b1;
      search_bin       = neg_bin_r;
      search_x         = neg_x_r;
      search_eval_bin  = neg_eval_bin_r;
      search_eval_half = neg_eval_half_r;
    end else if (replay_zero || replay_one) begin
      search_valid     = 1'b1;
      search_neg       = 1'b1;
      search_bin       = replay_zero ? BIN_W'(0) : BIN_W'(1);
      search_x         = replay_zero ? bin0_r : bin1_r;
      search_eval_bin  = 1'b1;
      search_eval_half = replay_zero;
      search_accum     = 1'b0;
    end
  end

  // PEAK SEARCH
  logic search_idle;
  logic found;
  bgm_est_cand_t best;
  logic [SUM_W-1:0] sum;

  bgm_est_peak u_peak (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_init     (peak_init),
      .i_log2n    (log2n_r),
      .i_bin_lo   (lo_r),
      .i_bin_hi   (hi_r),
      .i_valid    (search_valid),
      .i_neg      (search_neg),
      .i_bin      (search_bin),
      .i_x        (search_x),
      .i_eval_bin (search_eval_bin),
      .i_eval_half(search_eval_half),
      .i_accum    (search_accum),
      .o_idle     (search_idle),
      .o_found    (found),
      .o_best     (best),
      .o_sum      (sum)
  );

  // RESULT CAPTURE
  logic [COUNT_W-1:0] count;
  logic merge;
  bgm_est_cand_t winner_r;
  logic found_r;
  logic [SUM_W-1:0] sum_r;

  assign count = COUNT_W'(hi_r) - COUNT_W'(lo_r) + 1'b1;
  assign merge = (state_r == EST_TAIL) && (tail_r == TAIL_W'(MERGE_AT));

  always_ff @(posedge i_clk) begin
    if (merge) begin
      winner_r <= found ? best : '0;
      found_r  <= found;
      sum_r    <= sum;
    end
  end

  // INTERPOLATION OPERANDS
  // The centre magnitude is scaled by the same 45/64 as the half-bin metric, in two steps.
  logic [MAG_W-1:0] centre_part_a_r;
  logic [MAG_W-1:0] centre_part_b_r;
  logic [MAG_W-1:0] centre_scaled;
  logic [MAG_W-1:0] excess;

  always_ff @(posedge i_clk) begin
    centre_part_a_r <= (winner_r.mag_centre >> 1) + (winner_r.mag_centre >> 3);
    centre_part_b_r <= (winner_r.mag_centre >> 4) + (winner_r.mag_centre >> 6);
  end

  assign centre_scaled = centre_part_a_r + centre_part_b_r;
  assign excess = (winner_r.side_metric > centre_scaled) ? winner_r.side_metric - centre_scaled : '0;

  // DIVIDERS
  logic [DIV_NUM_W-1:0] mean_quot;
  logic [DIV_NUM_W-1:0] frac_quot;
  logic mean_done;
  logic mean_busy;
  logic frac_busy;
  logic frac_done;  // assertions only, mean_done ends the divide
  logic side_zero_r;

  always_ff @(posedge i_clk) begin
    if (div_start) begin
      side_zero_r <= (winner_r.side_metric == '0);
    end
  end

  bgm_est_divider #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(COUNT_W)
  ) u_mean_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(div_start),
      .i_num  (DIV_NUM_W'(sum_r) << MEAN_FRAC),
      .i_den  (count),
      .o_busy (mean_busy),
      .o_done (mean_done),
      .o_quot (mean_quot)
  );

  bgm_est_divider #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(MAG_W)
  ) u_frac_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(div_start),
      .i_num  (DIV_NUM_W'(excess) << INTERP_FRAC),
      .i_den  (winner_r.side_metric),
      .o_busy (frac_busy),
      .o_done (frac_done),
      .o_quot (frac_quot)
  );

  assign div_done = mean_done;

  // VALIDITY
  logic [1:0] check_r;
  logic [MEAN_W-1:0] mean_r;
  logic [PEAK_W-1:0] peak_r;
  logic [THRESH_W+SPLIT-1:0] part_lo_r;
  logic [THRESH_W+MEAN_W-SPLIT-1:0] part_hi_r;
  logic [CHECK_W-1:0] bound_r;
  logic [INTERP_FRAC:0] frac_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[0], div_done};
    end
  end

  assign check_done = check_r[1];

  always_ff @(posedge i_clk) begin
    if (div_done) begin
      mean_r    <= found_r ? MEAN_W'(mean_quot) : '0;
      peak_r    <= {winner_r.metric, MEAN_FRAC'(0)};
      frac_r    <= side_zero_r ? '0 : (INTERP_FRAC + 1)'(frac_quot);
      part_lo_r <= thresh_r * mean_quot[SPLIT-1:0];
      part_hi_r <= thresh_r * mean_quot[MEAN_W-1:SPLIT];
    end
    if (check_r[0]) begin
      bound_r <= CHECK_W'({part_hi_r, SPLIT'(0)}) + CHECK_W'(part_lo_r);
    end
  end

  // RESULTS
  logic done_r;
  logic valid_r;
  logic signed [31:0] freq_r;
  logic signed [31:0] freq_nxt;
  logic [31:0] peak_out_r;
  logic [31:0] mean_out_r;

  logic signed [31:0] centre_word;
  logic signed [31:0] offset_word;

  assign centre_word = 32'(winner_r.centre) <<< INTERP_FRAC;
  assign offset_word = winner_r.lower ? -32'(frac_r) : 32'(frac_r);
  assign freq_nxt = (centre_word + offset_word) <<< (FFT_LOG2_MAX + 4 - int'(log2n_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r     <= 1'b0;
      valid_r    <= 1'b0;
      freq_r     <= '0;
      peak_out_r <= '0;
      mean_out_r <= '0;
    end else begin
      done_r <= check_done;
      if (check_done) begin
        valid_r    <= found_r && (peak_r != '0) && ({peak_r, 8'd0} >= bound_r);
        freq_r     <= freq_nxt;
        peak_out_r <= 32'(peak_r);
        mean_out_r <= 32'(mean_r);
      end
    end
  end

  assign o_busy  = (state_r != EST_IDLE);
  assign o_done  = done_r;
  assign o_valid = valid_r;
  assign o_freq  = freq_r;
  assign o_peak  = peak_out_r;
  assign o_mean  = mean_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_start |-> state_r == EST_IDLE);

  a_peak_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) merge |-> search_idle);

  a_halves_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    fft_out_valid |=> !fft_out_valid);

  a_replay_after_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (replay_zero || replay_one) |-> !neg_pending_r && !fft_out_valid);

  a_dividers_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (mean_busy == frac_busy) && (mean_done == frac_done));

  a_quotients_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    div_done |-> (mean_quot >> MEAN_W) == '0 && (side_zero_r || (frac_quot >> (INTERP_FRAC + 1)) == '0));

  a_done_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_done |=> !o_done);

  a_fft_idle_on_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    state_r == EST_IDLE |-> !fft_busy);
`endif

endmodule
