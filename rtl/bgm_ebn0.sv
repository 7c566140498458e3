// Running Eb/N0 estimate, soft-decision scaling and the two low-quality tests.
module bgm_ebn0
  import bgm_pkg::*;
#(
    parameter int Y_W = BB_W + 2,
    parameter int FAST_SHIFT = 3  // fast mean |y| over 2^FAST_SHIFT bits
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic        [       3:0] i_shift,
    input  logic        [       7:0] i_q_thresh,
    input  logic                     i_soft_fixed,
    input  logic        [       7:0] i_qual_floor,
    input  logic        [       8:0] i_qual_leave,
    input  logic        [       3:0] i_qual_window,
    input  logic                     i_valid,
    input  logic signed [   Y_W-1:0] i_y,
    input  bgm_flags_t               i_flags,
    output logic                     o_valid,
    output logic signed [SOFT_W-1:0] o_soft,
    output bgm_flags_t               o_flags,
    output logic                     o_low,
    output logic        [      15:0] o_ebn0
);

  localparam int MAG_W = Y_W;  // |y|, unsigned
  localparam int SQ_DROP = 12;  // y^2 is kept in units of 4096
  localparam int SQ_W = 2 * Y_W - SQ_DROP;
  localparam int MACC_W = MAG_W + 16;
  localparam int QACC_W = SQ_W + 16;
  localparam int FACC_W = MAG_W + FAST_SHIFT + 1;
  localparam int V_W = SQ_W + 1;
  localparam int P_W = $clog2(V_W);
  localparam int RECIP_BITS = 6;
  localparam int SCALE_W = MAG_W;
  localparam int PROD_W = Y_W + SCALE_W + 1;
  localparam int FIXED_SHIFT = 10;
  localparam int SOFT_MAX = 2 ** (SOFT_W - 1) - 1;
  localparam int SNR_ACC_W = MAG_W + 15;  // window of up to 2^15 bits
  localparam int GAIN_FRAC = 5;  // QUAL_CFG ratios are UQ3.5
  localparam int NOISE_W = MAG_W + 10;
  localparam int SETTLE_W = 18;  // counts to 2^(window+2)

  typedef logic [MAG_W-1:0] mag_t;

  // 1/(1 + f/64) at the middle of each interval, UQ1.15
  // The table is built at elaboration so that no divider is synthesized.
  localparam int RECIP_SIZE = 2 ** RECIP_BITS;

  function automatic logic [RECIP_SIZE-1:0][15:0] recip_table();
    int unsigned den;
    for (int f = 0; f < RECIP_SIZE; f++) begin
      den = 129 + 2 * f;
      recip_table[f] = 16'((2 * (32'd1 << 22) + den) / (2 * den));
    end
  endfunction

  localparam logic [RECIP_SIZE-1:0][15:0] RECIP_TABLE = recip_table();

  // A ripple carry is far smaller than the parallel-prefix adder the flow maps a + to, and every
  // add below has its stage to itself. Operands are extended by the caller and the result is cut
  // back to the width needed, so synthesis removes the unused upper bits.
  localparam int ADD_W = QACC_W + 1;

  typedef logic [ADD_W-1:0] add_t;

  function automatic add_t ripple_add(input add_t a, input add_t b, input logic carry_in);
    return add_t'(bgm_arith_pkg::ripple_sum(bgm_arith_pkg::bgm_ripple_t'(a),
                                            bgm_arith_pkg::bgm_ripple_t'(b), carry_in));
  endfunction

  // STATISTICS
  logic [4:0] valid_r;  // magnitude, partial, accumulate, threshold, decision
  logic [4:0] valid_nxt;
  mag_t abs_r;
  logic [SQ_W-1:0] sq_r;
  logic signed [MACC_W:0] part_m_r;
  logic signed [QACC_W:0] part_q_r;
  logic signed [FACC_W:0] part_f_r;
  logic [MACC_W-1:0] macc_r;
  logic [QACC_W-1:0] qacc_r;
  logic [FACC_W-1:0] facc_r;
  logic [MAG_W+8-1:0] fast_level_r;
  logic [MAG_W+8-1:0] slow_level_r;
  logic low_r;
  logic [15:0] held_r;  // bits for which the slow averages have held
  bgm_flags_t [4:0] flags_r;
  logic slow_take;
  /* verilator lint_off UNUSEDSIGNAL */  // y^2 is kept in units of 4096
  logic signed [2*Y_W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MACC_W-1:0] macc_mean;
  logic [QACC_W-1:0] qacc_mean;
  logic [FACC_W-1:0] facc_mean;
  logic [MAG_W+8-1:0] mean_level;
  logic [MAG_W+8-1:0] slow_level;
  logic [MAG_W+8:0] level_diff;

  always_comb begin
    valid_nxt = {valid_r[3:0], i_valid};
    if (i_clear) valid_nxt = '0;
  end

  assign macc_mean = macc_r >> i_shift;
  assign qacc_mean = qacc_r >> i_shift;
  assign facc_mean = facc_r >> FAST_SHIFT;

  bgm_mul #(
      .A_W(Y_W),
      .B_W(Y_W)
  ) u_square (
      .i_a(i_y),
      .i_b(i_y),
      .o_p(square)
  );

  // The reference level keeps only its register width, as the original 26-bit product did.
  assign mean_level = (MAG_W + 8)'(macc_mean);

  bgm_mul #(
      .A_W(MAG_W + 9),
      .B_W(10),
      .P_W(MAG_W + 8)
  ) u_level (
      .i_a({1'b0, mean_level}),
      .i_b({2'b00, i_q_thresh}),
      .o_p(slow_level)
  );
  assign level_diff = (MAG_W + 9)'(ripple_add(add_t'(fast_level_r), ~add_t'(slow_level_r), 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  // The slow averages hold while the previous bit was judged low quality, but for at most
  // 2^shift bits, so that a lasting level step cannot latch the flag. Overrange bits never enter
  // them, because a clipped burst would otherwise raise the reference for a whole time constant.
  assign slow_take = (!low_r || held_r >= (16'(1) << i_shift)) && !flags_r[1].ovr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      macc_r <= '0;
      qacc_r <= '0;
      facc_r <= '0;
      low_r  <= 1'b0;
      held_r <= '0;
    end else begin
      if (valid_r[1] && slow_take) begin
        macc_r <= MACC_W'(ripple_add(add_t'(macc_r), add_t'(part_m_r), 1'b0));
        qacc_r <= QACC_W'(ripple_add(add_t'(qacc_r), add_t'(part_q_r), 1'b0));
      end
      if (valid_r[1]) begin
        facc_r <= FACC_W'(ripple_add(add_t'(facc_r), add_t'(part_f_r), 1'b0));
        held_r <= !low_r ? '0 : (held_r == '1) ? held_r : held_r + 1'b1;
      end
      if (valid_r[3]) low_r <= level_diff[MAG_W+8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      abs_r <= i_y[Y_W-1] ? mag_t'(-i_y) : mag_t'(i_y);
      sq_r  <= square[2*Y_W-1:SQ_DROP];
    end
    if (valid_r[0]) begin
      part_m_r <= (MACC_W + 1)'(ripple_add(add_t'(abs_r), ~add_t'(macc_mean), 1'b1));
      part_q_r <= (QACC_W + 1)'(ripple_add(add_t'(sq_r), ~add_t'(qacc_mean), 1'b1));
      part_f_r <= (FACC_W + 1)'(ripple_add(add_t'(abs_r), ~add_t'(facc_mean), 1'b1));
    end
    if (valid_r[2]) begin
      fast_level_r <= (MAG_W + 8)'(facc_r >> FAST_SHIFT) << 8;
      slow_level_r <= slow_level;
    end
  end

  // SIGNAL-TO-NOISE TEST
  // U is the short mean of |y| and D the mean deviation of |y| from the U held before the bit.
  // D adds each deviation to D - D/2^window, which is prepared after the previous update, so that
  // every stage keeps one add.
  logic signed [MAG_W:0] part_u_r;
  mag_t dev_r;
  logic [SNR_ACC_W-1:0] uacc_r;
  logic [SNR_ACC_W-1:0] dacc_r;
  logic [SNR_ACC_W-1:0] dkeep_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [NOISE_W-1:0] signal_level_r;
  logic [NOISE_W-1:0] noise_level_r;
  logic snr_low_r;
  mag_t uacc_mean;
  mag_t dacc_mean;
  logic [MAG_W:0] dev_up;
  mag_t dev_down;
  logic [8:0] snr_gain;
  logic [NOISE_W-1:0] noise_level;
  logic [NOISE_W:0] snr_diff;
  logic settled;

  assign uacc_mean = mag_t'(uacc_r >> i_qual_window);
  assign dacc_mean = mag_t'(dacc_r >> i_qual_window);
  assign dev_up = (MAG_W + 1)'(ripple_add(add_t'(abs_r), ~add_t'(uacc_mean), 1'b1));
  assign dev_down = mag_t'(ripple_add(add_t'(uacc_mean), ~add_t'(abs_r), 1'b1));
  assign snr_gain = snr_low_r ? i_qual_leave : {1'b0, i_qual_floor};
  assign settled = (settle_r >> (5'(i_qual_window) + 5'd2)) != '0;
  assign snr_diff = (NOISE_W + 1)'(ripple_add(
      add_t'(signal_level_r), ~add_t'(noise_level_r), 1'b1
  ));

  bgm_mul #(
      .A_W(MAG_W + 1),
      .B_W(10),
      .P_W(NOISE_W)
  ) u_noise (
      .i_a({1'b0, dacc_mean}),
      .i_b({1'b0, snr_gain}),
      .o_p(noise_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      uacc_r <= '0;
      dacc_r <= '0;
      dkeep_r <= '0;
      settle_r <= '0;
      snr_low_r <= 1'b0;
    end else begin
      if (valid_r[1]) begin
        uacc_r <= SNR_ACC_W'(ripple_add(add_t'(uacc_r), add_t'(part_u_r), 1'b0));
        dacc_r <= SNR_ACC_W'(ripple_add(add_t'(dkeep_r), add_t'(dev_r), 1'b0));
        if (!settled) settle_r <= settle_r + 1'b1;
      end
      if (valid_r[2]) dkeep_r <= SNR_ACC_W'(ripple_add(add_t'(dacc_r), ~add_t'(dacc_mean), 1'b1));
      if (valid_r[3]) snr_low_r <= i_qual_floor != '0 && settled && snr_diff[NOISE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      part_u_r <= signed'(dev_up);
      dev_r <= dev_up[MAG_W] ? dev_down : mag_t'(dev_up);
    end
    if (valid_r[2]) begin
      signal_level_r <= NOISE_W'(uacc_mean) << GAIN_FRAC;
      noise_level_r  <= noise_level;
    end
  end

  // SCALE CHAIN
  // Advances once per bit, so the soft scale always lags the statistics by the same number of
  // bits whatever the bit spacing.
  mag_t mean_1_r, mean_2_r, mean_3_r, mean_4_r, mean_5_r, mean_6_r;
  logic [SQ_W-1:0] msq_1_r, msq_2_r;
  logic [SQ_W-1:0] m2_2_r;
  logic [ V_W-1:0] var_3_r;
  logic [P_W-1:0] lead_4_r, lead_5_r, lead_6_r, lead_7_r;
  logic [RECIP_BITS-1:0] frac_4_r;
  logic [15:0] recip_5_r;
  logic [SCALE_W-1:0] scale_6_r;
  logic [2*MAG_W-1:0] est_7_r;
  logic [15:0] ebn0_r;
  logic [V_W-1:0] var_nxt;
  logic [P_W-1:0] lead_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits below the leading one are used
  logic [V_W+RECIP_BITS-1:0] var_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*MAG_W-1:0] est_shifted;
  logic [V_W-1:0] var_diff;

  always_comb begin
    var_diff = V_W'(ripple_add(add_t'(msq_2_r), ~add_t'(m2_2_r), 1'b1));
    if (!var_diff[V_W-1] && var_diff != '0) var_nxt = var_diff;
    else var_nxt = V_W'(1);
    lead_nxt = '0;
    for (int k = 0; k < V_W; k++) if (var_3_r[k]) lead_nxt = P_W'(k);
    var_norm = {var_3_r, {RECIP_BITS{1'b0}}} >> lead_nxt;
    est_shifted = est_7_r >> (lead_7_r + 4);
  end

  // CHAIN PRODUCTS
  // Bits are at least three clocks apart and the chain registers change only with a bit, so one
  // multiplier serves the chain: m^2 in the first clock after a bit, m·r in the second, and S·m
  // from the third clock until the next bit, which takes it straight from the multiplier.
  localparam int CHAIN_A_W = MAG_W + 1;
  localparam int CHAIN_B_W = 2 * ((MAG_W + 2) / 2);

  logic [1:0] phase_r;  // first and second clock after a bit
  logic [CHAIN_A_W-1:0] chain_a;
  logic [CHAIN_B_W-1:0] chain_b;
  logic [2*MAG_W-1:0] chain_prod;
  logic [SQ_W-1:0] m2_r;
  logic [SCALE_W-1:0] scale_r;

  always_comb begin
    if (phase_r[0]) begin
      chain_a = CHAIN_A_W'(mean_1_r);
      chain_b = CHAIN_B_W'(mean_1_r);
    end else if (phase_r[1]) begin
      chain_a = CHAIN_A_W'(mean_5_r);
      chain_b = CHAIN_B_W'(recip_5_r);
    end else begin
      chain_a = CHAIN_A_W'(scale_6_r);
      chain_b = CHAIN_B_W'(mean_6_r);
    end
  end

  bgm_mul #(
      .A_W(CHAIN_A_W),
      .B_W(CHAIN_B_W),
      .P_W(2 * MAG_W)
  ) u_chain (
      .i_a(chain_a),
      .i_b(chain_b),
      .o_p(chain_prod)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_r <= '0;
      m2_r <= '0;
      scale_r <= '0;
    end else begin
      phase_r <= {phase_r[0], i_valid};
      if (phase_r[0]) m2_r <= SQ_W'(chain_prod[2*MAG_W-1:SQ_DROP]);
      if (phase_r[1]) scale_r <= SCALE_W'(chain_prod[MAG_W+16-1:16]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      mean_1_r <= '0;
      msq_1_r <= '0;
      mean_2_r <= '0;
      msq_2_r <= '0;
      m2_2_r <= '0;
      var_3_r <= V_W'(1);
      mean_3_r <= '0;
      lead_4_r <= '0;
      frac_4_r <= '0;
      mean_4_r <= '0;
      recip_5_r <= '0;
      lead_5_r <= '0;
      mean_5_r <= '0;
      scale_6_r <= '0;
      lead_6_r <= '0;
      mean_6_r <= '0;
      est_7_r <= '0;
      lead_7_r <= '0;
      ebn0_r <= '0;
    end else if (i_valid) begin
      mean_1_r <= mag_t'(macc_r >> i_shift);
      msq_1_r <= SQ_W'(qacc_r >> i_shift);
      mean_2_r <= mean_1_r;
      msq_2_r <= msq_1_r;
      m2_2_r <= m2_r;
      var_3_r <= var_nxt;
      mean_3_r <= mean_2_r;
      lead_4_r <= lead_nxt;
      frac_4_r <= var_norm[RECIP_BITS-1:0];
      mean_4_r <= mean_3_r;
      recip_5_r <= RECIP_TABLE[frac_4_r];
      lead_5_r <= lead_4_r;
      mean_5_r <= mean_4_r;
      scale_6_r <= scale_r;
      lead_6_r <= lead_5_r;
      mean_6_r <= mean_5_r;
      est_7_r <= chain_prod;
      lead_7_r <= lead_6_r;
      if (est_shifted[2*MAG_W-1:16] != '0) ebn0_r <= 16'hFFFF;
      else ebn0_r <= est_shifted[15:0];
    end
  end

  // SOFT DECISION
  logic signed [PROD_W-1:0] soft_prod;
  logic [PROD_W-1:0] soft_half;
  logic signed [PROD_W-1:0] soft_prod_r;
  logic [P_W:0] soft_shift_r;
  logic [P_W:0] soft_shift_1_r;
  logic signed [PROD_W-1:0] soft_round_r;
  logic signed [PROD_W-1:0] soft_level_r;
  logic signed [SOFT_W-1:0] soft_r;
  logic signed [SOFT_W-1:0] soft_out_r;

  bgm_mul #(
      .A_W(SCALE_W + 1),
      .B_W(Y_W)
  ) u_soft (
      .i_a({1'b0, scale_6_r}),
      .i_b(i_y),
      .o_p(soft_prod)
  );

  assign soft_half = PROD_W'(1) << (soft_shift_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (i_soft_fixed) begin
        soft_prod_r  <= PROD_W'(i_y);
        soft_shift_r <= (P_W + 1)'(FIXED_SHIFT);
      end else begin
        soft_prod_r  <= soft_prod;
        soft_shift_r <= (P_W + 1)'(lead_6_r) + (P_W + 1)'(11);
      end
    end
    soft_round_r   <= PROD_W'(ripple_add(add_t'(soft_prod_r), add_t'(soft_half), 1'b0));
    soft_shift_1_r <= soft_shift_r;
    soft_level_r   <= soft_round_r >>> soft_shift_1_r;
    if (soft_level_r > PROD_W'(SOFT_MAX)) soft_r <= SOFT_W'(SOFT_MAX);
    else if (soft_level_r < -PROD_W'(SOFT_MAX)) soft_r <= -SOFT_W'(SOFT_MAX);
    else soft_r <= soft_level_r[SOFT_W-1:0];
    soft_out_r <= soft_r;
    flags_r <= {flags_r[3:0], i_flags};
  end

  assign o_valid = valid_r[4];
  assign o_soft  = soft_out_r;
  assign o_flags = flags_r[4];
  assign o_low   = low_r || snr_low_r;
  assign o_ebn0  = ebn0_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_soft_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_soft != -SOFT_W'(SOFT_MAX + 1));
  a_snr_test_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[3] && i_qual_floor == '0 |=> !snr_low_r);
  a_deviation_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      valid_r[1] |-> dev_r <= (abs_r > uacc_mean ? abs_r : uacc_mean));
  a_bit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid |=> !i_valid ##1 !i_valid);
`endif

endmodule
