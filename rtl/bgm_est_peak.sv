// Streaming peak search over bins and half-bin positions, both spectrum halves interleaved.
module bgm_est_peak
  import bgm_est_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_clear,
    input logic                    i_init,    // new transform, forget the last result
    input logic        [      3:0] i_log2n,
    input logic signed [BIN_W-1:0] i_bin_lo,
    input logic signed [BIN_W-1:0] i_bin_hi,

    // ONE BIN PER ARRIVAL, IN INCREASING ORDER WITHIN EACH HALF
    input logic                      i_valid,
    input logic                      i_neg,        // arrival belongs to the negative half
    input logic signed   [BIN_W-1:0] i_bin,
    input bgm_fft_cplx_t             i_x,
    input logic                      i_eval_bin,   // bin i_bin - 1 may be a candidate
    input logic                      i_eval_half,  // half-bin i_bin - 1/2 may be a candidate
    input logic                      i_accum,      // bin i_bin counts toward the mean

    output logic                      o_idle,  // assertions only
    output logic                      o_found,
    output bgm_est_cand_t             o_best,
    output logic          [SUM_W-1:0] o_sum
);

  localparam int DIFF_W = FFT_DW + 1;
  localparam int DEPTH = 8;  // arrival to equalized magnitudes
  localparam int PROD_W = MAG_W + DROOP_GAIN_W;
  localparam int GAIN_DELAY = 4;  // table output to the equalizer stage

  // RANGE FLAGS
  logic signed [BIN_W-1:0] bin_below;
  logic ok_bin;
  logic ok_half;
  logic ok_accum;

  assign bin_below = i_bin - 1'b1;
  assign ok_bin = i_eval_bin && (bin_below >= i_bin_lo) && (bin_below <= i_bin_hi);
  assign ok_half = i_eval_half && (bin_below >= i_bin_lo) && (i_bin <= i_bin_hi);
  assign ok_accum = i_accum && (i_bin >= i_bin_lo) && (i_bin <= i_bin_hi);

  // CONTROL PIPELINE
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0] ok_bin_r;
  logic [DEPTH-1:0] ok_half_r;
  logic [DEPTH-1:0] ok_accum_r;
  logic [DEPTH-1:0][BIN_W-1:0] bin_r;
  logic [DEPTH-1:0] neg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ok_bin_r   <= {ok_bin_r[DEPTH-2:0], ok_bin};
    ok_half_r  <= {ok_half_r[DEPTH-2:0], ok_half};
    ok_accum_r <= {ok_accum_r[DEPTH-2:0], ok_accum};
    bin_r      <= {bin_r[DEPTH-2:0], i_bin};
    neg_r      <= {neg_r[DEPTH-2:0], i_neg};
  end

  // DIFFERENCE TO THE PREVIOUS BIN
  bgm_fft_cplx_t [1:0] x_prev_r;  // per half
  bgm_fft_cplx_t x_r;
  logic signed [DIFF_W-1:0] diff_re_r;
  logic signed [DIFF_W-1:0] diff_im_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_prev_r[i_neg] <= i_x;
    end
    x_r       <= i_x;
    diff_re_r <= DIFF_W'(i_x.re) - DIFF_W'(x_prev_r[i_neg].re);
    diff_im_r <= DIFF_W'(i_x.im) - DIFF_W'(x_prev_r[i_neg].im);
  end

  // DROOP GAIN
  logic [BIN_W-1:0] bin_abs;
  logic [BIN_W+FFT_LOG2_MAX-1:0] bin_scaled;
  logic [DROOP_INDEX_W-1:0] droop_index_r;
  logic [DROOP_GAIN_W-1:0] gain_w;
  logic [GAIN_DELAY-1:0][DROOP_GAIN_W-1:0] gain_r;

  assign bin_abs = bin_r[0][BIN_W-1] ? -bin_r[0] : bin_r[0];
  assign bin_scaled = (BIN_W + FFT_LOG2_MAX)'(bin_abs) << (FFT_LOG2_MAX - int'(i_log2n));

  // Bin -N/2 maps one past the table and is clamped. It is never a candidate.
  always_ff @(posedge i_clk) begin
    if (bin_scaled >= (BIN_W + FFT_LOG2_MAX)'(1 << (DROOP_INDEX_W + 5))) begin
      droop_index_r <= '1;
    end else begin
      droop_index_r <= bin_scaled[DROOP_INDEX_W+4:5];
    end
  end

  bgm_est_droop_rom u_droop (
      .i_clk  (i_clk),
      .i_index(droop_index_r),
      .o_gain (gain_w)
  );

  always_ff @(posedge i_clk) begin
    gain_r <= {gain_r[GAIN_DELAY-2:0], gain_w};
  end

  // MAGNITUDES
  // max(L, 7/8 L + 1/2 S) for the larger and smaller component, within 3 percent.
  logic [DIFF_W-1:0] abs_x_re_r;
  logic [DIFF_W-1:0] abs_x_im_r;
  logic [DIFF_W-1:0] abs_d_re_r;
  logic [DIFF_W-1:0] abs_d_im_r;
  logic [DIFF_W-1:0] x_large_r;
  logic [DIFF_W-1:0] x_small_r;
  logic [DIFF_W-1:0] d_large_r;
  logic [DIFF_W-1:0] d_small_r;
  logic [ MAG_W-1:0] x_blend_r;
  logic [ MAG_W-1:0] d_blend_r;
  logic [ MAG_W-1:0] x_keep_r;
  logic [ MAG_W-1:0] d_keep_r;
  logic [ MAG_W-1:0] x_mag_r;
  logic [ MAG_W-1:0] d_mag_r;

  function automatic logic [DIFF_W-1:0] abs_value(input logic signed [DIFF_W-1:0] value);
    abs_value = value[DIFF_W-1] ? DIFF_W'(-value) : DIFF_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    abs_x_re_r <= abs_value(DIFF_W'(x_r.re));
    abs_x_im_r <= abs_value(DIFF_W'(x_r.im));
    abs_d_re_r <= abs_value(diff_re_r);
    abs_d_im_r <= abs_value(diff_im_r);

    x_large_r  <= (abs_x_re_r >= abs_x_im_r) ? abs_x_re_r : abs_x_im_r;
    x_small_r  <= (abs_x_re_r >= abs_x_im_r) ? abs_x_im_r : abs_x_re_r;
    d_large_r  <= (abs_d_re_r >= abs_d_im_r) ? abs_d_re_r : abs_d_im_r;
    d_small_r  <= (abs_d_re_r >= abs_d_im_r) ? abs_d_im_r : abs_d_re_r;

    x_blend_r  <= MAG_W'(x_large_r) - MAG_W'(x_large_r >> 3) + MAG_W'(x_small_r >> 1);
    d_blend_r  <= MAG_W'(d_large_r) - MAG_W'(d_large_r >> 3) + MAG_W'(d_small_r >> 1);
    x_keep_r   <= MAG_W'(x_large_r);
    d_keep_r   <= MAG_W'(d_large_r);

    x_mag_r    <= (x_blend_r > x_keep_r) ? x_blend_r : x_keep_r;
    d_mag_r    <= (d_blend_r > d_keep_r) ? d_blend_r : d_keep_r;
  end

  // HALF-BIN GAIN
  // 45/64 brings the noise at half-bin positions to the level of the bins.
  logic [MAG_W-1:0] x_mag_d_r;
  logic [MAG_W-1:0] half_part_a_r;
  logic [MAG_W-1:0] half_part_b_r;
  logic [MAG_W-1:0] half_r;
  logic [MAG_W-1:0] x_mag_dd_r;

  always_ff @(posedge i_clk) begin
    half_part_a_r <= (d_mag_r >> 1) + (d_mag_r >> 3);
    half_part_b_r <= (d_mag_r >> 4) + (d_mag_r >> 6);
    x_mag_d_r     <= x_mag_r;
    half_r        <= half_part_a_r + half_part_b_r;
    x_mag_dd_r    <= x_mag_d_r;
  end

  // EQUALIZE
  logic [PROD_W-1:0] x_prod;
  logic [PROD_W-1:0] half_prod;
  logic [ MAG_W-1:0] m_r;
  logic [ MAG_W-1:0] h_r;

  assign x_prod    = PROD_W'(x_mag_dd_r) * PROD_W'(gain_r[GAIN_DELAY-1]);
  assign half_prod = PROD_W'(half_r) * PROD_W'(gain_r[GAIN_DELAY-1]);

  always_ff @(posedge i_clk) begin
    m_r <= MAG_W'(x_prod >> DROOP_FRAC);
    h_r <= MAG_W'(half_prod >> DROOP_FRAC);
  end

  // CANDIDATE
  logic [1:0][MAG_W-1:0] hist_mag_r;  // bin k-1, per half
  logic [1:0][MAG_W-1:0] hist_half_r;  // half-bin k-3/2, per half
  logic [MAG_W-1:0] prev_mag;
  logic [MAG_W-1:0] prev_half;
  logic signed [BIN_W-1:0] bin_k;
  logic half_k;
  logic use_bin;
  bgm_est_cand_t cand_nxt;
  bgm_est_cand_t cand_r;
  logic cand_neg_r;
  logic cand_valid_r;
  logic [SUM_W-1:0] sum_r;
  logic [SUM_W-1:0] sum_nxt;

  assign bin_k     = bin_r[DEPTH-1];
  assign half_k    = neg_r[DEPTH-1];
  assign prev_mag  = hist_mag_r[half_k];
  assign prev_half = hist_half_r[half_k];
  assign use_bin   = ok_bin_r[DEPTH-1] && (!ok_half_r[DEPTH-1] || (prev_mag >= h_r));

  // A bin interpolates towards the side with the larger half-bin metric, a half-bin position
  // from the larger of its two bins towards the other.
  always_comb begin
    cand_nxt.metric = use_bin ? prev_mag : h_r;
    cand_nxt.centre = bin_k - 1'b1;
    cand_nxt.mag_centre = prev_mag;
    cand_nxt.side_metric = h_r;
    cand_nxt.lower = 1'b0;
    if (use_bin) begin
      if (prev_half > h_r) begin
        cand_nxt.lower = 1'b1;
        cand_nxt.side_metric = prev_half;
      end
    end else if (m_r > prev_mag) begin
      cand_nxt.lower = 1'b1;
      cand_nxt.centre = bin_k;
      cand_nxt.mag_centre = m_r;
    end
  end

  always_comb begin
    sum_nxt = sum_r;
    if (i_init) begin
      sum_nxt = '0;
    end else if (valid_r[DEPTH-1] && ok_accum_r[DEPTH-1]) begin
      sum_nxt = sum_r + SUM_W'(m_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[DEPTH-1]) begin
      hist_mag_r[half_k]  <= m_r;
      hist_half_r[half_k] <= h_r;
    end
    cand_r     <= cand_nxt;
    cand_neg_r <= half_k;
    sum_r      <= sum_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= valid_r[DEPTH-1] && (ok_bin_r[DEPTH-1] || ok_half_r[DEPTH-1]) && !i_init;
    end
  end

  // RUNNING MAXIMUM
  // Ties keep the earlier, lower position.
  logic [1:0] found_r;
  bgm_est_cand_t [1:0] best_r;
  logic better;

  assign better = cand_valid_r &&
      (!found_r[cand_neg_r] || (cand_r.metric > best_r[cand_neg_r].metric));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_init) begin
      found_r <= '0;
    end else if (better) begin
      found_r[cand_neg_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (better) begin
      best_r[cand_neg_r] <= cand_r;
    end
  end

  // MERGE
  // Every negative-half position lies below every positive-half one, so ties go negative.
  logic take_neg;

  assign take_neg = found_r[1] && (!found_r[0] || (best_r[1].metric >= best_r[0].metric));
  assign o_idle   = !(|valid_r) && !cand_valid_r;
  assign o_found  = |found_r;
  assign o_best   = take_neg ? best_r[1] : best_r[0];
  assign o_sum    = sum_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_init_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_init |-> o_idle && !i_valid);

  logic [1:0] seen_r;
  logic signed [1:0][BIN_W-1:0] last_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_init) begin
      seen_r <= '0;
    end else if (i_valid) begin
      seen_r[i_neg] <= 1'b1;
    end
    if (i_valid) begin
      last_bin_r[i_neg] <= i_bin;
    end
  end

  a_bins_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid && seen_r[i_neg] |-> i_bin == last_bin_r[i_neg] + 1'b1);
`endif

endmodule
