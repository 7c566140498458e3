// Self-checking bench for bgm_carrier against the bit-true NumPy model.
module tb_carrier;
  import bgm_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int MAX_LOST = 16;  // samples in flight when a reset or clear hits
  localparam int MAX_LOST_CORR = MAX_LOST + LOOP_DELAY;  // also the corrections not yet applied
  localparam int GAIN_STAGES = 3;  // corrections held behind the delay line of the unit
  localparam int LOCK_DELAY = 6;
  localparam int EV_RESET = 1;
  localparam int EV_CLEAR = 2;
  localparam int EV_LOAD = 3;
  localparam int EV_NEXT_CFG = 4;
  localparam int EV_LOAD_FIRST = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic cfg_load = 1'b0;
  bgm_rcfg_t rcfg;
  logic in_valid = 1'b0;
  bgm_bb_smp_t in_smp;
  logic mode = 1'b0;
  logic gear = 1'b0;
  logic freeze = 1'b0;
  logic lock_en = 1'b1;
  logic c0_valid;
  bgm_bb_smp_t c0;
  logic tail_pop = 1'b0;
  logic nco_valid;
  bgm_car_corr_t corr;
  logic lock;
  logic err_valid;
  logic signed [15:0] err;

  always #1 clk = ~clk;

  // The NCO takes one correction with every input sample. After the stimulus, more NCO samples
  // collect the corrections still in the delay line. Those of the last GAIN_STAGES samples stay
  // in the gain stages, because the line may not be read past its last entry.
  assign nco_valid = in_valid || tail_pop;

  bgm_carrier dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_rcfg      (rcfg),
      .i_cfg_load  (cfg_load),
      .i_valid     (in_valid),
      .i_smp       (in_smp),
      .o_c0_valid  (c0_valid),
      .o_c0        (c0),
      .i_nco_valid (nco_valid),
      .o_corr      (corr),
      .i_mode      (mode),
      .i_gear      (gear),
      .i_freeze    (freeze),
      .i_replay_hold(1'b0),
      .i_lock_en   (lock_en),
      .o_lock      (lock),
      .o_err_valid (err_valid),
      .o_err       (err)
  );

  // CLOSED LOOP
  // A second instance runs in track mode behind a behavioural NCO that applies the correction
  // presented with each of its samples.
  logic loop_rst_n = 1'b0;
  logic loop_valid = 1'b0;
  logic loop_mode = 1'b1;
  logic loop_gear = 1'b1;
  logic loop_freeze = 1'b0;
  bgm_bb_smp_t loop_smp;
  logic loop_c0_valid;
  bgm_bb_smp_t loop_c0;
  bgm_car_corr_t loop_corr;
  logic loop_lock;
  logic loop_err_valid;
  logic signed [15:0] loop_err;

  bgm_carrier dut_loop (
      .i_clk       (clk),
      .i_rst_n     (loop_rst_n),
      .i_clear     (1'b0),
      .i_rcfg      (cfgs[3]),
      .i_cfg_load  (1'b0),
      .i_valid     (loop_valid),
      .i_smp       (loop_smp),
      .o_c0_valid  (loop_c0_valid),
      .o_c0        (loop_c0),
      .i_nco_valid (loop_valid),
      .o_corr      (loop_corr),
      .i_mode      (loop_mode),
      .i_gear      (loop_gear),
      .i_freeze    (loop_freeze),
      .i_replay_hold(1'b0),
      .i_lock_en   (1'b1),
      .o_lock      (loop_lock),
      .o_err_valid (loop_err_valid),
      .o_err       (loop_err)
  );

  // CONFIGURATION FILES
  string dir;
  bgm_rcfg_t cfgs[4];

  task automatic read_cfg(input int index, input string file);
    int fd;
    int v[37];
    string name;
    name = {dir, "/", file};
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    foreach (v[k]) if ($fscanf(fd, "%d", v[k]) != 1) $fatal(1, "short %s", name);
    $fclose(fd);
    cfgs[index] = '0;
    for (int k = 0; k < C0_COEFS; k++) cfgs[index].c0_taps[k] = 16'(v[k]);
    cfgs[index].car_kp_pull = '{mant: 8'(v[21]), shift: 5'(v[22])};
    cfgs[index].car_ki_pull = '{mant: 8'(v[23]), shift: 5'(v[24])};
    cfgs[index].car_kp_track = '{mant: 8'(v[25]), shift: 5'(v[26])};
    cfgs[index].car_ki_track = '{mant: 8'(v[27]), shift: 5'(v[28])};
    cfgs[index].car_k3 = '{mant: 8'(v[29]), shift: 5'(v[30])};
    cfgs[index].car_ramp_en = v[31][0];
    cfgs[index].car_lock = '{window: 4'(v[32]), on: 8'(v[33]), off: 8'(v[34])};
    cfgs[index].exc_thresh = 16'(v[35]);
    cfgs[index].exc_shift = 4'(v[36]);
    // fields owned by other units are left random
    cfgs[index].farrow_ratio = $urandom;
    cfgs[index].wiener_w1 = 16'($urandom);
  endtask

  // EXPECTED STREAMS
  int c0_seg[$], c0_i[$], c0_q[$], c0_flags[$];
  int corr_seg[$], probe_seg[$], probe_val[$], lock_seg[$], lock_val[$];
  longint corr_phase[$], corr_freq[$], corr_ramp[$];
  int corr_coast[$];
  int coast_marks = 0;  // open-loop corrections marked as coasting

  task automatic read_expected();
    int fd;
    int count;
    int s, a, b, c;
    longint p, f, r;
    fd = $fopen({dir, "/exp_c0.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    repeat (count) begin
      void'($fscanf(fd, "%d %d %d %d", s, a, b, c));
      c0_seg.push_back(s);
      c0_i.push_back(a);
      c0_q.push_back(b);
      c0_flags.push_back(c);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_corr.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    repeat (count) begin
      void'($fscanf(fd, "%d %h %h %h %d", s, p, f, r, a));
      corr_seg.push_back(s);
      corr_coast.push_back(a);
      corr_phase.push_back(p);
      corr_freq.push_back(f);
      corr_ramp.push_back(r);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_probe.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    repeat (count) begin
      void'($fscanf(fd, "%d %d", s, a));
      probe_seg.push_back(s);
      probe_val.push_back(a);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_lock.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    repeat (count) begin
      void'($fscanf(fd, "%d %d", s, a));
      lock_seg.push_back(s);
      lock_val.push_back(a);
    end
    $fclose(fd);
  endtask

  // MONITOR
  int segment = 0;
  int c0_count = 0, corr_count = 0, probe_count = 0, lock_count = 0;
  int pops = 0;  // NCO samples since the last reset or clear
  int lock_due[$], lock_index[$];
  longint cycle = 0;
  logic   in_reset_r = 1'b1;  // the power-on reset is not an event
  logic   armed = 1'b0;  // outputs are random until the first reset edge

  task automatic skip_segment();
    int lost;
    lost = 0;
    while (c0_seg.size() > 0 && c0_seg[0] < segment) begin
      void'(c0_seg.pop_front());
      void'(c0_i.pop_front());
      void'(c0_q.pop_front());
      void'(c0_flags.pop_front());
      lost++;
    end
    if (lost > MAX_LOST) $fatal(1, "%0d C0 samples lost at a reset or clear", lost);
    lost = 0;
    while (corr_seg.size() > 0 && corr_seg[0] < segment) begin
      void'(corr_seg.pop_front());
      void'(corr_phase.pop_front());
      void'(corr_freq.pop_front());
      void'(corr_ramp.pop_front());
      void'(corr_coast.pop_front());
      lost++;
    end
    if (lost > MAX_LOST_CORR) $fatal(1, "%0d corrections lost at a reset or clear", lost);
    while (probe_seg.size() > 0 && probe_seg[0] < segment) begin
      void'(probe_seg.pop_front());
      void'(probe_val.pop_front());
    end
    while (lock_seg.size() > 0 && lock_seg[0] < segment) begin
      void'(lock_seg.pop_front());
      void'(lock_val.pop_front());
    end
    lock_due.delete();
    lock_index.delete();
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");

    if (!rst_n) armed <= 1'b1;

    if (c0_valid && armed) begin
      if (c0_seg.size() == 0) $fatal(1, "unexpected C0 sample");
      if (c0.i != 16'(c0_i[0]) || c0.q != 16'(c0_q[0]) || c0.flags != FLAGS_W'(c0_flags[0]))
        $fatal(
            1,
            "C0 sample %0d: got %0d %0d %04h, expected %0d %0d %04h",
            c0_count,
            c0.i,
            c0.q,
            c0.flags,
            16'(c0_i[0]),
            16'(c0_q[0]),
            c0_flags[0]
        );
      if (c0.flags.strobe) begin
        if (lock_seg.size() == 0) $fatal(1, "unexpected strobe");
        lock_due.push_back(int'(cycle) + LOCK_DELAY);
        void'(lock_seg.pop_front());
        lock_index.push_back(lock_val.pop_front());
      end
      void'(c0_seg.pop_front());
      void'(c0_i.pop_front());
      void'(c0_q.pop_front());
      void'(c0_flags.pop_front());
      c0_count++;
    end

    if (nco_valid && armed && rst_n && !clear && pops < LOOP_DELAY) begin
      if (corr != '0) $fatal(1, "correction %h on primed NCO sample %0d", corr, pops);
      pops++;
    end else if (nco_valid && armed && rst_n && !clear) begin
      pops++;
      if (corr_seg.size() == 0) $fatal(1, "unexpected correction");
      if (corr_seg[0] != segment) $fatal(1, "correction from an earlier segment");
      if (corr.phase != 32'(corr_phase[0]) || corr.dfreq != 48'(corr_freq[0]) ||
          corr.dramp != 40'(corr_ramp[0]) || corr.coast != corr_coast[0][0])
        $fatal(
            1,
            "correction %0d: got %h %h %h %b, expected %h %h %h %b",
            corr_count,
            corr.phase,
            corr.dfreq,
            corr.dramp,
            corr.coast,
            32'(corr_phase[0]),
            48'(corr_freq[0]),
            40'(corr_ramp[0]),
            corr_coast[0][0]
        );
      if (corr.coast) coast_marks++;
      void'(corr_seg.pop_front());
      void'(corr_coast.pop_front());
      void'(corr_phase.pop_front());
      void'(corr_freq.pop_front());
      void'(corr_ramp.pop_front());
      corr_count++;
    end

    if (err_valid && armed) begin
      if (probe_seg.size() == 0) $fatal(1, "unexpected detector probe");
      if (err != 16'(probe_val[0]))
        $fatal(1, "probe %0d: got %0d, expected %0d", probe_count, err, 16'(probe_val[0]));
      void'(probe_seg.pop_front());
      void'(probe_val.pop_front());
      probe_count++;
    end

    if (lock_due.size() > 0 && lock_due[0] == int'(cycle)) begin
      if (lock != lock_index[0][0])
        $fatal(1, "lock after strobe %0d: got %0d, expected %0d", lock_count, lock, lock_index[0]);
      void'(lock_due.pop_front());
      void'(lock_index.pop_front());
      lock_count++;
    end

    in_reset_r <= !rst_n || clear;
    if ((!rst_n || clear) && !in_reset_r) begin
      segment = segment + 1;
      pops = 0;
      skip_segment();
    end
  end

  // DRIVER
  initial begin
    int fd;
    int gap, event_code, si, sq, sf, sm, sg, sz, sl;
    int rows;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    for (int k = 0; k < 3; k++) read_cfg(k, $sformatf("cfg%0d.txt", k));
    read_expected();
    rcfg = cfgs[0];
    loop_start = 1'b1;
    in_smp = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stimulus");
    rows = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d %d %d", gap, event_code, si, sq, sf, sm, sg, sz, sl
    ) == 9) begin
      in_valid <= 1'b0;
      if (event_code == EV_RESET) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end else if (event_code == EV_CLEAR) begin
        repeat (gap) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        gap = 1;
      end else if (event_code == EV_LOAD || event_code == EV_LOAD_FIRST) begin
        repeat (gap) @(posedge clk);
        rcfg <= cfgs[event_code == EV_LOAD ? 2 : 0];
        cfg_load <= 1'b1;
        @(posedge clk);
        cfg_load <= 1'b0;
        gap = 2;
      end else if (event_code == EV_NEXT_CFG) begin
        rcfg <= cfgs[1];
      end
      repeat (gap) @(posedge clk);
      in_valid <= 1'b1;
      in_smp.i <= 16'(si);
      in_smp.q <= 16'(sq);
      in_smp.flags <= FLAGS_W'(sf);
      mode <= sm[0];
      gear <= sg[0];
      freeze <= sz[0];
      lock_en <= sl[0];
      @(posedge clk);
      rows++;
    end
    $fclose(fd);
    in_valid <= 1'b0;
    repeat (60) @(posedge clk);
    repeat (LOOP_DELAY - GAIN_STAGES) begin
      tail_pop <= 1'b1;
      @(posedge clk);
      tail_pop <= 1'b0;
      @(posedge clk);
    end

    wait (loop_done);
    if (c0_seg.size() != 0 || corr_seg.size() != GAIN_STAGES || probe_seg.size() != 0 ||
        lock_due.size() != 0)
      $fatal(
          1,
          "missing outputs: c0 %0d corr %0d probe %0d lock %0d",
          c0_seg.size(),
          corr_seg.size(),
          probe_seg.size(),
          lock_due.size()
      );
    if (coast_marks == 0) $fatal(1, "no open-loop correction marked as coasting");
    $display("carrier: %0d samples, %0d C0, %0d corrections (%0d coasting), %0d probes, %0d lock checks",
             rows, c0_count, corr_count, coast_marks, probe_count, lock_count);
    $display("closed loop: %0d samples, NCO phase and C0 flags bit-true", loop_rows);
    $display("TEST PASSED");
    $finish;
  end

  // BEHAVIOURAL NCO
  int step1 = 600;  // channel phase steps of 30, 60 and 90 degrees, in bits
  int step2 = 1400;
  int step3 = 2800;
  localparam int MODE_GAP = 40;  // idle clocks before a mode or gear change
  logic loop_start = 1'b0;
  logic loop_done = 1'b0;
  int loop_rows = 0;
  int exc_bits[5];
  int exc_samples = 0;
  int exc_from = 0;  // first sample counted in exc_samples
  int parity_bits = 0;
  int loop_out = 0;
  bgm_car_corr_t applied[$];  // correction taken with each closed-loop sample
  int loop_flags_exp[$];

  always @(posedge clk) begin
    if (loop_valid && loop_rst_n) applied.push_back(loop_corr);
    if (loop_c0_valid && loop_rst_n) begin
      if (loop_flags_exp.size() == 0) $fatal(1, "unexpected closed-loop C0 sample");
      if (loop_c0.flags != FLAGS_W'(loop_flags_exp[0]))
        $fatal(
            1,
            "closed-loop C0 flags at sample %0d: got %04h, expected %04h",
            loop_out,
            loop_c0.flags,
            FLAGS_W'(loop_flags_exp[0])
        );
      void'(loop_flags_exp.pop_front());
      if (loop_c0.flags.excursion && loop_out >= exc_from) exc_samples++;
      if (loop_c0.flags.strobe && loop_c0.flags.excursion) begin
        if (loop_out / 4 < step1) exc_bits[0]++;
        else if (loop_out / 4 < step2) exc_bits[1]++;
        else if (loop_out / 4 < step2 + 400) exc_bits[2]++;
        else if (loop_out / 4 < step3) exc_bits[3]++;
        else exc_bits[4]++;
      end
      if (loop_c0.flags.strobe && loop_c0.flags.parity) parity_bits++;
      loop_out++;
    end
  end

  // Runs one closed-loop stimulus file from reset and checks the NCO phase and the C0 flags of
  // every sample. In HOLD the correction taken with sample m must be zero when its error came
  // from a sample without signal (m - K at the loop, centred on m - K - 10 in the filter).
  int coasted = 0;
  bit absent_hist[$];
  bit freeze_hist[$];

  task automatic run_loop(input string file);
    int fd;
    int xi, xq, fl, sm, sg, sz, ef;
    int source;
    int row;
    longint expected;
    logic [31:0] phase;
    logic signed [63:0] freq;
    logic signed [63:0] ramp;
    logic [31:0] used;
    bgm_car_corr_t corr;
    real angle;
    real ri;
    real rq;
    bit first;
    first = 1'b1;
    loop_rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    applied.delete();
    loop_flags_exp.delete();
    foreach (exc_bits[k]) exc_bits[k] = 0;
    exc_samples = 0;
    parity_bits = 0;
    loop_out = 0;
    coasted = 0;
    row = 0;
    absent_hist.delete();
    freeze_hist.delete();
    phase = '0;
    freq = '0;
    ramp = '0;
    loop_rst_n <= 1'b1;
    @(posedge clk);
    fd = $fopen({dir, "/", file}, "r");
    if (fd == 0) $fatal(1, "no loop stimulus %s", file);
    while ($fscanf(
        fd, "%d %d %d %h %d %d %d %d", xi, xq, fl, expected, sm, sg, sz, ef
    ) == 8) begin
      loop_valid <= 1'b0;
      if (sm[0] != loop_mode || sg[0] != loop_gear || sz[0] != loop_freeze) begin
        repeat (MODE_GAP) @(posedge clk);
        loop_mode <= sm[0];
        loop_gear <= sg[0];
        loop_freeze <= sz[0];
      end else if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(3)) @(posedge clk);
      end
      // The correction taken with the previous sample moves the phase of this one. Driving
      // from the falling edge keeps the read clear of the capture at the rising edge.
      @(negedge clk);
      if (first) begin
        first = 1'b0;
      end else begin
        if (applied.size() == 0) $fatal(1, "no correction captured at sample %0d", loop_rows);
        corr   = applied.pop_front();
        source = row - 1 - LOOP_DELAY;
        if (source >= 10 && freeze_hist[source] && absent_hist[source-10]) begin
          if (corr.phase != '0 || corr.dfreq != '0 || corr.dramp != '0 || !corr.coast)
            $fatal(1, "%s: correction at sample %0d from an absent signal", file, row - 1);
          coasted++;
        end else if (source >= 10 && corr.coast && !freeze_hist[source]) begin
          $fatal(1, "%s: coast mark at sample %0d outside HOLD", file, row - 1);
        end
        ramp = ramp + 64'(corr.dramp);
        freq  = freq + 64'(corr.dfreq) + (ramp >>> 8);
        phase = phase + 32'(freq >>> 24) + corr.phase;
      end
      used = phase;
      if (used != 32'(expected))
        $fatal(
            1,
            "%s: NCO phase at sample %0d: %08h, expected %08h",
            file,
            loop_rows,
            used,
            32'(expected)
        );
      angle = 2.0 * 3.141592653589793 * $itor(used) / 4294967296.0;
      ri = $itor($signed(xi[15:0])) * $cos(angle) + $itor($signed(xq[15:0])) * $sin(angle);
      rq = -$itor($signed(xi[15:0])) * $sin(angle) + $itor($signed(xq[15:0])) * $cos(angle);
      loop_flags_exp.push_back(ef);
      absent_hist.push_back(!fl[FLAGS_W-1]);
      freeze_hist.push_back(sz[0]);
      loop_valid <= 1'b1;
      loop_smp.i <= 16'($rtoi($floor(ri + 0.5)));
      loop_smp.q <= 16'($rtoi($floor(rq + 0.5)));
      loop_smp.flags <= fl[FLAGS_W-1:0];
      @(posedge clk);
      loop_rows++;
      row++;
    end
    $fclose(fd);
    loop_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (loop_flags_exp.size() != 0)
      $fatal(1, "%s: %0d closed-loop C0 samples missing", file, loop_flags_exp.size());
  endtask

  initial begin
    wait (loop_start);

    // Phase steps with second-order track gains at B_L*T = 0.02. The loop rings enough there for
    // the 30 degree step to reach the threshold, so that step is checked at 0.005 only.
    read_cfg(3, "cfg_in.txt");
    run_loop("loop_in.txt");
    if (exc_bits[0] != 0) $fatal(1, "excursion flagged before the first step");
    if (exc_bits[2] == 0) $fatal(1, "no excursion flag after the 60 degree step");
    if (exc_bits[4] == 0 && parity_bits == 0)
      $fatal(1, "90 degree step neither flagged nor parity-flagged");
    $display(
        "B_L*T 0.02, excursion bits before and after the 30, 60 and 90 degree steps: %0d/%0d/%0d/%0d/%0d",
        exc_bits[0], exc_bits[1], exc_bits[2], exc_bits[3], exc_bits[4]);

    // the same steps further apart at the default track bandwidth
    step2 = 2000;
    step3 = 4000;
    read_cfg(3, "cfg_steps.txt");
    run_loop("loop_steps.txt");
    if (exc_bits[0] != 0 || exc_bits[1] != 0)
      $fatal(1, "excursion flagged on a 30 degree step or before it");
    if (exc_bits[2] == 0) $fatal(1, "no excursion flag after the 60 degree step");
    if (exc_bits[4] == 0 && parity_bits == 0)
      $fatal(1, "90 degree step neither flagged nor parity-flagged");
    $display(
        "B_L*T 0.005, excursion bits before and after the 30, 60 and 90 degree steps: %0d/%0d/%0d/%0d/%0d",
        exc_bits[0], exc_bits[1], exc_bits[2], exc_bits[3], exc_bits[4]);

    // frequency ramp with the third-order path
    read_cfg(3, "cfg_ramp.txt");
    run_loop("loop_ramp.txt");
    $display("fast ramp: %0d excursion-flagged samples", exc_samples);

    // Residual frequency and a slow ramp, ramp path off and on. A short stretch of mode 0 at
    // bit 1,500 restarts the detector, and verdicts from before reach 272 samples further.
    exc_from = 4 * 1500 + 272;
    read_cfg(3, "cfg_drift2.txt");
    run_loop("loop_drift2.txt");
    if (exc_samples != 0) $fatal(1, "excursion flagged on a steady frequency or slow ramp");
    read_cfg(3, "cfg_drift3.txt");
    run_loop("loop_drift3.txt");
    if (exc_samples != 0) $fatal(1, "excursion flagged on a slow ramp with the ramp path");

    // 1 Mbit/s Doppler ramp, track entered after 150 bits of pull-in
    exc_from = 0;
    read_cfg(3, "cfg_doppler.txt");
    run_loop("loop_doppler.txt");
    if (exc_samples != 0) $fatal(1, "excursion flagged on the loop settling after pull-in");

    // A carrier pulse right after the restart must be flagged, and nothing from bit 800 on
    exc_from = 4 * 800;
    read_cfg(3, "cfg_restart.txt");
    run_loop("loop_restart.txt");
    if (exc_bits[0] == 0) $fatal(1, "transient right after the restart not flagged");
    if (exc_samples != 0) $fatal(1, "excursion still flagged 650 bits after the transient");
    $display("transient after the restart: %0d flagged bits before bit 600", exc_bits[0]);

    // 5 dB pull-in settling with the arms swapped, so the parity has to move
    exc_from = 0;
    read_cfg(3, "cfg_parity.txt");
    run_loop("loop_parity.txt");
    if (parity_bits == 0 || !loop_lock) $fatal(1, "arm parity or lock not reached at 5 dB");
    $display("5 dB with the arms swapped: %0d parity-flagged bits, lock %0d", parity_bits,
             loop_lock);

    // Every-sample pull-in on 500 Hz and 1 kHz residuals at 1 Mbit/s
    read_cfg(3, "cfg_pull.txt");
    for (int k = 0; k < 3; k++) run_loop($sformatf("loop_pull%0d.txt", k));

    // HOLD over a clean 100 us dropout at 10 Mbit/s, then over one in which the carrier moves by
    // 5 kHz at 4 Mbit/s. The loop coasts without signal and relocks on it in HOLD.
    read_cfg(3, "cfg_hold.txt");
    run_loop("loop_hold_clean.txt");
    if (coasted < 3000 || !loop_lock || exc_samples != 0 || parity_bits != 0)
      $fatal(1, "clean dropout: %0d coasting samples, lock %0d, %0d excursion samples, %0d parity bits",
             coasted, loop_lock, exc_samples, parity_bits);
    $display("HOLD, clean dropout: %0d samples coasted, no excursion or parity flag, lock %0d",
             coasted, loop_lock);
    run_loop("loop_hold_move.txt");
    if (coasted < 1200 || !loop_lock)
      $fatal(1, "moved carrier: %0d coasting samples, lock %0d", coasted, loop_lock);
    $display("HOLD, carrier moved by 5 kHz: %0d samples coasted, relocked with lock %0d", coasted,
             loop_lock);
    loop_done = 1'b1;
  end

endmodule
