// Unit bench for bgm_timing: Farrow accuracy, intake and stalls, detectors, closed loop and rewind.
module tb_timing;
  import bgm_pkg::*;

  localparam int MAX_IN = 40000;
  localparam int WATCHDOG = 600000;
  localparam real FRAC = 1073741824.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  bgm_rcfg_t rcfg;
  logic cfg_load = 1'b0;
  logic [1:0] rd_count;
  bgm_ring_smp_t rd_smp0;
  bgm_ring_smp_t rd_smp1;
  logic [1:0] rd_take;
  logic far_valid;
  bgm_bb_smp_t far_smp;
  logic c0_valid;
  bgm_bb_smp_t c0_smp;
  logic gear = 1'b0;
  logic freeze = 1'b0;
  logic hold = 1'b0;
  logic rate_reset = 1'b0;
  logic replay_hold;
  logic lock;
  logic [31:0] rate;
  logic epoch;

  always #1 clk = ~clk;

  bgm_timing dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_rcfg      (rcfg),
      .i_cfg_load  (cfg_load),
      .i_rd_count  (rd_count),
      .i_rd_smp0   (rd_smp0),
      .i_rd_smp1   (rd_smp1),
      .o_rd_take   (rd_take),
      .o_valid     (far_valid),
      .o_smp       (far_smp),
      .i_c0_valid  (c0_valid),
      .i_c0        (c0_smp),
      .i_gear      (gear),
      .i_freeze    (freeze),
      .i_hold      (hold),
      .i_replay_hold(replay_hold),
      .i_rate_reset(rate_reset),
      .i_rate_load (1'b0),
      .i_rate      ('0),
      .o_lock      (lock),
      .o_rate      (rate),
      .o_epoch     (epoch)
  );

  // STIMULUS MEMORY AND RING MODEL
  int in_i[MAX_IN];
  int in_q[MAX_IN];
  int in_count;
  int order[MAX_IN * 2];  // sample index of each ring read, replays included
  logic [MAX_IN*2-1:0] order_settle;
  logic [MAX_IN*2-1:0] order_rewind;
  logic [MAX_IN*2-1:0] order_epoch;
  logic [MAX_IN*2-1:0] order_gap;
  int order_len;
  localparam int ONSET_LEAD = 100;
  int hold_lo[2] = '{-1, -1};  // ring reads in [hold_lo, hold_hi) are under the replay hold
  int hold_hi[2] = '{-1, -1};
  int ovr_lo = -1;  // input samples in [ovr_lo, ovr_hi) carry ovr
  int ovr_hi = -1;
  int loud_lo = -1;  // input samples in [loud_lo, loud_hi) are loud_gain / 2 times louder
  int loud_hi = -1;
  int loud_gain = 5;
  int absent_lo = -1;  // input samples in [absent_lo, absent_hi) are flagged without signal
  int absent_hi = -1;
  int blank_lo = -1;  // input samples in [blank_lo, blank_hi) are zeros
  int blank_hi = -1;
  int rd_pos;  // next entry of order to present
  int written;  // live mode: entries of order released so far
  int mode;  // 0 all available, 1 one per clock, 2 fixed pattern of gaps
  int taken_hist[6];
  int cycle = 0;

  // The AGC output saturates at the ring width
  function automatic int ring_limit(int value);
    if (value > 2 ** (RING_W - 1) - 1) return 2 ** (RING_W - 1) - 1;
    if (value < -(2 ** (RING_W - 1))) return -(2 ** (RING_W - 1));
    return value;
  endfunction

  function automatic bgm_ring_smp_t ring_entry(int k);
    bgm_ring_smp_t s;
    s   = '0;
    s.i = RING_W'(in_i[order[k]]);
    s.q = RING_W'(in_q[order[k]]);
    if (order[k] >= loud_lo && order[k] < loud_hi) begin
      s.i = RING_W'(ring_limit(loud_gain * in_i[order[k]] / 2));
      s.q = RING_W'(ring_limit(loud_gain * in_q[order[k]] / 2));
    end
    // Reads under the replay hold come before the onset, so the loop cannot settle on them. The
    // onset lies ONSET_LEAD reads before the end of the hold, as the presence decision point
    // follows the onset.
    if (order[k] >= blank_lo && order[k] < blank_hi) begin
      s.i = '0;
      s.q = '0;
    end
    if ((k >= hold_lo[0] && k < hold_hi[0] - ONSET_LEAD) ||
        (k >= hold_lo[1] && k < hold_hi[1] - ONSET_LEAD)) begin
      s.i = '0;
      s.q = '0;
    end
    s.flags.settle = order_settle[k];
    s.flags.rewind = order_rewind[k];
    s.flags.epoch = order_epoch[k];
    s.flags.gap = order_gap[k];
    s.flags.dlv = 1'b1;
    s.flags.ovr = order[k] >= ovr_lo && order[k] < ovr_hi;
    s.flags.present = !(order[k] >= absent_lo && order[k] < absent_hi);
    return s;
  endfunction

  int avail;
  always_comb begin
    avail = ((mode == 1) ? written : order_len) - rd_pos;
    if (avail > 2) avail = 2;
    if (avail < 0) avail = 0;
    rd_count = 2'(avail);
    if (mode == 2 && (cycle % 7 == 3 || cycle % 11 == 5)) rd_count = (avail > 0) ? 2'd1 : 2'd0;
    if (mode == 2 && cycle % 13 == 0) rd_count = 2'd0;
    rd_smp0 = (rd_pos < order_len) ? ring_entry(rd_pos) : '0;
    rd_smp1 = (rd_pos + 1 < order_len) ? ring_entry(rd_pos + 1) : '0;
  end

  assign replay_hold = (rd_pos >= hold_lo[0] && rd_pos < hold_hi[0]) ||
      (rd_pos >= hold_lo[1] && rd_pos < hold_hi[1]);

  // Ring read and position probe share one block so that both see the values before the edge.
  int out_count;
  int issue_count;
  int out_epoch;
  int out_gap;
  int first_delivery_gap;  // gap on the first output of the delivery pass, -1 before it
  int epoch_pulses;
  int stall_with_output;
  int max_backlog;
  int since_strobe;
  int seen_lead;
  logic track_positions = 1'b0;
  real bit_t0;
  real bit_sps;
  real strobe_err[$];
  int strobe_src[$];
  int arm_phase = 0;  // bit instant j carries an I-arm bit when j + arm_phase is even
  logic arm_q[$];  // arm of each issued strobe, until it leaves the Farrow

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && !clear) begin
      if (rd_take > rd_count) $fatal(1, "took %0d with %0d presented", rd_take, rd_count);
      if (dut.u_farrow.u_control.restart && dut.u_farrow.u_control.pass2) seen_lead = int'(dut.u_farrow.u_control.lead);
      if (dut.u_farrow.u_control.issue) begin
        issue_count++;
        if (rd_take == 2'd0) stall_with_output++;
        if (dut.u_farrow.u_control.out_flags.strobe) begin
          real pos, err;
          int j;
          pos = real'(taken_hist[2+int'(rd_take)]) + real'(dut.u_farrow.u_control.mu_r) / FRAC;
          err = pos - bit_t0;
          j   = int'($floor(err / bit_sps + 0.5));
          arm_q.push_back(((j + arm_phase) % 2 + 2) % 2 == 0);
          if (track_positions) begin
            err = err - bit_sps * $floor(err / bit_sps + 0.5);
            strobe_err.push_back(err / bit_sps);
            strobe_src.push_back(rd_pos);
          end
        end
      end
      for (int k = 0; k < int'(rd_take); k++) begin
        for (int h = 0; h < 5; h++) taken_hist[h] = taken_hist[h+1];
        taken_hist[5] = order[rd_pos+k];
      end
      rd_pos = rd_pos + int'(rd_take);
      if (mode == 1) begin
        if (written < order_len) written = written + 1;
        if (written - rd_pos > max_backlog) max_backlog = written - rd_pos;
      end
      if (epoch) epoch_pulses++;
      if (far_valid) begin
        if (far_smp.flags.strobe) begin
          if (since_strobe < 4) $fatal(1, "strobes %0d outputs apart", since_strobe);
          since_strobe = 1;
        end else begin
          since_strobe++;
        end
        out_count++;
        if (far_smp.flags.epoch) out_epoch++;
        if (far_smp.flags.gap) out_gap++;
        if (far_smp.flags.rewind && !far_smp.flags.settle) first_delivery_gap = int'(far_smp.flags.gap);
      end
    end
  end

  // C0 FILTER MODEL
  function automatic logic signed [BB_W-1:0] sat_bb(longint value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return BB_W'(value);
  endfunction

  int taps[C0_TAPS];
  int c0_shift = 14;  // Q1.14 unit-gain taps, or 15 for the carrier's table
  logic derotate = 1'b0;  // the carrier is locked: remove its phase, mark the active arm
  int rot_cos = 16384;
  int rot_sin = 0;
  longint c0_round = 0;
  bgm_bb_smp_t line[C0_TAPS];
  logic [2:0] c0_pipe_valid;
  bgm_bb_smp_t c0_pipe[3];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int k = 0; k < C0_TAPS; k++) line[k] = '0;
      c0_pipe_valid <= '0;
    end else begin
      bgm_bb_smp_t y;
      longint acc_i, acc_q;
      y = '0;
      if (far_valid) begin
        bgm_bb_smp_t x;
        x = far_smp;
        if (far_smp.flags.strobe) begin
          if (arm_q.size() == 0) $fatal(1, "strobe left the Farrow without an issue");
          x.flags.arm = arm_q.pop_front();
        end
        if (derotate) begin
          x.i = sat_bb((longint'(far_smp.i) * rot_cos + longint'(far_smp.q) * rot_sin + 8192) >>> 14);
          x.q = sat_bb((longint'(far_smp.q) * rot_cos - longint'(far_smp.i) * rot_sin + 8192) >>> 14);
        end else begin
          x.flags.arm = 1'b0;
        end
        for (int k = C0_TAPS - 1; k > 0; k--) line[k] = line[k-1];
        line[0] = x;
        acc_i   = 0;
        acc_q   = 0;
        for (int k = 0; k < C0_TAPS; k++) begin
          acc_i += longint'(taps[k]) * longint'(line[k].i);
          acc_q += longint'(taps[k]) * longint'(line[k].q);
        end
        y.i = sat_bb((acc_i + c0_round) >>> c0_shift);
        y.q = sat_bb((acc_q + c0_round) >>> c0_shift);
        y.flags = line[C0_TAPS/2].flags;
      end
      c0_pipe_valid <= {c0_pipe_valid[1:0], far_valid};
      c0_pipe[0] <= y;
      c0_pipe[1] <= c0_pipe[0];
      c0_pipe[2] <= c0_pipe[1];
    end
  end

  assign c0_valid = c0_pipe_valid[2];
  assign c0_smp   = c0_pipe[2];

  // CORRECTION REFERENCE
  // The correction applied at output J must be the one of the gains formula on the detector entry
  // pushed J - TIM_LOOP_DELAY entries earlier, whatever the spacing of the outputs. The bench forms
  // it when the entry leaves the FIFO, with the gains then held, and compares it four outputs later.
  localparam int GAIN_STAGES = 4;
  typedef struct {
    longint step;
    longint rate;
  } corr_ref_t;
  typedef logic [18:0] entry_bits_t;  // strobe, track, hold, error
  entry_bits_t entry_q[$];
  corr_ref_t expect_q[$];
  longint jump_used = 0;  // escape step taken by the loop at the last output
  int jumps = 0;
  int jumps_before;
  real settle_start;  // strobe error at the start of the last settle pass
  logic lock_settle;  // lock level at the end of the last settle pass
  int jumps_near_centre = 0;
  int pops;
  int corr_checked;
  int corr_nonzero;

  function automatic longint scaled(longint err, bgm_gain_t gain, logic [15:0] ratio);
    return ((err * longint'(gain.mant) * longint'(ratio)) <<< 2) >>> gain.shift;
  endfunction

  function automatic longint limit(longint value, longint bound);
    if (value > bound) return bound;
    if (value < -bound) return -bound;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_q.delete();
      expect_q.delete();
      for (int k = 0; k < GAIN_STAGES; k++) expect_q.push_back('{0, 0});
      pops = 0;
      jump_used = 0;
    end else begin
      if (dut.issue) begin
        corr_ref_t got, want;
        want = expect_q.pop_front();
        // The escape step is a loop input, added before the limit
        want.step = limit(jump_used + want.step, 64'sd1 <<< 29);
        if (dut.corr_step != 32'(want.step) || dut.corr_rate != 32'(want.rate))
          $fatal(1, "output %0d: correction %0d %0d, reference %0d %0d", pops, dut.corr_step,
                 dut.corr_rate, want.step, want.rate);
        corr_checked++;
        if (want.step != 0) corr_nonzero++;
        got = '{0, 0};
        if (pops >= TIM_LOOP_DELAY - GAIN_STAGES) begin
          logic strobe, track, hold;
          logic signed [15:0] err;
          if (entry_q.size() == 0) $fatal(1, "output %0d: no detector entry in flight", pops);
          {strobe, track, hold, err} = entry_q.pop_front();
          if (strobe) begin
            got.step = -scaled(err, track ? dut.kp_track_r : dut.kp_pull_r, dut.ratio_r[31-:16]);
            if (!hold)
              got.rate = limit(-scaled(err, track ? dut.ki_track_r : dut.ki_pull_r, dut.ratio_r[31-:16]),
                               64'sh7fff_ffff);
          end
        end
        expect_q.push_back(got);
        pops++;
        jump_used = longint'(dut.jump_r);
      end
      if (dut.push) entry_q.push_back(dut.push_data);
    end
  end

  // HANG-UP ESCAPE
  // A jump must never start from a strobe that the bench measures near the bit centre, and must
  // leave it within 0.15 bit of the centre. A jump of the right length in the wrong direction
  // fails the second rule on the replay case that starts 0.36 bit early.
  localparam int JUMP_SETTLE = 12;  // strobes from a jump start to its judgement
  int jump_from = -1;
  real jump_before;
  int settle_jumps = 0;

  always @(posedge clk) begin
    if (rst_n && !clear && dut.jump_start) begin
      jumps++;
      if (dut.settle_r) settle_jumps++;
      if (track_positions && strobe_err.size() > 0) begin
        jump_from   = strobe_err.size();
        jump_before = strobe_err[$];
        if (fabs(strobe_err[$]) < 0.2) begin
          jumps_near_centre++;
          $display("escape jump with the strobe %.3f bit from the centre", strobe_err[$]);
        end
      end
    end
    if (jump_from >= 0 && strobe_err.size() > jump_from + JUMP_SETTLE) begin
      $display("escape jump: strobe %.3f bit before, %.3f bit after", jump_before,
               strobe_err[jump_from+JUMP_SETTLE]);
      if (fabs(strobe_err[jump_from+JUMP_SETTLE]) >= 0.15)
        $fatal(1, "escape jump left the strobe away from the centre");
      jump_from = -1;
    end
  end

  // HOLD MONITOR
  // While check_coast is set every output must move by the rate alone, and timing lock must keep
  // its level. While check_run is set the loop must make corrections.
  logic check_coast = 1'b0;
  logic check_run = 1'b0;
  logic lock_at_coast;
  logic lock_before_absent;
  int coast_issues;
  int coast_moves;
  int coast_lock_changes;
  int run_issues;
  int run_moves;
  real coast_pos[$];
  logic [31:0] coast_rate[$];

  always @(posedge clk) begin
    if (rst_n && !clear && dut.issue) begin
      if (check_coast) begin
        coast_issues++;
        if (dut.corr_step != 0 || dut.corr_rate != 0) coast_moves++;
        if (dut.u_farrow.u_control.out_flags.strobe) begin
          coast_pos.push_back(real'(taken_hist[2+int'(rd_take)]) +
                              real'(dut.u_farrow.u_control.mu_r) / FRAC);
          coast_rate.push_back(rate);
        end
      end
      if (check_run) begin
        run_issues++;
        if (dut.corr_step != 0) run_moves++;
      end
    end
    if (rst_n && !clear && check_coast && lock != lock_at_coast) coast_lock_changes++;
  end

  // OUTPUT CAPTURE
  int cap_i[$];
  int cap_q[$];
  always @(posedge clk) begin
    if (rst_n && !clear && far_valid) begin
      cap_i.push_back(int'(far_smp.i));
      cap_q.push_back(int'(far_smp.q));
    end
  end

  // HELPERS
  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic read_samples(string name, output int count);
    int fd, a, b;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    count = 0;
    while ($fscanf(
        fd, "%d %d", a, b
    ) == 2) begin
      in_i[count] = a;
      in_q[count] = b;
      count++;
    end
    $fclose(fd);
  endtask

  task automatic linear_order(int n);
    for (int k = 0; k < n; k++) begin
      order[k] = k;
      order_settle[k] = 1'b0;
      order_rewind[k] = 1'b0;
      order_epoch[k] = 1'b0;
      order_gap[k] = 1'b0;
    end
    order_len = n;
  endtask

  task automatic restart_ring();
    rd_pos = 0;
    written = 0;
    max_backlog = 0;
    for (int h = 0; h < 6; h++) taken_hist[h] = 0;
    cap_i.delete();
    cap_q.delete();
    arm_q.delete();
    issue_count = 0;
    out_count = 0;
    out_epoch = 0;
    out_gap = 0;
    first_delivery_gap = -1;
    epoch_pulses = 0;
    stall_with_output = 0;
    since_strobe = 4;
  endtask

  task automatic pulse_reset(bit use_clear);
    @(negedge clk);
    if (use_clear) clear = 1'b1;
    else rst_n = 1'b0;
    repeat (3) @(negedge clk);
    restart_ring();
    clear = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic set_gains(int kp_m, int kp_s, int ki_m, int ki_s);
    rcfg.tim_kp_pull  = '{mant: 8'(kp_m), shift: 5'(kp_s)};
    rcfg.tim_ki_pull  = '{mant: 8'(ki_m), shift: 5'(ki_s)};
    rcfg.tim_kp_track = rcfg.tim_kp_pull;
    rcfg.tim_ki_track = rcfg.tim_ki_pull;
  endtask

  task automatic load_taps(string name, int shift);
    int tf, v, k;
    tf = $fopen(name, "r");
    if (tf == 0) $fatal(1, "cannot open %s", name);
    k = 0;
    while ($fscanf(
        tf, "%d", v
    ) == 1) begin
      taps[k] = v;
      k++;
    end
    $fclose(tf);
    c0_shift = shift;
    c0_round = (shift == 15) ? 64'sd16384 : 64'sd0;
  endtask

  // FARROW ACCURACY AND INTAKE
  task automatic farrow_case(int fd, int use_mode, bit use_clear, bit with_epoch);
    longint fixed;
    int n, got, window_start, window_issues;
    real exp_i, exp_q, worst;
    void'($fscanf(fd, "%d %d", fixed, n));
    rcfg.farrow_ratio = 32'(fixed);
    set_gains(0, 0, 0, 0);
    // Open loop: the freeze also keeps the hang-up escape from moving the instants
    freeze = 1'b1;
    mode = use_mode;
    linear_order(in_count);
    if (with_epoch) order_epoch[100] = 1'b1;
    if (use_clear) begin
      // clear keeps the configuration, so load it explicitly first
      @(negedge clk);
      cfg_load = 1'b1;
      @(negedge clk);
      cfg_load = 1'b0;
    end
    pulse_reset(use_clear);
    wait (issue_count >= 400);
    window_start  = cycle;
    window_issues = issue_count;
    repeat (1500) @(posedge clk);
    window_issues = issue_count - window_issues;
    wait (cap_i.size() >= n || cycle > WATCHDOG);
    worst = 0.0;
    for (int k = 0; k < n; k++) begin
      void'($fscanf(fd, "%f %f", exp_i, exp_q));
      if (fabs(real'(cap_i[k]) - exp_i) > worst) worst = fabs(real'(cap_i[k]) - exp_i);
      if (fabs(real'(cap_q[k]) - exp_q) > worst) worst = fabs(real'(cap_q[k]) - exp_q);
      if (fabs(real'(cap_i[k]) - exp_i) > 3.0 || fabs(real'(cap_q[k]) - exp_q) > 3.0)
        $fatal(
            1,
            "ratio %0d output %0d: got %0d %0d expected %.2f %.2f",
            fixed,
            k,
            cap_i[k],
            cap_q[k],
            exp_i,
            exp_q
        );
    end
    $display(
        "ratio %.4f mode %0d: %0d outputs, worst error %.2f LSB, %0d outputs in 1500 clocks, backlog %0d, stalls %0d",
        real'(fixed) / FRAC, use_mode, n, worst, window_issues, max_backlog, stall_with_output);
    got = window_issues;
    if ((use_mode == 0 || use_mode == 1) && got < 1499)
      $fatal(1, "output rate fell below one per clock (%0d in 1500)", got);
    if (use_mode == 1 && max_backlog > 4) $fatal(1, "ring backlog grew to %0d", max_backlog);
    if (fixed < 2 ** 30 && stall_with_output == 0) $fatal(1, "no read stall seen below ratio 1");
    if (with_epoch && (epoch_pulses != 1 || out_epoch != 1))
      $fatal(1, "epoch: %0d pulses, %0d flagged outputs", epoch_pulses, out_epoch);
    freeze = 1'b0;
  endtask

  // CLOSED LOOP AND REWIND
  // With hold set, both passes start under the replay hold for that many ring reads, as before
  // the presence decision point, and the delivery pass is checked from CHECK_AFTER_HOLD reads
  // after the hold, which leaves room for two check blocks and a half-bit jump. The replay cases
  // run the track loop at the bandwidth of the receiver.
  localparam int CHECK_AFTER_HOLD = 1000;
  localparam int REPLAY_MARKS[4] = '{9002, 9004, 9005, 9008};

  localparam int LOUD_AFTER_HOLD = 170;  // overshoot reads after the hold, about 37 bits

  // Delivery strobes from 1000 to 1200 reads after the hold of a long settle pass
  task automatic long_settle_check(string name, int settle);
    real sum;
    int count;
    sum   = 0.0;
    count = 0;
    foreach (strobe_err[k]) begin
      if (strobe_src[k] >= 16000 + settle + 1000 && strobe_src[k] < 16000 + settle + 1200) begin
        sum += fabs(strobe_err[k]);
        count++;
      end
    end
    $display("%s: %0d escape jumps in it, delivery strobes %.3f bit off on average after the hold",
             name, settle_jumps, sum / count);
    if (settle_jumps != 1) $fatal(1, "no escape jump in the %s", name);
    if (sum / count > 0.1) $fatal(1, "delivery pass starts off centre after the %s", name);
  endtask

  // Samples and settings of a closed-loop case, with the pull-in gains loaded. The track gains
  // go back to the caller, which loads them at its own time.
  task automatic read_loop_case(string stem, output int n, output int kpt_m, output int kpt_s,
                                output int kit_m, output int kit_s);
    int fd, fixed, kp_m, kp_s, ki_m, ki_s;
    read_samples({stem, "_in.txt"}, in_count);
    fd = $fopen({stem, "_cfg.txt"}, "r");
    void'($fscanf(fd, "%d %d %d %d %d %d", fixed, kp_m, kp_s, ki_m, ki_s, n));
    void'($fscanf(fd, "%f %f", bit_t0, bit_sps));
    void'($fscanf(fd, "%d %d %d %d %d %d %d", kpt_m, kpt_s, kit_m, kit_s, arm_phase, rot_cos, rot_sin));
    $fclose(fd);
    derotate = 1'b0;
    rcfg.farrow_ratio = 32'(fixed);
    set_gains(kp_m, kp_s, ki_m, ki_s);
  endtask

  task automatic loop_case(string stem, int mark, int settle, bit with_ovr = 1'b0, int hold = 0);
    int n, part_a, p2_start;
    int kpt_m, kpt_s, kit_m, kit_s, switch_at;
    real mean_before, mean_after;
    logic [31:0] rate_switch;
    real sum, sum2, rate_true, rate_err, rate_p1_start, rate_p1_end;
    int count, p2_checked;
    real p1_first;
    bit p1_seen = 1'b0;
    real p2_sum = 0.0;
    logic lock_a;
    logic [31:0] rate_hold;
    logic [31:0] rate_handover;
    logic [31:0] rate_ovr;
    read_loop_case(stem, n, kpt_m, kpt_s, kit_m, kit_s);
    gear = 1'b0;
    strobe_err.delete();
    strobe_src.delete();
    rcfg.tim_lock = '{on: 8'd192, off: 8'd128, window: 4'd8};

    part_a = 16000;
    linear_order(part_a);
    for (int k = 0; k < settle; k++) begin
      order[part_a+k] = mark + k;
      order_settle[part_a+k] = 1'b1;
      order_rewind[part_a+k] = (k == 0);
      order_epoch[part_a+k] = 1'b0;
      order_gap[part_a+k] = 1'b0;
    end
    p2_start = part_a + settle;
    for (int k = 0; mark + k < n; k++) begin
      order[p2_start+k] = mark + k;
      order_settle[p2_start+k] = 1'b0;
      order_rewind[p2_start+k] = (k == 0);
      order_epoch[p2_start+k] = 1'b0;
      order_gap[p2_start+k] = (k == 0);
    end
    order_len = p2_start + n - mark;
    if (hold > 0) begin
      hold_lo = '{part_a, p2_start};
      hold_hi = '{part_a + hold, p2_start + hold};
    end

    mode = 2;
    pulse_reset(1'b0);
    track_positions = 1'b1;
    // The carrier locks here: from now on the C0 input is derotated and carries the arm flags
    wait (rd_pos >= 3000);
    derotate = 1'b1;

    // Switch to the active-arm detector and its gains once the loop has settled
    wait (rd_pos >= 6000);
    rcfg.tim_kp_track = '{mant: 8'(kpt_m), shift: 5'(kpt_s)};
    rcfg.tim_ki_track = '{mant: 8'(kit_m), shift: 5'(kit_s)};
    @(negedge clk);
    cfg_load = 1'b1;
    @(negedge clk);
    cfg_load = 1'b0;
    rate_switch = rate;
    switch_at = strobe_err.size();
    gear = 1'b1;

    // The change of detector restarts the integrator at the nominal rate once the first
    // active-arm entry has passed the loop delay, and must not move the fraction. The track loop
    // then learns the 200 ppm again, which moves the strobe by up to about 0.03 bit.
    wait (strobe_err.size() >= switch_at + 24);
    rate_handover = rate;
    wait (strobe_err.size() >= switch_at + 400);
    mean_before = 0.0;
    mean_after  = 0.0;
    for (int k = 0; k < 300; k++) begin
      mean_before += strobe_err[switch_at-300+k] / 300.0;
      mean_after  += strobe_err[switch_at+100+k] / 300.0;
    end
    $display(
        "detector switch: mean strobe error %.4f bit before, %.4f bit after, rate %.2e from nominal before and %.2e after the handover",
        mean_before, mean_after,
        real'($signed(rate_switch - rcfg.farrow_ratio)) / real'(rcfg.farrow_ratio),
        real'($signed(rate_handover - rcfg.farrow_ratio)) / real'(rcfg.farrow_ratio));
    if (fabs(mean_after - mean_before) > 0.05)
      $fatal(1, "strobe moved by %.4f bit at the detector switch", mean_after - mean_before);
    if (fabs(real'($signed(rate_switch - rcfg.farrow_ratio)) / real'(rcfg.farrow_ratio)) < 1e-4)
      $fatal(1, "pull-in loop did not learn the rate offset before the switch");
    if (fabs(real'($signed(rate_handover - rcfg.farrow_ratio)) / real'(rcfg.farrow_ratio)) > 5e-5)
      $fatal(1, "integrator not restarted at the handover to the track detector");

    // Hold the integrator for a while
    freeze = 1'b1;
    repeat (200) @(posedge clk);
    rate_hold = rate;
    repeat (1500) @(posedge clk);
    if (rate != rate_hold) $fatal(1, "rate moved while the integrator was held");
    freeze = 1'b0;

    // Clipped samples must not move the loop
    if (with_ovr) begin
      ovr_lo = 12000;
      ovr_hi = 13000;
      wait (rd_pos >= 12200);
      rate_ovr = rate;
      wait (rd_pos >= 12950);
      if (rate != rate_ovr) $fatal(1, "rate moved on samples flagged ovr");
      $display("rate held over %0d samples flagged ovr", 750);
      ovr_lo  = -1;
      ovr_hi  = -1;
      loud_lo = 13500;
      loud_hi = 14000;
      wait (rd_pos >= 13400);
      rate_ovr = rate;
      wait (rd_pos >= 14200);
      $display("rate moved by %0d LSB over a stretch at 2.5 times the level",
               $signed(rate - rate_ovr));
      if ($signed(rate - rate_ovr) > 2 ** 18 || $signed(rate - rate_ovr) < -(2 ** 18))
        $fatal(1, "rate kicked by a stretch at 2.5 times the level");
      loud_lo = -1;
      loud_hi = -1;
    end

    wait (rd_pos >= part_a - 4);
    lock_a = lock;
    rate_true = bit_sps / 4.0;
    rate_err = real'(rate) / FRAC - rate_true;
    wait (rd_pos >= part_a + 600);
    rate_p1_start = real'(rate) / FRAC;
    wait (rd_pos >= p2_start - 4);
    rate_p1_end = real'(rate) / FRAC;
    lock_settle = lock;
    wait (rd_pos >= order_len - 8);
    repeat (50) @(posedge clk);
    track_positions = 1'b0;
    ovr_lo = -1;
    ovr_hi = -1;

    // A rate reset puts the integrator back to zero
    @(negedge clk);
    rate_reset = 1'b1;
    @(negedge clk);
    rate_reset = 1'b0;
    @(negedge clk);
    if (rate != rcfg.farrow_ratio)
      $fatal(1, "rate %0h mean_after a rate reset, ratio %0h", rate, rcfg.farrow_ratio);

    sum = 0.0;
    sum2 = 0.0;
    count = 0;
    p2_checked = 0;
    foreach (strobe_err[k]) begin
      if (strobe_src[k] > 8000 && strobe_src[k] < part_a) begin
        sum += strobe_err[k];
        sum2 += strobe_err[k] * strobe_err[k];
        count++;
      end
      if (strobe_src[k] > part_a && !p1_seen) begin
        p1_first = strobe_err[k];
        p1_seen  = 1'b1;
      end
      if (strobe_src[k] > p2_start + 8 + (hold > 0 ? hold + CHECK_AFTER_HOLD : 0) &&
          p2_checked < 40) begin
        if (fabs(strobe_err[k]) > (hold > 0 ? 0.25 : 0.15))
          $fatal(1, "delivery pass strobe %0d off by %.3f bit", p2_checked, strobe_err[k]);
        p2_sum += strobe_err[k];
        p2_checked++;
      end
    end
    $display("%s: mean %.4f bit, rms %.4f bit over %0d strobes, rate error %.2e, lock %0b", stem,
             sum / count, $sqrt(sum2 / count), count, rate_err / rate_true, lock_a);
    $display("rewind from %0d, counter lead %0d", mark, seen_lead);
    $display(
        "rewind: settle pass starts %.3f bit off, rate change %.2e, %0d delivery strobes average %.3f bit",
        p1_first, rate_p1_end - rate_p1_start, p2_checked, p2_sum / p2_checked);
    $display("gap on the first delivery pass sample: %0d outputs flagged, first of the pass %0d",
             out_gap, first_delivery_gap);
    if (first_delivery_gap != 1) $fatal(1, "gap of the delivery pass lost at the Farrow restart");
    // After a replay jump the slow track loop still has up to 0.15 bit to remove.
    if (fabs(p2_sum / p2_checked) > (hold > 0 ? 0.15 : 0.06))
      $fatal(1, "timing not carried into the delivery pass");
    settle_start = p1_first;
    if (fabs(sum / count) > 0.04) $fatal(1, "timing offset %.4f bit", sum / count);
    if ($sqrt(sum2 / count) > 0.06) $fatal(1, "timing jitter %.4f bit", $sqrt(sum2 / count));
    if (fabs(rate_err / rate_true) > 3e-4) $fatal(1, "rate error %.2e", rate_err / rate_true);
    if (!lock_a) $fatal(1, "timing lock not declared");
    if (rate_p1_end != rate_p1_start) $fatal(1, "integrator moved during the settle pass");
    if (p2_checked < 40) $fatal(1, "too few delivery strobes");
    hold_lo = '{-1, -1};
    hold_hi = '{-1, -1};
  endtask

  // HOLD AND RATE CHANGE
  // The track loop settles, then HOLD is entered. With signal present the loop must keep running.
  // Over a stretch flagged without signal, first with the signal still there and then blanked for
  // more than three lock windows, the Farrow must coast on its rate and lock must keep its level.
  // After the stretch the loop runs again and the strobe must still be near the bit centre. Last,
  // with the integrator held, an epoch loads a ratio 1.25 times larger, and the rate must keep its
  // offset relative to the ratio.
  localparam int HOLD_FROM = 9000;
  localparam int ABSENT_FROM = 11000;
  localparam int BLANK_FROM = 11500;
  localparam int ABSENT_TO = 16000;
  localparam int HOLD_TO = 18500;
  localparam int EPOCH_AT = 20000;
  localparam int COAST_LAG = 150;  // reads from a sample to the correction that it makes

  task automatic hold_case(string stem);
    int n, kpt_m, kpt_s, kit_m, kit_s, strobes_before;
    logic [31:0] rate_run, rate_before, ratio_old, ratio_new;
    real rel_before, rel_after, mean_after, worst_spacing;
    int count;
    read_loop_case(stem, n, kpt_m, kpt_s, kit_m, kit_s);
    rcfg.tim_kp_track = '{mant: 8'(kpt_m), shift: 5'(kpt_s)};
    rcfg.tim_ki_track = '{mant: 8'(kit_m), shift: 5'(kit_s)};
    rcfg.tim_lock = '{on: 8'd192, off: 8'd128, window: 4'd8};
    gear = 1'b0;
    strobe_err.delete();
    strobe_src.delete();
    linear_order(n);
    absent_lo = ABSENT_FROM;
    absent_hi = ABSENT_TO;
    blank_lo = BLANK_FROM;
    blank_hi = ABSENT_TO;
    order_epoch[EPOCH_AT] = 1'b1;
    mode = 2;
    @(negedge clk);
    cfg_load = 1'b1;
    @(negedge clk);
    cfg_load = 1'b0;
    pulse_reset(1'b0);
    track_positions = 1'b1;
    wait (rd_pos >= 3000);
    derotate = 1'b1;
    wait (rd_pos >= 6000);
    gear = 1'b1;

    // HOLD with signal present
    wait (rd_pos >= HOLD_FROM);
    if (!lock) $fatal(1, "hold: timing lock not set before HOLD");
    @(negedge clk);
    freeze = 1'b1;
    hold   = 1'b1;
    wait (rd_pos >= HOLD_FROM + 300);
    rate_run  = rate;
    run_issues = 0;
    run_moves = 0;
    check_run = 1'b1;
    wait (rd_pos >= ABSENT_FROM - 100);
    check_run = 1'b0;
    lock_before_absent = lock;
    if (!lock_before_absent) $fatal(1, "hold: no timing lock before the samples without signal");
    $display("hold: %0d of %0d outputs corrected with signal present, rate moved by %0d LSB",
             run_moves, run_issues, $signed(rate - rate_run));
    if (run_moves < 100) $fatal(1, "hold: loop stopped with signal present");
    if (rate == rate_run) $fatal(1, "hold: integrator stopped with signal present");

    // HOLD without signal
    wait (rd_pos >= ABSENT_FROM + COAST_LAG);
    coast_issues = 0;
    coast_moves = 0;
    coast_lock_changes = 0;
    coast_pos.delete();
    coast_rate.delete();
    lock_at_coast = lock;
    check_coast = 1'b1;
    wait (rd_pos >= ABSENT_TO - 50);
    check_coast = 1'b0;
    worst_spacing = 0.0;
    for (int k = 1; k < coast_pos.size(); k++) begin
      real spacing;
      spacing = fabs(coast_pos[k] - coast_pos[k-1] - 4.0 * real'(coast_rate[0]) / FRAC);
      if (spacing > worst_spacing) worst_spacing = spacing;
      if (coast_rate[k] != coast_rate[0]) $fatal(1, "hold: rate moved without signal");
    end
    $display(
        "hold: %0d outputs without signal, %0d corrected, strobe spacing off 4 steps by %.2e samples at most, lock %0b with %0d changes",
        coast_issues, coast_moves, worst_spacing, lock_at_coast, coast_lock_changes);
    if (coast_issues < 3000) $fatal(1, "hold: too few outputs checked without signal");
    if (coast_moves != 0) $fatal(1, "hold: loop moved on samples without signal");
    if (worst_spacing > 1e-6) $fatal(1, "hold: Farrow did not coast on its rate");
    // The detector keeps its level there, but lock is not reported until the signal returns.
    if (lock_at_coast || coast_lock_changes != 0)
      $fatal(1, "hold: timing lock reported over samples without signal");

    // Signal back in HOLD
    strobes_before = strobe_err.size();
    run_issues = 0;
    run_moves = 0;
    check_run = 1'b1;
    wait (rd_pos >= HOLD_TO);
    check_run = 1'b0;
    mean_after = 0.0;
    count = 0;
    for (int k = strobes_before; k < strobe_err.size(); k++) begin
      if (strobe_src[k] >= ABSENT_TO + 1000) begin
        mean_after += strobe_err[k];
        count++;
      end
    end
    mean_after = mean_after / count;
    $display("hold: signal back, %0d of %0d outputs corrected, mean strobe error %.4f bit, lock %0b",
             run_moves, run_issues, mean_after, lock);
    if (run_moves < 100) $fatal(1, "hold: loop did not run again after the signal returned");
    if (fabs(mean_after) > 0.06) $fatal(1, "hold: strobe %.4f bit off after the signal returned",
                                         mean_after);
    if (!lock) $fatal(1, "hold: timing lock lost after the signal returned");

    // Rate change with the integrator held
    @(negedge clk);
    hold = 1'b0;
    track_positions = 1'b0;
    ratio_old = rcfg.farrow_ratio;
    ratio_new = ratio_old + (ratio_old >> 2);
    wait (rd_pos >= EPOCH_AT - 500);
    rate_before = rate;
    rcfg.farrow_ratio = ratio_new;
    wait (epoch);
    repeat (10) @(posedge clk);
    rel_before = real'($signed(rate_before - ratio_old)) / real'(ratio_old);
    rel_after = real'($signed(rate - ratio_new)) / real'(ratio_new);
    $display("rate change: ratio %.6f to %.6f, rate %.3e from nominal before and %.3e after",
             real'(ratio_old) / FRAC, real'(ratio_new) / FRAC, rel_before, rel_after);
    if (fabs(rel_before) < 1e-4) $fatal(1, "rate change: no rate offset learned before the epoch");
    if (fabs(rel_after - rel_before) > 1e-7)
      $fatal(1, "rate change: relative rate not kept over the ratio change");
    freeze = 1'b0;
    gear = 1'b0;
    absent_lo = -1;
    absent_hi = -1;
    blank_lo = -1;
    blank_hi = -1;
  endtask

  // DELIVERY RESTART BEFORE THE MARK
  // A standalone Farrow control runs a settle pass whose corrections pull the strobe back by
  // up to eleven input samples, as a settle pass that slid on a lost carrier does, at a ratio
  // of 1.8.
  localparam int RESTART_LIVE = 400;
  localparam int RESTART_PASS = 700;
  localparam int RESTART_SLIDES[3] = '{0, 64, 88};  // settle pass corrections of -1/8 sample
  localparam logic [31:0] RESTART_RATIO = 32'd1932735283;  // 1.8

  logic restart_rst_n = 1'b0;
  logic [1:0] restart_count;
  bgm_ring_smp_t restart_smp0;
  bgm_ring_smp_t restart_smp1;
  logic [1:0] restart_take;
  logic restart_issue;
  logic signed [31:0] restart_step;
  logic [31:0] restart_rate;
  logic restart_strobe;
  logic signed [33:0] restart_mu;
  bgm_lead_t restart_lead;
  int restart_pos;
  int restart_len;
  int restart_settle_len;
  int restart_phase;  // 0 live, 1 settle pass, 2 delivery pass
  int restart_outputs;  // outputs of the current pass
  int restart_moved = 0;
  int restart_kept = 0;
  int restart_steps;
  bit restart_leads_sent[8];

  function automatic bgm_ring_smp_t restart_sample(int k);
    bgm_ring_smp_t s;
    s = '0;
    s.flags.settle = (k >= RESTART_LIVE) && (k < RESTART_LIVE + restart_settle_len);
    s.flags.rewind = (k == RESTART_LIVE) || (k == RESTART_LIVE + restart_settle_len);
    return s;
  endfunction

  assign restart_count = (restart_len - restart_pos >= 2) ? 2'd2 : 2'(restart_len - restart_pos);
  assign restart_smp0 = restart_sample(restart_pos);
  assign restart_smp1 = restart_sample(restart_pos + 1);
  assign restart_step = (restart_phase == 1 && restart_outputs >= 8 &&
                         restart_outputs < 8 + restart_steps) ? -(32'sd1 <<< 27) : 32'sd0;

  /* verilator lint_off PINCONNECTEMPTY */
  bgm_farrow_control u_restart_check (
      .i_clk         (clk),
      .i_rst_n       (restart_rst_n),
      .i_clear       (1'b0),
      .i_ratio       (RESTART_RATIO),
      .i_rate_reset  (1'b0),
      .i_nu_load     (1'b0),
      .i_nu          ('0),
      .i_rd_count    (restart_count),
      .i_rd_smp0     (restart_smp0),
      .i_rd_smp1     (restart_smp1),
      .o_rd_take     (restart_take),
      .o_epoch_take  (),
      .o_issue       (restart_issue),
      .i_corr_step   (restart_step),
      .i_corr_rate   (32'sd0),
      .o_tap_i       (),
      .o_tap_q       (),
      .o_tap_frac    (),
      .o_tap_flags   (),
      .o_rate        (restart_rate),
      .o_lead        (restart_lead),
      .o_probe_strobe(restart_strobe),
      .o_probe_mu    (restart_mu)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Instants count input samples from the rewind sample of their own pass.
  task automatic restart_case(int settle_len);
    real settle_at[$];
    real settle_step[$];
    real deliver_at[$];
    real deliver_strobe[$];
    real last_settle_strobe;
    real rate_now, at, mu, net, start, expected;
    int taken, count, took, lead, lead_sent, phase, outputs;
    restart_settle_len = settle_len;
    restart_len = RESTART_LIVE + settle_len + RESTART_PASS;
    restart_pos = 0;
    restart_phase = 0;
    restart_outputs = 0;
    taken = 0;
    last_settle_strobe = 0.0;
    @(negedge clk);
    restart_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    restart_rst_n = 1'b1;
    while (restart_pos < restart_len - 2 && deliver_at.size() < 300) begin
      @(posedge clk);
      if (restart_take != 2'd0 && restart_smp0.flags.rewind) begin
        phase = restart_phase + 1;
        outputs = 0;
        count = int'(restart_take);
      end else begin
        phase = restart_phase;
        outputs = restart_outputs;
        count = taken + int'(restart_take);
      end
      if (restart_issue) begin
        mu = real'(restart_mu) / FRAC;
        at = real'(count - 4) + mu;
        if (phase == 1) begin
          settle_at.push_back(at);
          settle_step.push_back(real'(restart_step) / FRAC);
          if (restart_strobe) last_settle_strobe = at;
        end else if (phase == 2) begin
          if (mu < -0.5 || mu >= 1.5)
            $fatal(1, "restart: delivery mu %.4f outside its window at output %0d", mu,
                   deliver_at.size());
          deliver_at.push_back(at);
          if (restart_strobe) deliver_strobe.push_back(at);
        end
        outputs++;
      end
      took = int'(restart_take);
      @(negedge clk);
      restart_phase = phase;
      restart_outputs = outputs;
      taken = count;
      restart_pos = restart_pos + took;
    end
    rate_now = real'(restart_rate) / FRAC;
    if (settle_at.size() < 100 || deliver_strobe.size() < 50)
      $fatal(1, "restart: %0d settle outputs and %0d delivery strobes", settle_at.size(),
             deliver_strobe.size());

    // Settle pass spacing, then the start the timing section gives the delivery pass
    net = 0.0;
    for (int n = 0; n + 1 < settle_at.size(); n++) begin
      if (fabs(settle_at[n+1] - settle_at[n] - rate_now - settle_step[n]) > 1e-6)
        $fatal(1, "restart: settle output %0d spaced %.6f", n + 1, settle_at[n+1] - settle_at[n]);
    end
    foreach (settle_step[n]) net += settle_step[n];
    lead = settle_at.size() % 4;
    start = settle_at[0] + net + real'(lead) * rate_now;
    expected = (start < -0.5) ? start + 4.0 * rate_now : start;
    $display("restart: slide %0d, settle pass of %0d samples, %0d outputs, lead %0d, start %.4f, first delivery output %.4f",
             restart_steps, settle_len, settle_at.size(), lead, start, deliver_at[0]);
    if (fabs(deliver_at[0] - expected) > 1e-6)
      $fatal(1, "restart: first delivery output at %.6f, expected %.6f", deliver_at[0], expected);
    foreach (deliver_strobe[m]) begin
      real bits = (deliver_strobe[m] - last_settle_strobe) / (4.0 * rate_now);
      if (fabs(bits - real'($rtoi(bits + (bits < 0 ? -0.5 : 0.5)))) > 1e-6)
        $fatal(1, "restart: delivery strobe %.6f off the settle pass strobes", deliver_strobe[m]);
    end

    // The NCO is given the lead with the four outputs of a move
    lead_sent = (start < -0.5) ? lead + 4 : lead;
    if (int'(restart_lead) != lead_sent)
      $fatal(1, "restart: lead %0d sent to the NCO, expected %0d", restart_lead, lead_sent);
    restart_leads_sent[lead_sent] = 1'b1;
    if (start < -0.5) restart_moved++;
    else restart_kept++;
  endtask

  // ACTIVE-ARM DETECTOR ON ITS OWN
  logic ted_in_valid = 1'b0;
  bgm_bb_smp_t ted_in = '0;
  logic ted_out_valid;
  logic ted_out_strobe;
  logic ted_out_track;
  logic signed [15:0] ted_out_err;
  int ted_got[$];

  /* verilator lint_off PINCONNECTEMPTY */
  bgm_ted u_ted_check (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (1'b0),
      .i_valid    (ted_in_valid),
      .i_smp      (ted_in),
      .i_track    (1'b1),
      .o_valid    (ted_out_valid),
      .o_strobe   (ted_out_strobe),
      .o_settle   (),
      .o_track    (ted_out_track),
      .o_err      (ted_out_err),
      .o_sq_valid (),
      .o_sq_strobe(),
      .o_sq_re    (),
      .o_sq_im    (),
      .o_sq_mag   (),
      .o_sq_bad   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (rst_n && ted_out_strobe) begin
      if (!ted_out_track) $fatal(1, "active-arm error without the track flag");
      ted_got.push_back(int'(ted_out_err));
    end
  end

  task automatic ted_case();
    int fd, blocks, length, a, b, st, arm, ovr, rw, par, k, e, zeroed, count;
    real slope_i, slope_q, got_i, got_q;
    real sum[3][2];
    int num[3][2];
    fd = $fopen("ted_cfg.txt", "r");
    void'($fscanf(fd, "%d %d %f %f", blocks, length, slope_i, slope_q));
    $fclose(fd);
    ted_got.delete();
    fd = $fopen("ted_in.txt", "r");
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d", a, b, st, arm, ovr, rw, par
    ) == 7) begin
      while ($urandom_range(99) < 30) begin
        @(negedge clk);
        ted_in_valid = 1'b0;
      end
      @(negedge clk);
      ted_in_valid = 1'b1;
      ted_in = '0;
      ted_in.i = BB_W'(a);
      ted_in.q = BB_W'(b);
      ted_in.flags.strobe = st[0];
      ted_in.flags.arm = arm[0];
      ted_in.flags.ovr = ovr[0];
      ted_in.flags.rewind = rw[0];
      ted_in.flags.parity = par[0];
    end
    $fclose(fd);
    @(negedge clk);
    ted_in_valid = 1'b0;
    repeat (20) @(posedge clk);

    for (int j = 0; j < 3; j++) begin
      for (int m = 0; m < 2; m++) begin
        sum[j][m] = 0.0;
        num[j][m] = 0;
      end
    end
    fd = $fopen("ted_exp.txt", "r");
    count = 0;
    while ($fscanf(
        fd, "%d %d %d %d", k, arm, e, zeroed
    ) == 4) begin
      if (count >= ted_got.size()) $fatal(1, "active-arm detector gave %0d terms", ted_got.size());
      if (ted_got[count] != e)
        $fatal(1, "active-arm term %0d: %0d, model %0d", count, ted_got[count], e);
      if (zeroed == 0) begin
        sum[k][arm] += real'(e);
        num[k][arm]++;
      end
      count++;
    end
    $fclose(fd);
    if (count != ted_got.size()) $fatal(1, "%0d terms, model %0d", ted_got.size(), count);
    got_i = (sum[2][1] / num[2][1] - sum[0][1] / num[0][1]) / 0.8;
    got_q = (sum[2][0] / num[2][0] - sum[0][0] / num[0][0]) / 0.8;
    $display("active-arm detector: %0d terms match the model, slope %.1f (I) and %.1f (Q), model %.1f and %.1f",
             count, got_i, got_q, slope_i, slope_q);
    if (got_i <= 0.0 || got_q <= 0.0) $fatal(1, "active-arm detector has the wrong sign");
    if (fabs(got_i / slope_i - 1.0) > 0.05 || fabs(got_q / slope_q - 1.0) > 0.05)
      $fatal(1, "active-arm slope off the model");
  endtask

  initial begin
    int fd;
    rcfg = '0;
    rcfg.farrow_ratio = 32'h4000_0000;
    rcfg.tim_lock = '{on: 8'd96, off: 8'd64, window: 4'd6};
    mode = 0;
    order_len = 0;
    for (int k = 0; k < C0_TAPS; k++) taps[k] = 0;
    load_taps("c0_taps.txt", 14);
    read_samples("farrow_in.txt", in_count);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ted_case();
    foreach (RESTART_SLIDES[n]) begin
      restart_steps = RESTART_SLIDES[n];
      for (int k = 0; k < 8; k++) restart_case(600 + k);
    end
    $display("restart: %0d delivery starts moved on by a bit, %0d kept", restart_moved, restart_kept);
    if (restart_moved < 2 || restart_kept < 1) $fatal(1, "restart: too few starts before and after the mark");
    foreach (restart_leads_sent[k])
      if (!restart_leads_sent[k]) $fatal(1, "restart: lead %0d never sent to the NCO", k);

    fd = $fopen("farrow_exp.txt", "r");
    farrow_case(fd, 1, 1'b0, 1'b0);  // ratio 1.0, one input per clock
    farrow_case(fd, 2, 1'b1, 1'b1);  // ratio 1.37, random presentation, i_clear, epoch
    farrow_case(fd, 0, 1'b0, 1'b0);  // ratio 2.0, two per clock
    farrow_case(fd, 0, 1'b0, 1'b0);  // ratio 0.93, read stalls
    $fclose(fd);

    loop_case("loop", 9001, 2800);
    loop_case("loop", 9002, 2801);
    loop_case("loop", 9003, 2802);
    loop_case("loop", 9004, 2804);
    foreach (REPLAY_MARKS[k]) begin
      jumps_before = jumps;
      loop_case("loop_replay", REPLAY_MARKS[k], 1008, 1'b0, 1000);
      $display("replay hold: %0d escape jumps", jumps - jumps_before);
      if (fabs(settle_start) > 0.4 && jumps == jumps_before)
        $fatal(1, "no escape jump on a delivery pass that starts %.3f bit off", settle_start);
    end

    // A settle pass that runs on 800 reads past its hold, as at 1 Mbps, must take the jump there
    // and hand the delivery pass a centred strobe from its first bit after the hold.
    settle_jumps = 0;
    loop_case("loop_replay", REPLAY_MARKS[0], 1800, 1'b0, 1000);
    long_settle_check("long settle pass", 1800);

    // At the receiver level the AGC overshoot at the onset reaches past the decision point and
    // saturates the squared samples. The overdriven bits there must not hide the half-bit point
    // from the check.
    load_taps("c0_taps_default.txt", 15);
    settle_jumps = 0;
    loud_gain = 8;
    loud_lo = REPLAY_MARKS[0] + 1000 - ONSET_LEAD;
    loud_hi = REPLAY_MARKS[0] + 1000 + LOUD_AFTER_HOLD;
    loop_case("loop_replay_target", REPLAY_MARKS[0], 2000, 1'b0, 1000);
    loud_lo = -1;
    loud_hi = -1;
    loud_gain = 5;
    load_taps("c0_taps.txt", 14);
    long_settle_check("long settle pass after an overshoot", 2000);

    // The same overshoot on a settle pass that starts near the centre, with a full lock window
    // after the hold. Its clipped squares must not drop the lock that the delivery pass takes on.
    load_taps("c0_taps_default.txt", 15);
    loud_gain = 8;
    loud_lo = REPLAY_MARKS[2] + 1000 - ONSET_LEAD;
    loud_hi = REPLAY_MARKS[2] + 1000 + LOUD_AFTER_HOLD;
    loop_case("loop_replay_target", REPLAY_MARKS[2], 2600, 1'b0, 1000);
    loud_lo = -1;
    loud_hi = -1;
    loud_gain = 5;
    load_taps("c0_taps.txt", 14);
    $display("settle pass after an overshoot from %.3f bit: lock %0b at its end", settle_start,
             lock_settle);
    if (!lock_settle) $fatal(1, "timing lock dropped by an overshoot after the decision point");

    // Ring at the AGC target through the default C0 taps, the level of the full receiver
    load_taps("c0_taps_default.txt", 15);
    loop_case("loop_target", 9001, 2800, 1'b1);
    load_taps("c0_taps.txt", 14);
    hold_case("loop");
    $display("loop corrections: %0d checked against the reference, %0d of them nonzero", corr_checked,
             corr_nonzero);
    if (corr_nonzero < 1000) $fatal(1, "too few nonzero corrections checked");
    $display("escape jumps: %0d, %0d of them from within 0.2 bit of the centre", jumps,
             jumps_near_centre);
    if (jumps_near_centre != 0) $fatal(1, "escape jump from a strobe near the bit centre");
    $display("TEST PASSED");
    $finish;
  end

endmodule
