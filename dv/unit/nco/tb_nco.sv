// Unit bench for bgm_nco: phase model, loads, rewind step-back and restart, derotation and SFDR.
module tb_nco;
  import bgm_pkg::*;

  localparam int WATCHDOG = 800000;
  localparam int SFDR_N = 4096;
  localparam int SETTLE_N = 11570;  // 0.1 ms at 4 samples per bit, 28.925 Mbps
  localparam int PULL_N = 600;
  localparam int FREQ_ERR = 44546;  // 1.2 kHz in 2^-32 turn per sample
  localparam int PULL_STEP = -596523;  // 30 degrees over PULL_N samples
  localparam int TOLERANCE = 11930465;  // 1 degree
  localparam int HEAD_N = (1 << LEAD_W) - 1;  // largest head start
  localparam int HELD_LEADS[2] = '{0, HEAD_N};
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  bgm_rcfg_t rcfg;
  logic cfg_load = 1'b0;
  logic in_valid = 1'b0;
  bgm_bb_smp_t in_smp;
  logic out_valid;
  bgm_bb_smp_t out_smp;
  bgm_car_corr_t corr;
  bgm_lead_t lead = '0;
  logic est_load = 1'b0;
  logic signed [31:0] est_freq = '0;
  logic rescale = 1'b0;
  logic ramp_load = 1'b0;
  logic signed [31:0] ramp = '0;
  logic [31:0] freq;
  logic [FREQ_FRAC_W-1:0] freq_frac;
  logic [31:0] ramp_out;
  logic [PHASE_W-1:0] phase;
  logic phase_valid;

  always #1 clk = ~clk;

  bgm_nco dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_rcfg       (rcfg),
      .i_cfg_load   (cfg_load),
      .i_valid      (in_valid),
      .i_smp        (in_smp),
      .o_valid      (out_valid),
      .o_smp        (out_smp),
      .i_corr       (corr),
      .i_lead       (lead),
      .i_est_load   (est_load),
      .i_est_freq   (est_freq),
      .i_rescale    (rescale),
      .i_ramp_load  (ramp_load),
      .i_ramp       (ramp),
      .i_held_load  (1'b0),
      .i_held_freq  ('0),
      .o_freq       (freq),
      .o_freq_frac  (freq_frac),
      .o_ramp       (ramp_out),
      .o_phase      (phase),
      .o_phase_valid(phase_valid)
  );

  // REFERENCE MODEL
  longint m_freq;  // Q32.24 in 56 bits, sign extended
  longint m_ramp;  // 40 bits, sign extended
  int unsigned m_phase;
  int unsigned m_replay;
  bit m_prev_settle;
  int unsigned m_head[HEAD_N+1];
  int m_settled;
  int m_count;  // settle corrections summed into m_replay
  int unsigned m_half;
  int unsigned m_split;
  bit m_split_valid;
  int unsigned exp_phase_q[$];
  bgm_bb_smp_t exp_in_q[$];
  longint m_block_sum;  // smoothed frequency for the coast
  int m_in_block;
  int m_blocks;
  longint m_mean_new;
  longint m_mean_mid;
  longint m_coast_word;
  bit m_coast_prev;
  int m_coast_loads;
  longint m_scale;
  longint m_ratio;

  function automatic longint wrap(longint value, int bits);
    longint m;
    m = (64'sd1 <<< bits) - 1;
    value = value & m;
    if (value[bits-1]) value = value - (64'sd1 <<< bits);
    return value;
  endfunction

  task automatic model_reset();
    m_freq = 0;
    m_ramp = 0;
    m_phase = 0;
    m_replay = 0;
    m_prev_settle = 1'b0;
    m_head = '{default: 0};
    m_settled = 0;
    m_count = 0;
    m_half = 0;
    m_split = 0;
    m_split_valid = 0;
    exp_phase_q.delete();
    exp_in_q.delete();
    m_coast_prev = 1'b0;
    smooth_restart();
  endtask

  function automatic void smooth_restart();
    m_block_sum = 0;
    m_in_block = 0;
    m_blocks = 0;
  endfunction

  function automatic void model_sample(bgm_bb_smp_t s);
    bgm_car_corr_t c;
    int unsigned now;
    bit pass2;
    c = corr;
    pass2 = s.flags.rewind && m_prev_settle;
    if (pass2) now = (m_split_valid ? m_split : m_replay) + m_head[lead] + c.phase;
    else now = m_phase + 32'(m_freq >>> 24) + c.phase;
    if (s.flags.rewind && !pass2) begin
      m_replay = now;
      m_settled = 0;
      m_count = 0;
      m_split_valid = 0;
    end else if (s.flags.settle) begin
      // Sums over P and P/2 settle corrections, P the last power of two the pass ran past
      if (m_count > 0 && (m_count & (m_count - 1)) == 0) begin
        if (m_count >= 4096) begin
          m_split = 2 * m_half - m_replay;
          m_split_valid = 1;
        end
        m_half = m_replay;
      end
      m_count++;
      m_replay = m_replay + c.phase;
      if (m_settled < HEAD_N) begin
        m_settled++;
        m_head[m_settled] = m_head[m_settled-1] + 32'(m_freq >>> 24);
      end
    end
    m_phase = now;
    m_prev_settle = s.flags.settle;
    // The first coasting correction loads the mean of the two blocks before the newest one
    if (c.coast && !m_coast_prev && m_blocks == 3) begin
      m_freq = wrap(m_coast_word <<< 16, 56);
      m_coast_loads++;
      smooth_restart();
    end else begin
      m_block_sum += m_freq >>> 16;
      if (m_in_block == 4095) begin
        m_coast_word = (m_mean_new + m_mean_mid) >>> 1;
        m_mean_mid = m_mean_new;
        m_mean_new = m_block_sum >>> 12;
        m_block_sum = 0;
        m_in_block = 0;
        if (m_blocks < 3) m_blocks++;
      end else begin
        m_in_block++;
      end
      m_freq = wrap(m_freq + (m_ramp >>> 8) + longint'(c.dfreq), 56);
    end
    m_coast_prev = c.coast;
    m_ramp = wrap(m_ramp + longint'(c.dramp), 40);
    exp_phase_q.push_back(now);
    exp_in_q.push_back(s);
  endfunction

  function automatic void model_est(longint value);
    m_freq = wrap(value * m_scale, 56);
    m_ramp = 0;
    smooth_restart();
  endfunction

  function automatic void model_rescale();
    logic signed [127:0] product;
    longint ratio_sq;
    product  = 128'(m_freq) * 128'(m_ratio);
    m_freq   = wrap(longint'(product >>> 30), 56);
    ratio_sq = longint'((128'(m_ratio) * 128'(m_ratio)) >> 30);
    product  = 128'(m_ramp) * 128'(ratio_sq);
    m_ramp   = wrap(longint'(product >>> 30), 40);
    smooth_restart();
  endfunction

  // OUTPUT CHECKER
  int checked = 0;
  int unsigned file_phase_q[$];  // expected phases from gen.py, checked when present
  int unsigned last_out_phase;
  int worst_iq = 0;
  logic capture = 1'b0;
  int cap_i[$];
  int cap_q[$];
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && !clear && phase_valid) begin
      int unsigned want;
      bgm_bb_smp_t src;
      real angle, ideal_i, ideal_q;
      int err_i, err_q, step;
      if (exp_phase_q.size() == 0) $fatal(1, "unexpected output sample");
      want = exp_phase_q.pop_front();
      src  = exp_in_q.pop_front();
      if (phase != want) $fatal(1, "sample %0d: phase %0d expected %0d", checked, phase, want);
      if (file_phase_q.size() != 0) begin
        int unsigned from_file;
        from_file = file_phase_q.pop_front();
        if (phase != from_file)
          $fatal(1, "sample %0d: phase %0d, NumPy model %0d", checked, phase, from_file);
      end
      if (out_smp.flags != src.flags) $fatal(1, "sample %0d: flags changed", checked);
      last_out_phase = phase;
      step = int'((longint'(want) + 64'd524288) >>> 20) & 4095;
      angle = 2.0 * PI * real'(step) / 4096.0;
      ideal_i = real'(src.i) * $cos(angle) + real'(src.q) * $sin(angle);
      ideal_q = real'(src.q) * $cos(angle) - real'(src.i) * $sin(angle);
      err_i = int'(real'(out_smp.i) - ideal_i);
      err_q = int'(real'(out_smp.q) - ideal_q);
      if (err_i < 0) err_i = -err_i;
      if (err_q < 0) err_q = -err_q;
      if (err_i > worst_iq) worst_iq = err_i;
      if (err_q > worst_iq) worst_iq = err_q;
      if (err_i > 3 || err_q > 3)
        $fatal(
            1,
            "sample %0d: derotated %0d %0d, ideal %.1f %.1f",
            checked,
            out_smp.i,
            out_smp.q,
            ideal_i,
            ideal_q
        );
      if (capture) begin
        cap_i.push_back(int'(out_smp.i));
        cap_q.push_back(int'(out_smp.q));
      end
      checked++;
    end
  end

  // CARRIER LOOP STAND-IN
  // A new correction on every clock, random or zero. Each input sample takes the one present.
  // While the corrections come from a file, the driver below leaves them alone.
  logic random_corr = 1'b0;
  logic file_corr = 1'b0;

  always @(negedge clk) begin
    if (!file_corr) corr = '0;
    if (random_corr) begin
      corr.phase = 32'($signed($urandom_range(0, 2 ** 25)) - 2 ** 24);
      corr.dfreq = 48'($signed($urandom_range(0, 2 ** 21)) - 2 ** 20);
      corr.dramp = 40'($signed($urandom_range(0, 2 ** 11)) - 2 ** 10);
    end
  end

  // DRIVERS
  task automatic send(bgm_bb_smp_t s);
    @(negedge clk);
    in_valid = 1'b1;
    in_smp   = s;
    @(posedge clk);
    model_sample(s);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic send_stream(int count, int gap_max, bit settle, bit first_rewind);
    for (int k = 0; k < count; k++) begin
      bgm_bb_smp_t s;
      s = '0;
      s.i = 16'($signed($urandom_range(0, 40000)) - 20000);
      s.q = 16'($signed($urandom_range(0, 40000)) - 20000);
      s.flags.settle = settle;
      s.flags.rewind = first_rewind && (k == 0);
      s.flags.dlv = !settle;
      s.flags.present = 1'($urandom_range(0, 1));
      @(negedge clk);
      in_valid = 1'b1;
      in_smp   = s;
      @(posedge clk);
      model_sample(s);
      if (gap_max > 0) begin
        @(negedge clk);
        in_valid = 1'b0;
        repeat ($urandom_range(0, gap_max)) @(negedge clk);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic drain();
    repeat (12) @(negedge clk);
    if (exp_phase_q.size() != 0) $fatal(1, "%0d samples never came out", exp_phase_q.size());
  endtask

  // Loop stand-in for HOLD. The integral wanders around a fixed word, and each sample either
  // carries a random phase and frequency correction or coasts with zero corrections.
  task automatic send_coast(int count, bit coast, longint centre);
    for (int k = 0; k < count; k++) begin
      bgm_bb_smp_t s;
      s = '0;
      s.i = 16'sd12000;
      s.q = 16'sd3000;
      s.flags.present = !coast;
      @(negedge clk);
      corr = '0;
      corr.coast = coast;
      if (!coast) begin
        corr.phase = 32'($signed($urandom_range(0, 2 ** 21)) - 2 ** 20);
        corr.dfreq = 48'((centre - m_freq) >>> 6) + 48'($signed($urandom_range(0, 2 ** 31)) - 2 ** 30);
      end
      in_valid = 1'b1;
      in_smp   = s;
      @(posedge clk);
      model_sample(s);
      @(negedge clk);
      in_valid = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    corr = '0;
  endtask

  // Word loads are multiplied over many clocks, so wait until the unit is idle again.
  int load_clocks;
  task automatic pulse(ref logic sig);
    int start;
    @(negedge clk);
    sig   = 1'b1;
    start = cycle;
    @(negedge clk);
    sig = 1'b0;
    while (dut.load_busy) @(negedge clk);
    load_clocks = cycle - start;
    repeat (2) @(negedge clk);
  endtask

  task automatic load_est(int value);
    est_freq = value;
    pulse(est_load);
    model_est(longint'(value));
  endtask

  task automatic load_ramp(int value);
    ramp = value;
    pulse(ramp_load);
    m_ramp = wrap(longint'(value) <<< 8, 40);
  endtask

  task automatic load_cfg();
    pulse(cfg_load);
    m_scale = longint'(rcfg.nco_scale);
    m_ratio = longint'(rcfg.rate_ratio);
  endtask

  task automatic check_words();
    if (freq != 32'(m_freq >>> 24) || freq_frac != 24'(m_freq) || ramp_out != 32'(m_ramp >>> 8))
      $fatal(1, "frequency or ramp word differs from the model");
  endtask

  task automatic reset_mid_traffic(bit use_clear);
    fork
      send_stream(40, 0, 1'b0, 1'b0);
      begin
        repeat (20) @(negedge clk);
        if (use_clear) clear = 1'b1;
        else rst_n = 1'b0;
      end
    join
    repeat (3) @(negedge clk);
    model_reset();
    if (!use_clear) begin
      m_scale = longint'(rcfg.nco_scale);
      m_ratio = longint'(rcfg.rate_ratio);
    end
    clear = 1'b0;
    rst_n = 1'b1;
  endtask

  // SPURIOUS-FREE DYNAMIC RANGE
  task automatic sfdr_check();
    real re[SFDR_N], im[SFDR_N], power[SFDR_N], cos_t[SFDR_N], sin_t[SFDR_N];
    real peak, spur, window;
    int peak_bin;
    for (int n = 0; n < SFDR_N; n++) begin
      window = 0.35875 - 0.48829 * $cos(2.0 * PI * n / SFDR_N) +
          0.14128 * $cos(4.0 * PI * n / SFDR_N) - 0.01168 * $cos(6.0 * PI * n / SFDR_N);
      re[n] = window * real'(cap_i[n]);
      im[n] = window * real'(cap_q[n]);
      cos_t[n] = $cos(2.0 * PI * n / SFDR_N);
      sin_t[n] = $sin(2.0 * PI * n / SFDR_N);
    end
    peak = 0.0;
    peak_bin = 0;
    for (int k = 0; k < SFDR_N; k++) begin
      real acc_re, acc_im;
      int idx;
      acc_re = 0.0;
      acc_im = 0.0;
      idx = 0;
      for (int n = 0; n < SFDR_N; n++) begin
        acc_re += re[n] * cos_t[idx] + im[n] * sin_t[idx];
        acc_im += im[n] * cos_t[idx] - re[n] * sin_t[idx];
        idx = (idx + k) % SFDR_N;
      end
      power[k] = acc_re * acc_re + acc_im * acc_im;
      if (power[k] > peak) begin
        peak = power[k];
        peak_bin = k;
      end
    end
    spur = 0.0;
    for (int k = 0; k < SFDR_N; k++) begin
      int distance;
      distance = (k - peak_bin + SFDR_N) % SFDR_N;
      if (distance > SFDR_N / 2) distance = SFDR_N - distance;
      if (distance > 8 && power[k] > spur) spur = power[k];
    end
    $display("sfdr: tone at bin %0d, %.1f dBc", peak_bin, 10.0 * $log10(peak / spur));
    if (10.0 * $log10(peak / spur) < 70.0) $fatal(1, "SFDR below 70 dBc");
  endtask

  initial begin
    int fd, est, scale, ramp_word, n, exact, closed;
    rcfg = '0;
    rcfg.nco_scale = 32'd2237;
    rcfg.rate_ratio = 32'h4000_0000;
    in_smp = '0;
    model_reset();
    m_scale = longint'(rcfg.nco_scale);
    m_ratio = longint'(rcfg.rate_ratio);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic with loads in between
    random_corr = 1'b1;
    load_est(31'd123456789);
    $display("estimate load took %0d clocks", load_clocks);
    send_stream(800, 3, 1'b0, 1'b0);
    drain();
    check_words();
    load_ramp(-32'sd40000);
    send_stream(800, 0, 1'b0, 1'b0);
    drain();
    rcfg.rate_ratio = 32'h6000_0000;  // 1.5
    load_cfg();
    pulse(rescale);
    model_rescale();
    check_words();
    $display("rescale took %0d clocks", load_clocks);
    send_stream(800, 2, 1'b0, 1'b0);
    drain();
    rcfg.rate_ratio = 32'h2aaa_aaab;  // 2/3
    load_cfg();
    pulse(rescale);
    model_rescale();
    check_words();
    send_stream(800, 0, 1'b0, 1'b0);
    drain();
    $display("random traffic: %0d samples, worst derotation error %0d LSB", checked, worst_iq);

    // Reset and clear in mid traffic
    reset_mid_traffic(1'b0);
    check_words();
    send_stream(200, 1, 1'b0, 1'b0);
    drain();
    load_est(-31'd55555);
    reset_mid_traffic(1'b1);
    check_words();
    send_stream(200, 1, 1'b0, 1'b0);
    drain();

    // Rewind step-back against the integer model
    random_corr = 1'b0;
    fd = $fopen("nco_rewind.txt", "r");
    if (fd == 0) $fatal(1, "cannot open nco_rewind.txt");
    while ($fscanf(
        fd, "%d %d %d %d %d %d", est, scale, ramp_word, n, exact, closed
    ) == 6) begin
      int unsigned first_p1, last_p1, predicted;
      rcfg.nco_scale = 32'(scale);
      load_cfg();
      load_est(est);
      load_ramp(ramp_word);
      send_stream(50, 0, 1'b0, 1'b0);
      send_stream(n, 0, 1'b1, 1'b1);
      drain();
      first_p1  = m_replay;
      last_p1   = m_phase;
      predicted = last_p1 + 32'(m_freq >>> 24);
      send_stream(50, 0, 1'b0, 1'b1);
      drain();
      $display("rewind over %0d samples: step back %0d, integer model %0d, closed form %0d", n,
               predicted - first_p1, exact, closed);
      if (predicted - first_p1 != 32'(exact)) $fatal(1, "step-back differs from the integer model");
      if (predicted - first_p1 - 32'(closed) + 32'(n) > 32'(2 * n))
        $fatal(1, "step-back too far from the closed form");
    end
    $fclose(fd);

    // Delivery restart against the NumPy model, 200 kHz and 3 kHz/s at 1, 4, 10 and 28.925 Mbps,
    // head starts 0 to 7
    fd = $fopen("nco_restart.txt", "r");
    if (fd == 0) $fatal(1, "cannot open nco_restart.txt");
    file_corr = 1'b1;
    begin
      string kind;
      int ramp_value, lead_value, settle_count, restarts, checked_before;
      restarts = 0;
      checked_before = checked;
      while ($fscanf(fd, "%s", kind) == 1) begin
        if (kind == "C") begin
          if ($fscanf(fd, "%d %d %d %d %d", est, scale, ramp_value, lead_value, settle_count) != 5)
            $fatal(1, "bad case line in nco_restart.txt");
          reset_mid_traffic(1'b1);
          rcfg.nco_scale = 32'(scale);
          load_cfg();
          load_est(est);
          load_ramp(ramp_value);
          lead = LEAD_W'(lead_value);
        end else if (kind == "S") begin
          int settle_flag, rewind_flag, corr_phase, corr_dfreq, corr_dramp;
          longint unsigned expected;
          bgm_bb_smp_t s;
          if ($fscanf(
                  fd, "%d %d %d %d %d %d", settle_flag, rewind_flag, corr_phase, corr_dfreq,
                  corr_dramp, expected
              ) != 6)
            $fatal(1, "bad sample line in nco_restart.txt");
          s = '0;
          s.i = 16'sd12000;
          s.q = -16'sd7000;
          s.flags.settle = settle_flag[0];
          s.flags.rewind = rewind_flag[0];
          s.flags.dlv = !settle_flag[0];
          if (rewind_flag[0] && !settle_flag[0]) restarts++;
          @(negedge clk);
          corr.phase = 32'(corr_phase);
          corr.dfreq = 48'(corr_dfreq);
          corr.dramp = 40'(corr_dramp);
          in_valid = 1'b1;
          in_smp = s;
          file_phase_q.push_back(32'(expected));
          @(posedge clk);
          model_sample(s);
          @(negedge clk);
          in_valid = 1'b0;
        end else begin
          drain();
          if (file_phase_q.size() != 0) $fatal(1, "restart phases left unchecked");
        end
      end
      if (restarts != 32)
        $fatal(1, "%0d delivery restarts in nco_restart.txt, expected 32", restarts);
      $display("delivery restart: %0d restarts, %0d phases equal to the NumPy model", restarts,
               checked - checked_before);
    end
    $fclose(fd);
    lead = '0;

    // Delivery restart with the held frequency 1.2 kHz off at 28.925 Mbps
    // The loop takes out a 30 degree start error over its first 600 settle samples and then
    // makes up the frequency error on every sample. The delivery pass must start at the settle
    // start phase plus the 30 degrees, whatever the pass length, plus the held words of the
    // head start (none, or seven after a move by a bit).
    foreach (HELD_LEADS[n]) begin
      int unsigned start, want;
      int miss;
      bgm_bb_smp_t s;
      reset_mid_traffic(1'b1);
      rcfg.nco_scale = 32'd87004;
      load_cfg();
      load_est(-31'd1431655765);
      lead = LEAD_W'(HELD_LEADS[n]);
      corr = '0;
      send_stream(50, 0, 1'b0, 1'b0);
      s = '0;
      s.i = 16'sd9000;
      s.flags.settle = 1'b1;
      s.flags.rewind = 1'b1;
      send(s);
      drain();
      start = last_out_phase;
      s.flags.rewind = 1'b0;
      for (int k = 1; k < SETTLE_N; k++) begin
        corr.phase = 32'(FREQ_ERR + ((k <= PULL_N) ? PULL_STEP : 0));
        send(s);
      end
      corr = '0;
      s.flags.settle = 1'b0;
      s.flags.rewind = 1'b1;
      s.flags.dlv = 1'b1;
      send(s);
      drain();
      want = start + 32'(PULL_N * PULL_STEP) + 32'(HELD_LEADS[n]) * 32'(m_freq >>> 24);
      miss = int'(last_out_phase - want);
      $display("restart with a held frequency error, head start %0d: %.2f degrees off the pulled-in start phase",
               HELD_LEADS[n], real'(miss) * 360.0 / 2.0 ** 32);
      if (miss > TOLERANCE || miss < -TOLERANCE)
        $fatal(1, "delivery restart %0d from the pulled-in start phase, head start %0d", miss,
               HELD_LEADS[n]);
    end
    lead = '0;
    file_corr = 1'b0;

    // Coast on the smoothed frequency
    // Fewer than three blocks after a word write the coast keeps F_ext. Later the first coasting
    // sample loads the mean of the two blocks before the newest, which restarts the blocks.
    begin
      longint centre, last_word, spread;
      int loads;
      file_corr = 1'b1;
      reset_mid_traffic(1'b1);
      rcfg.nco_scale = 32'd87004;
      load_cfg();
      load_est(31'd98765);
      load_ramp(32'sd3);
      centre = m_freq;
      loads = m_coast_loads;
      send_coast(9000, 1'b0, centre);
      send_coast(300, 1'b1, centre);
      drain();
      check_words();
      if (m_coast_loads != loads) $fatal(1, "coast loaded within three blocks of a word write");
      send_coast(13000, 1'b0, centre);
      last_word = m_freq;
      send_coast(400, 1'b1, centre);
      drain();
      check_words();
      if (m_coast_loads != loads + 1) $fatal(1, "no coast load after three blocks");
      spread = (last_word - m_freq) >>> 24;
      if (spread == 0) $fatal(1, "coast load equal to the last word, the stimulus cannot tell");
      $display("coast: smoothed word %0d LSB from the last loop word, %0d from the centre",
               spread, (m_freq - centre) >>> 24);
      send_coast(6000, 1'b0, centre);
      send_coast(200, 1'b1, centre);
      send_coast(2000, 1'b0, centre);
      drain();
      check_words();
      if (m_coast_loads != loads + 1) $fatal(1, "coast loaded within three blocks of the last load");
      file_corr = 1'b0;
    end

    // Spectral purity
    reset_mid_traffic(1'b0);
    rcfg.nco_scale = 32'd7212345;
    load_cfg();
    load_est(31'd1234567891);
    capture = 1'b1;
    for (int k = 0; k < SFDR_N; k++) begin
      bgm_bb_smp_t s;
      s   = '0;
      s.i = 16'sd30000;
      @(negedge clk);
      in_valid = 1'b1;
      in_smp   = s;
      @(posedge clk);
      model_sample(s);
    end
    @(negedge clk);
    in_valid = 1'b0;
    drain();
    sfdr_check();

    $display("TEST PASSED");
    $finish;
  end

endmodule
