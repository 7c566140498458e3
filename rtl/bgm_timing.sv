// Symbol timing recovery: Farrow resampler to four samples per bit and its loop.
module bgm_timing
  import bgm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    // Only the timing fields are used, the rest belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_rcfg_t            i_rcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_cfg_load,
    input  logic          [ 1:0] i_rd_count,
    input  bgm_ring_smp_t        i_rd_smp0,
    input  bgm_ring_smp_t        i_rd_smp1,
    output logic          [ 1:0] o_rd_take,
    output logic                 o_valid,
    output bgm_bb_smp_t          o_smp,
    input  logic                 i_c0_valid,
    input  bgm_bb_smp_t          i_c0,
    input  logic                 i_gear,
    input  logic                 i_freeze,
    input  logic                 i_hold,          // controller in HOLD
    input  logic                 i_replay_hold,
    input  logic                 i_rate_reset,
    input  logic                 i_rate_load,     // rate back to its held value
    input  logic          [31:0] i_rate,          // held rate, UQ2.30 as o_rate
    output logic                 o_lock,
    output logic          [31:0] o_rate,
    output bgm_lead_t            o_lead,          // head start of the delivery pass in outputs
    output logic                 o_epoch,         // unit bench only
    output logic                 o_probe_strobe,  // top-level probe only
    output logic signed   [33:0] o_probe_mu       // top-level probe only
);

  localparam int GAIN_STAGES = 4;  // paced stages of bgm_timing_loop
  localparam int FIFO_PRIME = TIM_LOOP_DELAY - GAIN_STAGES;
  localparam int FIFO_DEPTH = 64;  // power of two at or above the primed count
  localparam int NU_W = 40;  // rate integrator, 2^-38 input samples per output sample
  localparam int REL_W = 24;  // relative rate carried over a ratio change, 2^-30 units

  // The FIFO carries the narrow detector error. Gains are applied after it, so an entry keeps
  // the gear of the detector that formed it.
  typedef struct packed {
    logic strobe;
    logic track;
    logic hold;
    logic signed [15:0] err;
  } entry_t;

  // ACTIVE CONFIGURATION
  logic [31:0] ratio_r;
  bgm_gain_t kp_pull_r;
  bgm_gain_t ki_pull_r;
  bgm_gain_t kp_track_r;
  bgm_gain_t ki_track_r;
  bgm_lock_cfg_t lock_cfg_r;
  logic epoch_take;
  logic load;
  logic ratio_change;

  assign load = i_cfg_load || epoch_take;
  assign ratio_change = load && i_rcfg.farrow_ratio != ratio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load) begin
      ratio_r    <= i_rcfg.farrow_ratio;
      kp_pull_r  <= i_rcfg.tim_kp_pull;
      ki_pull_r  <= i_rcfg.tim_ki_pull;
      kp_track_r <= i_rcfg.tim_kp_track;
      ki_track_r <= i_rcfg.tim_ki_track;
      lock_cfg_r <= i_rcfg.tim_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_epoch <= 1'b0;
    end else begin
      o_epoch <= epoch_take;
    end
  end

  // ERROR FIFO
  logic issue;
  logic push;
  entry_t push_data;
  entry_t head;
  logic fifo_empty;
  logic signed [31:0] corr_step;
  logic signed [31:0] corr_rate;
  logic signed [31:0] corr_rate_rel;

  bgm_timing_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH),
      .PRIME(FIFO_PRIME)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (push),
      .i_data (push_data),
      .i_pop  (issue),
      .o_head (head),
      .o_empty(fifo_empty)
  );

  // HANDOVER TO THE TRACK DETECTOR
  // With the track gear the loop moves to the active-arm detector once a window of the
  // square-law loop has passed the lock tests, so that the slow track loop starts near the bit
  // centre. The lock detector then starts a fresh window, and lock is reported only on the
  // active-arm loop.
  // The integrator restarts from nominal when the first active-arm entry leaves the FIFO. At
  // 5 dB the pull-in integrator carries the pattern noise of the square-law detector, several
  // hundred ppm, far above any rate offset of the signal, and the track loop needs about a
  // thousand bits to work it off while the strobe leaves the settled band.
  logic track_r;  // loop on the active-arm detector
  logic lock_raw;
  logic track_start;
  logic head_track_r;
  logic handover;
  logic rate_reset;

  assign track_start = i_gear && lock_raw && !track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_gear) begin
      track_r <= 1'b0;
    end else if (track_start) begin
      track_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_track_r <= 1'b0;
    end else if (issue) begin
      head_track_r <= head.track;
    end
  end

  assign handover   = issue && head.track && !head_track_r;
  assign rate_reset = i_rate_reset || handover;

  // RATE RESCALE
  // A second integrator sums the same corrections at a ratio of 1.0, which is the loop's rate
  // relative to nominal. When a load changes the ratio, the integrator is set to that relative
  // rate times the new ratio, so a rate change keeps the learned offset in ppm and not in input
  // samples. Corrections made during the three clocks of the rescale are dropped.
  logic signed [NU_W-1:0] nu_rel_r;
  logic signed [REL_W-1:0] rel_sat_r;
  logic signed [REL_W+16:0] rescaled_r;
  logic [1:0] rescale_r;
  logic signed [NU_W-1:0] rel_top;
  logic nu_load;
  logic signed [NU_W-1:0] nu_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || rate_reset) begin
      nu_rel_r <= '0;
    end else if (issue) begin
      nu_rel_r <= nu_rel_r + NU_W'(corr_rate_rel);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || rate_reset) begin
      rescale_r <= '0;
    end else begin
      rescale_r <= {rescale_r[0], ratio_change};
    end
  end

  assign rel_top = nu_rel_r >>> 8;

  always_ff @(posedge i_clk) begin
    if (ratio_change) begin
      if (rel_top > NU_W'((1 << (REL_W - 1)) - 1)) begin
        rel_sat_r <= REL_W'((1 << (REL_W - 1)) - 1);
      end else if (rel_top < -NU_W'(1 << (REL_W - 1))) begin
        rel_sat_r <= -REL_W'(1 << (REL_W - 1));
      end else begin
        rel_sat_r <= REL_W'(rel_top);
      end
    end
    if (rescale_r[0]) begin
      rescaled_r <= rel_sat_r * $signed({1'b0, ratio_r[31-:16]});
    end
  end

  // HELD RATE
  // The integrator is set so that the rate equals the held one. A held load and a ratio change
  // never meet, because the controller loads the held rate only after a hold timeout.
  localparam int NU_SHIFT = NU_W - 32;  // integrator bits below the 2^-30 rate LSB

  logic                   held_load_r;
  logic signed [NU_W-1:0] held_nu_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || rate_reset) begin
      held_load_r <= 1'b0;
    end else begin
      held_load_r <= i_rate_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rate_load) begin
      held_nu_r <= NU_W'(signed'({2'b00, i_rate}) - signed'({2'b00, ratio_r})) <<< NU_SHIFT;
    end
  end

  assign nu_load  = rescale_r[1] || held_load_r;
  assign nu_value = held_load_r ? held_nu_r : NU_W'(rescaled_r >>> 6);

  // RESAMPLER
  bgm_farrow #(
      .NU_W(NU_W)
  ) u_farrow (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_ratio       (ratio_r),
      .i_rate_reset  (rate_reset),
      .i_nu_load     (nu_load),
      .i_nu          (nu_value),
      .i_rd_count    (i_rd_count),
      .i_rd_smp0     (i_rd_smp0),
      .i_rd_smp1     (i_rd_smp1),
      .o_rd_take     (o_rd_take),
      .o_epoch_take  (epoch_take),
      .o_issue       (issue),
      .i_corr_step   (corr_step),
      .i_corr_rate   (corr_rate),
      .o_valid       (o_valid),
      .o_smp         (o_smp),
      .o_rate        (o_rate),
      .o_lead        (o_lead),
      .o_probe_strobe(o_probe_strobe),
      .o_probe_mu    (o_probe_mu)
  );

  // ERROR DETECTORS
  logic ted_valid;
  logic ted_strobe;
  logic ted_settle;
  logic ted_present;
  logic ted_track;
  logic signed [15:0] ted_err;
  logic sq_valid;
  logic sq_strobe;
  logic sq_present;
  logic signed [15:0] sq_re;
  logic signed [15:0] sq_im;
  logic [15:0] sq_mag;
  logic sq_bad;

  bgm_ted u_ted (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_valid     (i_c0_valid),
      .i_smp       (i_c0),
      .i_track     (track_r),
      .o_valid     (ted_valid),
      .o_strobe    (ted_strobe),
      .o_settle    (ted_settle),
      .o_present   (ted_present),
      .o_track     (ted_track),
      .o_err       (ted_err),
      .o_sq_valid  (sq_valid),
      .o_sq_strobe (sq_strobe),
      .o_sq_present(sq_present),
      .o_sq_re     (sq_re),
      .o_sq_im     (sq_im),
      .o_sq_mag    (sq_mag),
      .o_sq_bad    (sq_bad)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      push <= 1'b0;
    end else begin
      push <= ted_valid;
    end
  end

  // HOLD
  // In HOLD an entry of a sample without signal is pushed as a plain sample, so it moves neither
  // the position nor the integrator and the Farrow coasts on its rate. An entry of a sample with
  // signal runs the loop as in track.
  logic coast;
  logic run_in_hold;

  assign coast       = i_hold && !ted_present;
  assign run_in_hold = i_hold && ted_present;

  always_ff @(posedge i_clk) begin
    push_data.strobe <= ted_strobe && !coast;
    push_data.track  <= ted_track;
    push_data.hold   <= (i_freeze && !run_in_hold) || i_replay_hold || ted_settle;
    push_data.err    <= ted_err;
  end

  // HANG-UP ESCAPE
  // A pull-in that starts near the half-bit point sits on the unstable zero of the square-law
  // detector, where its error averages to nothing, and took about 600 us to leave it at 1 Mbps.
  // The half-bit-rate line of r flips sign from bit to bit at the bit centre and is zero there at
  // mid-bit, so the line sampled at the strobes, r[n] times (-1)^k, is strong near the centre and
  // the line sampled at mid-bit, r[n-2] times (-1)^k, is strong near the half-bit point. Each is
  // summed coherently over eight bits and the magnitudes of 8 such sums form a block. A block
  // whose mid-bit sum exceeds 1.25 times its strobe sum starts a jump towards the centre.
  // On the GMSK C0 output the ratio of the two sums is 0.62 at the stable zero and 1.67 at the
  // unstable one. The two sums go as cos and sin of pi times the strobe error, so the sign of
  // their product gives the direction of the jump, and a ratio above 2 a longer jump.
  localparam int LINE_BITS = 8;  // bits per coherent sum
  localparam int LINE_GROUPS = 8;  // coherent sums per decision
  localparam int LINE_W = 16 + $clog2(LINE_BITS) + 1;
  localparam int MAG_W = LINE_W + 1;
  localparam int BLOCK_W = MAG_W + $clog2(LINE_GROUPS) + 1;
  localparam logic signed [31:0] JUMP_STEP = 32'sd1 <<< 27;  // an eighth of an input sample
  localparam int CROSS_SHIFT = 8;  // line sums cut to 12 bits for the sign of their product
  localparam int CROSS_W = 2 * (LINE_W - CROSS_SHIFT) + $clog2(LINE_GROUPS) + 1;

  logic signed [15:0] mid_re_r[2];
  logic signed [15:0] mid_im_r[2];
  logic [1:0] escape_fill_r;
  logic escape_on;
  logic escape_take;
  logic escape_strobe_r;
  logic parity_r;
  logic sign_r;
  logic signed [15:0] on_re_r;
  logic signed [15:0] on_im_r;
  logic signed [15:0] off_re_r;
  logic signed [15:0] off_im_r;
  logic signed [LINE_W-1:0] line_on_re_r;
  logic signed [LINE_W-1:0] line_on_im_r;
  logic signed [LINE_W-1:0] line_off_re_r;
  logic signed [LINE_W-1:0] line_off_im_r;
  logic [$clog2(LINE_BITS)-1:0] line_bits_r;
  logic group_end_r;
  logic group_add_r;
  logic [MAG_W-1:0] group_on_r;
  logic [MAG_W-1:0] group_off_r;
  logic [$clog2(LINE_GROUPS)-1:0] groups_r;
  logic [BLOCK_W-1:0] block_on_r;
  logic signed [2*(LINE_W-CROSS_SHIFT)-1:0] cross_re_r;
  logic signed [2*(LINE_W-CROSS_SHIFT)-1:0] cross_im_r;
  logic signed [CROSS_W-1:0] block_cross_r;
  logic late_r;  // strobe after the bit centre
  logic far;  // mid-bit sum above twice the strobe sum
  logic [BLOCK_W:0] far_level_r;
  logic [BLOCK_W-1:0] block_off_r;
  logic block_done_r;
  logic escape_judge_r;
  logic [BLOCK_W:0] on_level_r;
  logic [BLOCK_W-1:0] off_sum_r;
  logic jump_start;
  logic jump_end;
  logic [33:0] jump_left_r;  // 2^-30 input samples still to move
  logic signed [31:0] jump_r;

  function automatic logic [LINE_W-1:0] magnitude(input logic signed [LINE_W-1:0] value);
    return value[LINE_W-1] ? LINE_W'(-value) : LINE_W'(value);
  endfunction

  // Only the square-law loop can hang, and only while it runs.
  // A rewind needs a check as well. Its settle pass starts at a bit phase left by the jump of
  // the reader, and at 1 Mbps only about 100 bits of that pass follow the presence decision
  // point, far too few for the track loop to leave the half-bit point. So each pass is checked
  // once its replay hold has ended, whatever the loop and lock, and a jump there keeps the lock
  // level. A jump in the settle pass is carried into the start of the delivery pass, whose first
  // bits then need no jump. At 5 dB one block exceeds the ratio at a centred strobe in 1 to 4 %
  // of cases, so the replay jump needs two blocks in a row, and the check ends after them or at
  // the end of the settle pass.
  logic replay_check_r;
  logic replay_first_r;  // the first replay block was over the ratio
  logic replay_hold_r;
  logic settle_r;  // the latest C0 sample belongs to a settle pass
  logic pull_in_check;
  logic replay_judge;
  logic settle_end;
  logic over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      replay_hold_r <= 1'b0;
      settle_r      <= 1'b0;
    end else begin
      replay_hold_r <= i_replay_hold;
      if (i_c0_valid) begin
        settle_r <= i_c0.flags.settle;
      end
    end
  end

  assign replay_judge = escape_judge_r && replay_check_r && !pull_in_check;
  assign settle_end   = settle_r && i_c0_valid && !i_c0.flags.settle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_freeze || settle_end) begin
      replay_check_r <= 1'b0;
      replay_first_r <= 1'b0;
    end else if (replay_hold_r && !i_replay_hold) begin
      replay_check_r <= 1'b1;
      replay_first_r <= 1'b0;
    end else if (replay_judge) begin
      replay_check_r <= over && !replay_first_r;
      replay_first_r <= over && !replay_first_r;
    end
  end

  assign pull_in_check = !track_r && !lock_raw;
  assign escape_on = (pull_in_check || replay_check_r) && !i_freeze && !i_replay_hold &&
      jump_left_r == '0;
  assign escape_take = sq_valid && sq_strobe && escape_on && escape_fill_r == 2'd2;

  always_ff @(posedge i_clk) begin
    if (sq_valid) begin
      mid_re_r[0] <= sq_re;
      mid_im_r[0] <= sq_im;
      mid_re_r[1] <= mid_re_r[0];
      mid_im_r[1] <= mid_im_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !escape_on) begin
      escape_fill_r <= '0;
    end else if (sq_valid && escape_fill_r != 2'd2) begin
      escape_fill_r <= escape_fill_r + 2'd1;
    end
  end

  // Strobe and mid-bit samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !escape_on) begin
      escape_strobe_r <= 1'b0;
      parity_r        <= 1'b0;
    end else begin
      escape_strobe_r <= escape_take;
      if (escape_take) begin
        parity_r <= !parity_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (escape_take) begin
      sign_r   <= parity_r;
      on_re_r  <= sq_re;
      on_im_r  <= sq_im;
      off_re_r <= mid_re_r[1];
      off_im_r <= mid_im_r[1];
    end
  end

  // Coherent sums over eight bits
  function automatic logic signed [LINE_W-1:0] signed_add(
      input logic signed [LINE_W-1:0] sum, input logic signed [15:0] value, input logic negate);
    return negate ? sum - LINE_W'(value) : sum + LINE_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !escape_on || group_end_r) begin
      line_on_re_r  <= '0;
      line_on_im_r  <= '0;
      line_off_re_r <= '0;
      line_off_im_r <= '0;
    end else if (escape_strobe_r) begin
      line_on_re_r  <= signed_add(line_on_re_r, on_re_r, sign_r);
      line_on_im_r  <= signed_add(line_on_im_r, on_im_r, sign_r);
      line_off_re_r <= signed_add(line_off_re_r, off_re_r, sign_r);
      line_off_im_r <= signed_add(line_off_im_r, off_im_r, sign_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !escape_on) begin
      line_bits_r <= '0;
      group_end_r <= 1'b0;
      group_add_r <= 1'b0;
    end else begin
      group_end_r <= escape_strobe_r && line_bits_r == '1;
      group_add_r <= group_end_r;
      if (escape_strobe_r) begin
        line_bits_r <= line_bits_r + 1'b1;
      end
    end
  end

  logic signed [LINE_W-CROSS_SHIFT-1:0] on_re_top;
  logic signed [LINE_W-CROSS_SHIFT-1:0] on_im_top;
  logic signed [LINE_W-CROSS_SHIFT-1:0] off_re_top;
  logic signed [LINE_W-CROSS_SHIFT-1:0] off_im_top;

  assign on_re_top  = line_on_re_r[LINE_W-1:CROSS_SHIFT];
  assign on_im_top  = line_on_im_r[LINE_W-1:CROSS_SHIFT];
  assign off_re_top = line_off_re_r[LINE_W-1:CROSS_SHIFT];
  assign off_im_top = line_off_im_r[LINE_W-1:CROSS_SHIFT];

  always_ff @(posedge i_clk) begin
    if (group_end_r) begin
      group_on_r  <= MAG_W'(magnitude(line_on_re_r)) + MAG_W'(magnitude(line_on_im_r));
      group_off_r <= MAG_W'(magnitude(line_off_re_r)) + MAG_W'(magnitude(line_off_im_r));
      cross_re_r  <= on_re_top * off_re_top;
      cross_im_r  <= on_im_top * off_im_top;
    end
  end

  // Block sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !escape_on || block_done_r) begin
      block_on_r    <= '0;
      block_off_r   <= '0;
      block_cross_r <= '0;
      groups_r      <= '0;
      block_done_r  <= 1'b0;
    end else if (group_add_r) begin
      block_on_r    <= block_on_r + BLOCK_W'(group_on_r);
      block_off_r   <= block_off_r + BLOCK_W'(group_off_r);
      block_cross_r <= block_cross_r + CROSS_W'(cross_re_r) + CROSS_W'(cross_im_r);
      groups_r      <= groups_r + 1'b1;
      block_done_r  <= groups_r == '1;
    end
  end

  // Decision
  always_ff @(posedge i_clk) begin
    if (block_done_r) begin
      on_level_r  <= (BLOCK_W + 1)'(block_on_r) + (BLOCK_W + 1)'(block_on_r >> 2);
      far_level_r <= (BLOCK_W + 1)'(block_on_r) << 1;
      off_sum_r   <= block_off_r;
      late_r      <= block_cross_r > 0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !escape_on) begin
      escape_judge_r <= 1'b0;
    end else begin
      escape_judge_r <= block_done_r;
    end
  end

  assign over = (BLOCK_W + 1)'(off_sum_r) > on_level_r;
  assign far = (BLOCK_W + 1)'(off_sum_r) > far_level_r;
  assign jump_start = escape_judge_r && escape_on && over && (pull_in_check || replay_first_r);

  // Jump of 7/16 bit (7/4 ratio) above twice the strobe sum, else of 5/16 bit (5/4 ratio)
  logic jump_early_r;
  logic [33:0] ratio_quarter;

  assign ratio_quarter = 34'(ratio_r >> 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || track_start || i_freeze) begin
      jump_left_r  <= '0;
      jump_r       <= '0;
      jump_early_r <= 1'b0;
    end else if (jump_start) begin
      jump_left_r  <= far ? {1'b0, ratio_r, 1'b0} - ratio_quarter : 34'(ratio_r) + ratio_quarter;
      jump_r       <= '0;
      jump_early_r <= late_r;
    end else if (issue) begin
      if (jump_left_r > 34'(JUMP_STEP)) begin
        jump_left_r <= jump_left_r - 34'(JUMP_STEP);
        jump_r      <= jump_early_r ? -JUMP_STEP : JUMP_STEP;
      end else begin
        jump_left_r <= '0;
        jump_r      <= jump_early_r ? -32'(jump_left_r) : 32'(jump_left_r);
      end
    end
  end

  assign jump_end = issue && jump_left_r != '0 && jump_left_r <= 34'(JUMP_STEP);

  // LOOP GAINS
  bgm_timing_loop u_loop (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_issue   (issue),
      .i_strobe  (head.strobe),
      .i_track   (head.track),
      .i_hold    (head.hold),
      .i_err     (head.err),
      .i_jump    (jump_r),
      .i_ratio   (ratio_r[31-:16]),
      .i_kp_pull (kp_pull_r),
      .i_ki_pull (ki_pull_r),
      .i_kp_track(kp_track_r),
      .i_ki_track(ki_track_r),
      .o_step    (corr_step),
      .o_rate    (corr_rate),
      .o_rate_rel(corr_rate_rel)
  );

  // LOCK DETECTOR
  // The pull-in loop wanders by up to 0.2 bit at 5 dB, so a window mean inside the phase test
  // says little about the strobe at the end of the window. Its verdict only starts the handover.
  // In HOLD the detector keeps its level over samples without signal and starts a fresh window
  // after them.
  // Until the active-arm loop first holds lock, both the window that starts the handover and the
  // first window judged after it are half windows.
  logic lock_clear;
  logic lock_hold;
  logic acquired_r;  // timing lock reported since the track gear came

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_gear) begin
      acquired_r <= 1'b0;
    end else if (o_lock) begin
      acquired_r <= 1'b1;
    end
  end

  // Lock is not reported over samples without signal in HOLD, although the detector keeps its
  // level there, so that STATUS never shows timing lock on a lost signal.
  logic absent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_hold) begin
      absent_r <= 1'b0;
    end else if (sq_valid) begin
      absent_r <= !sq_present;
    end
  end

  // Overdriven samples enter the window as zeros. The AGC overshoot at an onset reaches past the
  // presence decision point, and its clipped squares would otherwise set the line phase of the
  // first window of a settle pass.
  logic signed [15:0] lock_re;
  logic signed [15:0] lock_im;
  logic [15:0] lock_mag;

  assign lock_re  = sq_bad ? '0 : sq_re;
  assign lock_im  = sq_bad ? '0 : sq_im;
  assign lock_mag = sq_bad ? '0 : sq_mag;

  assign lock_clear = i_clear || track_start || (jump_end && !track_r);
  assign lock_hold  = i_replay_hold || (i_hold && !sq_present);
  // The gear term keeps lock low from the first clock of IDLE, PRESENCE and ESTIMATE, one clock
  // before track_r falls.
  assign o_lock     = lock_raw && track_r && i_gear && !absent_r;

  bgm_timing_lock u_lock (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (lock_clear),
      .i_valid (sq_valid),
      .i_hold  (lock_hold),
      .i_short (!acquired_r),
      .i_strobe(sq_strobe),
      .i_re    (lock_re),
      .i_im    (lock_im),
      .i_mag   (lock_mag),
      .i_cfg   (lock_cfg_r),
      .o_lock  (lock_raw)
  );

`ifndef SYNTHESIS
  a_take_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_take <= i_rd_count);

  a_loop_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) issue |-> !fifo_empty)
  else $error("timing loop has more than TIM_LOOP_DELAY samples in flight");

  a_lock_track_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_gear |-> !o_lock)
  else $error("timing lock outside the track detector");

  a_fresh_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_start |=> !o_lock)
  else $error("timing lock kept over the handover");

  a_jump_pull_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jump_start |-> pull_in_check || replay_first_r)
  else $error("half-bit jump outside the pull-in and replay checks");

  a_jump_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_r <= JUMP_STEP && jump_r >= -JUMP_STEP);

  a_hold_coast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ted_valid && i_hold && !ted_present |=> !push_data.strobe)
  else $error("timing loop moved on a sample without signal in HOLD");

  a_hold_only_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> i_freeze);

  a_epoch_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch |=> !o_epoch || $past(
      epoch_take
  ));
`endif

endmodule
