module tb_estimator;
  import bgm_pkg::*;
  import bgm_est_pkg::*;

  localparam int WATCHDOG_CYCLES = 9_000_000;
  localparam real F_UNIT = 300.0e3 / 2147483648.0;  // Hz per EST_FREQ LSB
  localparam real F_TOLERANCE = 100.0;

  // CLOCK AND WATCHDOG
  logic   clk;
  logic   rst_n;
  logic   clear;
  longint cycle;
  string  dir;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ESTIMATOR UNDER TEST
  bgm_wcfg_t cfg;
  logic smp_valid;
  bgm_ring_smp_t smp;
  logic collect;
  logic start;
  logic busy;
  logic done;
  logic peak_valid;
  logic signed [31:0] freq;
  logic [31:0] peak;
  logic [31:0] mean;

  bgm_estimator u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_clear  (clear),
      .i_cfg    (cfg),
      .i_valid  (smp_valid),
      .i_smp    (smp),
      .i_collect(collect),
      .i_start  (start),
      .o_busy   (busy),
      .o_done   (done),
      .o_valid  (peak_valid),
      .o_freq   (freq),
      .o_peak   (peak),
      .o_mean   (mean)
  );

  // FFT UNDER TEST ON ITS OWN
  logic fft_wr_en;
  logic [FFT_AW-1:0] fft_wr_addr;
  bgm_est_cplx_t fft_wr_data;
  logic fft_start;
  logic [3:0] fft_log2n;
  logic [FFT_AW-1:0] fft_base;
  logic fft_busy;
  logic fft_out_valid;
  bgm_fft_cplx_t fft_pos;
  bgm_fft_cplx_t fft_neg;
  logic fft_last;

  bgm_fft u_fft (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_wr_en    (fft_wr_en),
      .i_wr_addr  (fft_wr_addr),
      .i_wr_data  (fft_wr_data),
      .i_start    (fft_start),
      .i_log2n    (fft_log2n),
      .i_base     (fft_base),
      .o_busy     (fft_busy),
      .o_out_valid(fft_out_valid),
      .o_out_pos  (fft_pos),
      .o_out_neg  (fft_neg),
      .o_out_last (fft_last)
  );

  // HELPERS
  function automatic int open_file(input string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
    return fd;
  endfunction

  task automatic idle_inputs();
    smp_valid   = 1'b0;
    smp         = '0;
    collect     = 1'b0;
    start       = 1'b0;
    fft_wr_en   = 1'b0;
    fft_wr_addr = '0;
    fft_wr_data = '0;
    fft_start   = 1'b0;
    fft_log2n   = 4'd10;
    fft_base    = '0;
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // FFT CASES
  task automatic run_fft(input int log2n, input int base);
    int fd;
    int n;
    int re;
    int im;
    int exp_pr;
    int exp_pi;
    int exp_nr;
    int exp_ni;
    int got;
    longint t_start;
    n  = 1 << log2n;
    fd = open_file($sformatf("fft%0d_in.txt", log2n));
    for (int k = 0; k < n; k++) begin
      if ($fscanf(fd, "%d %d", re, im) != 2) $fatal(1, "short FFT input");
      @(negedge clk);
      fft_wr_en      = 1'b1;
      fft_wr_addr    = FFT_AW'(k);
      fft_wr_data.re = EST_IW'(re);
      fft_wr_data.im = EST_IW'(im);
    end
    $fclose(fd);
    @(negedge clk);
    fft_wr_en = 1'b0;
    fft_start = 1'b1;
    fft_log2n = 4'(log2n);
    fft_base  = FFT_AW'(base);
    t_start   = cycle;
    @(negedge clk);
    fft_start = 1'b0;
    fd = open_file($sformatf("fft%0d_out.txt", log2n));
    got = 0;
    while (got < n / 2) begin
      @(posedge clk);
      if (fft_out_valid) begin
        if ($fscanf(fd, "%d %d %d %d", exp_pr, exp_pi, exp_nr, exp_ni) != 4) begin
          $fatal(1, "short FFT expectation");
        end
        if (fft_pos.re != FFT_DW'(exp_pr) || fft_pos.im != FFT_DW'(exp_pi) ||
            fft_neg.re != FFT_DW'(exp_nr) || fft_neg.im != FFT_DW'(exp_ni)) begin
          $fatal(1, "FFT %0d point, pair %0d: got %0d %0d %0d %0d, expected %0d %0d %0d %0d", n,
                 got, int'(fft_pos.re), int'(fft_pos.im), int'(fft_neg.re), int'(fft_neg.im),
                 exp_pr, exp_pi, exp_nr, exp_ni);
        end
        if (fft_last != (got == n / 2 - 1)) $fatal(1, "FFT last flag misplaced at %0d", got);
        got++;
      end
    end
    $fclose(fd);
    while (fft_busy) @(posedge clk);
    $display("fft %0d points: bit-true, %0d cycles", n, cycle - t_start);
  endtask

  // ESTIMATOR CASES
  typedef struct {
    int idx;
    int decim;
    int dlog2;
    int size;
    longint shift;
    longint collect_at;
    longint start_at;
    int lead;
    int bin_lo;
    int bin_hi;
    int thresh;
    int phase0;
    int n_smp;
    longint exp_freq;
    longint exp_peak;
    longint exp_mean;
    int exp_valid;
    int f_true;
    int has_signal;
  } case_t;

  case_t cases[$];
  longint window_end;
  logic [11:0] si[];
  logic [11:0] sq[];
  bit si_ovr[];

  task automatic load_cases();
    int fd;
    case_t c;
    fd = open_file("cases.txt");
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        c.idx,
        c.decim,
        c.dlog2,
        c.size,
        c.shift,
        c.collect_at,
        c.start_at,
        c.lead,
        c.bin_lo,
        c.bin_hi,
        c.thresh,
        c.phase0,
        c.n_smp,
        c.exp_freq,
        c.exp_peak,
        c.exp_mean,
        c.exp_valid,
        c.f_true,
        c.has_signal
    ) == 19) begin
      cases.push_back(c);
    end
    $fclose(fd);
  endtask

  task automatic load_samples(input case_t c);
    int fd;
    fd = open_file($sformatf("case%0d_in.txt", c.idx));
    si = new[c.n_smp];
    sq = new[c.n_smp];
    si_ovr = new[c.n_smp];
    for (int k = 0; k < c.n_smp; k++) begin
      int ovr;
      if ($fscanf(fd, "%h %h %d", si[k], sq[k], ovr) != 3) $fatal(1, "short sample file");
      si_ovr[k] = (ovr != 0);
    end
    $fclose(fd);
  endtask

  task automatic set_cfg(input case_t c);
    cfg            = '0;
    cfg.dlog2      = 3'(c.dlog2);
    cfg.est_size   = 2'(c.size);
    cfg.est_lead   = 16'(c.lead);
    cfg.est_shift  = 32'(c.shift);
    cfg.est_bin_lo = 13'(c.bin_lo);
    cfg.est_bin_hi = 13'(c.bin_hi);
    cfg.est_thresh = 16'(c.thresh);
  endtask

  // Drives the inputs of cycle t, counted from the end of the clear. Stops early when
  // stop_at is reached, to abort a case in mid-flight.
  task automatic stream_case(input case_t c, input longint stop_at, output bit finished);
    longint t;
    longint phase0;
    longint decim;
    int next;
    bit started;
    next     = 0;
    started  = 1'b0;
    finished = 1'b0;
    phase0   = longint'(c.phase0);
    decim    = longint'(c.decim);
    pulse_clear();
    t = 0;
    forever begin
      smp_valid = 1'b0;
      if (t >= phase0 && ((t - phase0) % decim) == 0 && next < c.n_smp) begin
        smp_valid = 1'b1;
        smp.i     = signed'(si[next]);
        smp.q     = signed'(sq[next]);
        smp.flags.ovr = si_ovr[next];
        next++;
      end
      collect = (c.collect_at >= 0) && (t >= c.collect_at);
      start   = (t == c.start_at);
      @(posedge clk);
      if (u_dut.fft_start) window_end = cycle;
      if (start) started = 1'b1;
      if (started && !start && !busy && !done)
        $fatal(1, "case %0d: busy dropped before done", c.idx);
      if (done) begin
        finished = 1'b1;
        break;
      end
      if (t == stop_at) break;
      @(negedge clk);
      t++;
    end
    @(negedge clk);
    smp_valid = 1'b0;
    collect   = 1'b0;
    start     = 1'b0;
  endtask

  task automatic check_case(input case_t c);
    real f_est;
    real err;
    longint latency;
    int size;
    if (freq != 32'(c.exp_freq) || peak != 32'(c.exp_peak) || mean != 32'(c.exp_mean) ||
        peak_valid != c.exp_valid[0]) begin
      $fatal(1, "case %0d: got freq %0d peak %0d mean %0d valid %0d, expected %0d %0d %0d %0d",
             c.idx, freq, peak, mean, peak_valid, c.exp_freq, c.exp_peak, c.exp_mean, c.exp_valid);
    end
    f_est = real'(freq) * F_UNIT;
    err   = f_est - real'(c.f_true);
    if (c.has_signal != 0 && (err > F_TOLERANCE || err < -F_TOLERANCE)) begin
      $fatal(1, "case %0d: estimate %0.1f Hz, true %0d Hz", c.idx, f_est, c.f_true);
    end
    latency = cycle - window_end;
    size    = 1 << (c.size + 10);
    if (latency > longint'((c.size + 10) * (size + 12) + 120)) begin
      $fatal(1, "case %0d: %0d cycles from the last window sample to done", c.idx, latency);
    end
    $display(
        "case %0d: freq %0.1f Hz (true %0d), peak %0d, mean %0d, valid %0d, %0d cycles after the window",
        c.idx, f_est, c.f_true, peak, mean, peak_valid, latency);
  endtask

  // RESET AND CLEAR IN MID-TRAFFIC
  task automatic check_quiet(input string what);
    if (busy || done || peak_valid || freq != 0 || peak != 0 || mean != 0) begin
      $fatal(1, "%s: outputs not cleared", what);
    end
  endtask

  // SEQUENCE
  initial begin
    case_t c;
    bit finished;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    idle_inputs();
    cfg   = '0;
    rst_n = 1'b0;
    clear = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    begin
      int fd;
      int log2n;
      int base;
      fd = open_file("fft_cases.txt");
      while ($fscanf(
          fd, "%d %d", log2n, base
      ) == 2) begin
        run_fft(log2n, base);
      end
      $fclose(fd);
    end

    load_cases();

    // reset in the FFT of a noise case, then a start in the first cycle after reset
    c = cases[3];
    load_samples(c);
    set_cfg(c);
    stream_case(c, c.start_at + (1 << (c.size + 10)) * 300 + 2000, finished);
    if (finished || !u_dut.u_fft.o_busy) $fatal(1, "reset test did not reach the FFT");
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    check_quiet("reset");
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    if (!busy) $fatal(1, "start in the first cycle after reset was lost");
    $display("reset in the FFT: outputs cleared, first-cycle start taken");

    // clear in the middle of collection
    c = cases[2];
    load_samples(c);
    set_cfg(c);
    stream_case(c, c.start_at + 3000, finished);
    if (finished || !busy) $fatal(1, "clear test did not reach collection");
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    check_quiet("clear");
    repeat (2000) begin
      @(negedge clk);
      if (busy || done) $fatal(1, "estimator restarted after clear");
    end
    $display("clear in collection: outputs cleared, stays idle");

    foreach (cases[k]) begin
      c = cases[k];
      load_samples(c);
      set_cfg(c);
      stream_case(c, -1, finished);
      check_case(c);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
