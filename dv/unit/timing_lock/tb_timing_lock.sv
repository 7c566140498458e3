module tb_timing_lock;
  import bgm_pkg::*;

  localparam int MAX_SAMPLES = 16384;
  localparam int MAX_SEGMENTS = 32;
  localparam int SETTLE = 16;  // idle clocks before a segment's lock state is read
  localparam int WATCHDOG = 100_000;
  localparam int WINDOW = 4;  // bits per window as 2^WINDOW, as in gen.py
  localparam int SEGMENT_LEN = 6 * (4 << WINDOW);
  localparam int LINES_SEGMENT = 4;  // equal lines in phase, locks at the nominal thresholds
  localparam int FAIL_SEGMENT = 6;  // lines a quarter turn apart, fails the phase test
  localparam bit HALF_CASES[2] = '{1'b0, 1'b1};

  logic clk;
  logic rst_n;
  logic clear;
  logic hold;
  logic short;
  logic valid;
  logic strobe;
  logic signed [15:0] re;
  logic signed [15:0] im;
  logic [15:0] mag;
  bgm_lock_cfg_t cfg;
  logic lock;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  bgm_timing_lock dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (clear),
      .i_valid (valid),
      .i_hold  (hold),
      .i_short (short),
      .i_strobe(strobe),
      .i_re    (re),
      .i_im    (im),
      .i_mag   (mag),
      .i_cfg   (cfg),
      .o_lock  (lock)
  );

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

  // STIMULUS FILES
  string dir;
  int sample_re[MAX_SAMPLES];
  int sample_im[MAX_SAMPLES];
  int sample_mag[MAX_SAMPLES];
  int num_samples;

  typedef struct {
    int length;
    int on;
    int off;
    int window;
    int gaps;  // percentage of idle clocks
    int event_code;  // 1 reset, 2 clear, before sample offset event_at
    int event_at;
    int lock;
    int never;  // lock must not be set anywhere in the segment
    int keep;  // lock must not fall anywhere in the segment
  } segment_t;

  segment_t segments[MAX_SEGMENTS];
  int num_segments;

  function automatic int open_file(input string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    return fd;
  endfunction

  task automatic load();
    int fd;
    int a;
    int b;
    int c;
    segment_t s;
    fd = open_file("samples.txt");
    num_samples = 0;
    while ($fscanf(
        fd, "%d %d %d", a, b, c
    ) == 3) begin
      if (num_samples == MAX_SAMPLES) $fatal(1, "too many samples");
      sample_re[num_samples] = a;
      sample_im[num_samples] = b;
      sample_mag[num_samples] = c;
      num_samples++;
    end
    $fclose(fd);
    fd = open_file("segments.txt");
    num_segments = 0;
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        s.length,
        s.on,
        s.off,
        s.window,
        s.gaps,
        s.event_code,
        s.event_at,
        s.lock,
        s.never,
        s.keep
    ) == 10) begin
      if (num_segments == MAX_SEGMENTS) $fatal(1, "too many segments");
      segments[num_segments] = s;
      num_segments++;
    end
    $fclose(fd);
  endtask

  // DRIVER
  task automatic idle(input int clocks);
    valid  <= 1'b0;
    strobe <= 1'b0;
    repeat (clocks) @(posedge clk);
  endtask

  task automatic drive(input int index, input int gaps);
    while ($urandom_range(99) < gaps) idle(1);
    valid  <= 1'b1;
    strobe <= (index % 4 == 0);
    re     <= 16'(sample_re[index]);
    im     <= 16'(sample_im[index]);
    mag    <= 16'(sample_mag[index]);
    @(posedge clk);
  endtask

  // A reset or clear in mid-traffic drops the lock at once.
  task automatic interrupt(input int code, input int index);
    idle(1);
    if (code == 1) begin
      rst_n <= 1'b0;
      idle(3);
      rst_n <= 1'b1;
    end else begin
      clear <= 1'b1;
      idle(1);
      clear <= 1'b0;
    end
    idle(1);
    if (lock !== 1'b0)
      $fatal(1, "sample %0d: lock held through %s", index, code == 1 ? "reset" : "clear");
  endtask

  // NO SET ON NOISE, NO FALL IN A KEPT SEGMENT
  logic watch_never = 1'b0;
  logic watch_keep = 1'b0;
  logic lock_before;
  int lock_sets;
  int lock_falls;

  always @(posedge clk) begin
    lock_before <= lock;
    if (watch_never && lock && !lock_before) lock_sets++;
    if (watch_keep && !lock && lock_before) lock_falls++;
  end

  // SEQUENCE
  initial begin
    int    index;
    logic  lock_held;
    string note;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    load();
    void'($urandom(20261220));
    rst_n  = 1'b0;
    clear  = 1'b0;
    hold   = 1'b0;
    short  = 1'b0;
    valid  = 1'b0;
    strobe = 1'b0;
    re     = '0;
    im     = '0;
    mag    = '0;
    cfg    = '0;
    idle(4);
    rst_n <= 1'b1;
    idle(2);
    if (lock !== 1'b0) $fatal(1, "lock set after reset");

    index = 0;
    for (int k = 0; k < num_segments; k++) begin
      cfg <= '{on: 8'(segments[k].on), off: 8'(segments[k].off), window: 4'(segments[k].window)};
      watch_never = segments[k].never != 0;
      watch_keep  = segments[k].keep != 0;
      lock_sets   = 0;
      lock_falls  = 0;
      for (int n = 0; n < segments[k].length; n++) begin
        if (segments[k].event_code != 0 && n == segments[k].event_at) begin
          interrupt(segments[k].event_code, index);
        end
        drive(index, segments[k].gaps);
        index++;
      end
      idle(SETTLE);
      watch_never = 1'b0;
      watch_keep  = 1'b0;
      if (lock_sets != 0) $fatal(1, "segment %0d: lock set %0d times on noise", k, lock_sets);
      if (lock_falls != 0) $fatal(1, "segment %0d: lock fell %0d times", k, lock_falls);
      if (lock !== segments[k].lock[0]) begin
        $fatal(1, "segment %0d (on %0d, off %0d): lock %b, expected %0d", k, segments[k].on,
               segments[k].off, lock, segments[k].lock);
      end
      note = "";
      if (segments[k].never != 0) note = ", never set";
      if (segments[k].keep != 0) note = ", never fell";
      $display("segment %2d: on %3d off %3d gaps %2d%%: lock %b%s", k, segments[k].on,
               segments[k].off, segments[k].gaps, lock, note);
    end
    if (index != num_samples) $fatal(1, "%0d samples driven, %0d in the file", index, num_samples);

    // HOLD
    // Every segment is driven again under a hold, so the samples would both set and clear lock.
    hold <= 1'b1;
    idle(1);
    lock_held = lock;
    for (int n = 0; n < num_samples; n++) begin
      drive(n, 0);
      if (lock !== lock_held) $fatal(1, "sample %0d: lock changed during a hold", n);
    end
    idle(SETTLE);
    if (lock !== lock_held) $fatal(1, "lock changed at the end of a hold");
    hold <= 1'b0;
    $display("hold: lock kept at %b over %0d samples", lock_held, num_samples);

    // WINDOW CHANGE
    // A shorter window applied while the count is past its end must still end windows. Lock is
    // set on segment LINES_SEGMENT, the window shrinks 12 bits into a window, and segment
    // FAIL_SEGMENT, whose lines fail the phase test, must then drop it.
    clear <= 1'b1;
    idle(1);
    clear <= 1'b0;
    cfg <= '{on: 8'(segments[LINES_SEGMENT].on), off: 8'(segments[LINES_SEGMENT].off), window: 4'(WINDOW)};
    idle(1);
    repeat (2) for (int n = 0; n < SEGMENT_LEN; n++) drive(LINES_SEGMENT * SEGMENT_LEN + n, 0);
    idle(SETTLE);
    if (lock !== 1'b1) $fatal(1, "window change: no lock on segment %0d", LINES_SEGMENT);
    for (int n = 0; n < 48; n++) drive(LINES_SEGMENT * SEGMENT_LEN + n, 0);
    cfg.window <= 4'(WINDOW - 1);
    for (int n = 0; n < SEGMENT_LEN / 2; n++) drive(FAIL_SEGMENT * SEGMENT_LEN + n, 0);
    idle(SETTLE);
    if (lock !== 1'b0) $fatal(1, "window change: lock kept after a shorter window was applied");
    $display("window change: lock dropped after the window shrank past the count");

    // HALF WINDOWS
    // After a clear, lines set lock at the end of the first window: a half window with i_short.
    foreach (HALF_CASES[c]) begin
      int strobes;
      clear <= 1'b1;
      idle(1);
      clear <= 1'b0;
      short <= HALF_CASES[c];
      cfg <= '{on: 8'(segments[LINES_SEGMENT].on), off: 8'(segments[LINES_SEGMENT].off), window: 4'(WINDOW)};
      idle(1);
      strobes = 0;
      for (int n = 0; n < SEGMENT_LEN && lock !== 1'b1; n++) begin
        drive(LINES_SEGMENT * SEGMENT_LEN + n, 0);
        if (strobe) strobes++;
      end
      $display("half windows %0d: lock set after %0d strobes", HALF_CASES[c], strobes);
      if (lock !== 1'b1 || strobes < (1 << (WINDOW - int'(HALF_CASES[c]))) ||
          strobes > (1 << (WINDOW - int'(HALF_CASES[c]))) + 4)
        $fatal(1, "half windows %0d: lock not set at the end of the first window", HALF_CASES[c]);
    end
    short <= 1'b0;

    $display("TEST PASSED");
    $finish;
  end

endmodule
