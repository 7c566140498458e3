// Bit-true test of the decimator against the Python model at every ratio.
module tb_decim;
  import bgm_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int NUM_D = 7;
  localparam bgm_flags_t ALLOWED_FLAGS = '{ovr: 1'b1, epoch: 1'b1, default: 1'b0};

  logic clk;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic epoch = 1'b0;
  logic in_valid = 1'b0;
  bgm_wcfg_t cfg = '0;
  bgm_fe_smp_t in_smp = '0;
  logic out_valid;
  bgm_fe_smp_t out_smp;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  bgm_decim u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(clear),
      .i_cfg  (cfg),
      .i_epoch(epoch),
      .i_valid(in_valid),
      .i_smp  (in_smp),
      .o_valid(out_valid),
      .o_smp  (out_smp)
  );

  // STIMULUS AND EXPECTED DATA
  string dir;
  int stim[NUM_D][$][3];
  int expect_data[NUM_D][$][3];

  task automatic load(input string name, input int d, output int rows[$][3]);
    int fd;
    int head_d;
    int count;
    int a;
    int b;
    int c;
    fd = $fopen($sformatf("%s/%s_%0d.txt", dir, name, d), "r");
    if (fd == 0) $fatal(1, "cannot open %s_%0d.txt", name, d);
    void'($fscanf(fd, "%d %d", head_d, count));
    if (head_d != d) $fatal(1, "%s_%0d.txt holds D=2^%0d", name, d, head_d);
    rows = {};
    for (int k = 0; k < count; k++) begin
      void'($fscanf(fd, "%d %d %d", a, b, c));
      rows.push_back('{a, b, c});
    end
    $fclose(fd);
  endtask

  // OUTPUT MONITOR
  int cur_d = 0;
  int got;
  bit checking = 1'b0;
  bit epoch_armed;
  int epoch_seen;
  int cycle;

  initial begin
    got = 0;
    epoch_armed = 1'b0;
    epoch_seen = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && out_valid) begin
      if (!checking) $fatal(1, "unexpected output at cycle %0d", cycle);
      if (got >= expect_data[cur_d].size()) $fatal(1, "D=%0d: extra output %0d", 1 << cur_d, got);
      if (out_smp.i != 16'(expect_data[cur_d][got][0]) || out_smp.q != 16'(expect_data[cur_d][got][1]) ||
          out_smp.flags.ovr != expect_data[cur_d][got][2][0]) begin
        $fatal(1, "D=%0d output %0d: got %0d %0d %0d, expected %0d %0d %0d", 1 << cur_d, got,
               out_smp.i, out_smp.q, out_smp.flags.ovr, expect_data[cur_d][got][0],
               expect_data[cur_d][got][1], expect_data[cur_d][got][2]);
      end
      if (out_smp.flags.epoch != epoch_armed) begin
        $fatal(1, "D=%0d output %0d: epoch flag %0b, expected %0b", 1 << cur_d, got,
               out_smp.flags.epoch, epoch_armed);
      end
      if (out_smp.flags.epoch) epoch_seen <= epoch_seen + 1;
      if ((out_smp.flags & ~ALLOWED_FLAGS) != '0) begin
        $fatal(1, "unexpected flag set");
      end
      got <= got + 1;
    end
    // An epoch pulse marks the first output loaded after the pulse.
    if (!rst_n || clear) begin
      epoch_armed <= 1'b0;
    end else begin
      epoch_armed <= epoch || (epoch_armed && !out_valid);
    end
  end

  // COMPENSATION FILTER DELAY LINE
  // The OR over the span hides the order in which flags move along the line, so every tap of the
  // droop-compensating filter is compared with a copy of that filter's own input history.
  localparam int COMP_TAPS = 13;
  localparam bgm_flags_t SPAN_FLAGS = '{
      ovr: 1'b1,
      gap: 1'b1,
      lowq: 1'b1,
      parity: 1'b1,
      excursion: 1'b1,
      default: 1'b0
  };

  bgm_fe_smp_t comp_history[COMP_TAPS];
  int comp_fill;

  initial comp_fill = 0;

  always @(posedge clk) begin
    if (comp_fill >= COMP_TAPS) begin
      for (int k = 0; k < COMP_TAPS; k++) begin
        if (u_dut.u_comp.u_front.line_i_r[k] != comp_history[k].i ||
            u_dut.u_comp.u_front.line_q_r[k] != comp_history[k].q ||
            u_dut.u_comp.u_front.line_flags_r[k] != comp_history[k].flags) begin
          $fatal(1, "cycle %0d: compensation filter tap %0d holds %0d %0d %h, expected %0d %0d %h",
                 cycle, k, int'(u_dut.u_comp.u_front.line_i_r[k]),
                 int'(u_dut.u_comp.u_front.line_q_r[k]), u_dut.u_comp.u_front.line_flags_r[k],
                 int'(comp_history[k].i), int'(comp_history[k].q), comp_history[k].flags);
        end
      end
    end
    if (u_dut.u_comp.i_valid) begin
      comp_history[0] <= '{
          i: u_dut.u_comp.i_smp.i,
          q: u_dut.u_comp.i_smp.q,
          flags: u_dut.u_comp.i_smp.flags & SPAN_FLAGS
      };
      for (int k = 1; k < COMP_TAPS; k++) comp_history[k] <= comp_history[k-1];
      comp_fill <= comp_fill + 1;
    end
  end

  // DRIVER
  task automatic drive(input int d, input int first, input int last, input int duty);
    if (d < 0 || d >= NUM_D) $fatal(1, "no stimulus for D=2^%0d", d);
    for (int k = first; k < last; k++) begin
      while ($urandom_range(
          99
      ) >= duty) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_smp.i <= 16'(stim[d][k][0]);
      in_smp.q <= 16'(stim[d][k][1]);
      in_smp.flags <= '0;
      in_smp.flags.ovr <= stim[d][k][2][0];
      @(posedge clk);
    end
    in_valid <= 1'b0;
  endtask

  task automatic idle(input int cycles);
    in_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // The clear restarts the filters when the ratio does not change.
  task automatic start_case(input int d, input bit with_epoch);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    cfg.dlog2 <= 3'(d);
    epoch <= with_epoch;
    @(posedge clk);
    epoch <= 1'b0;
    idle(3);
    cur_d    = d;
    got      = 0;
    checking = 1'b1;
  endtask

  task automatic run_case(input int d, input int duty, input bit with_epoch);
    int marks_before;
    marks_before = epoch_seen;
    start_case(d, with_epoch);
    drive(d, 0, stim[d].size(), duty);
    idle(80 * (1 << d) + 100);
    if (got != expect_data[d].size()) begin
      $fatal(1, "D=%0d: %0d outputs, expected %0d", 1 << d, got, expect_data[d].size());
    end
    if (with_epoch && epoch_seen != marks_before + 1)
      $fatal(1, "D=%0d: epoch not marked once", 1 << d);
    $display("D=%2d duty %3d%%: %0d outputs match", 1 << d, duty, got);
  endtask

  // No stale output may leave after a flush, reset or clear.
  task automatic expect_quiet(input int cycles);
    checking = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // The old stream stops a few samples into a CIC group, so the phase count is past the end of
  // the smaller group when the ratio drops. The new stream follows without a clear.
  task automatic lower_mid_group(input int from, input int to);
    int marks_before;
    start_case(from, 1'b0);
    drive(from, 0, stim[from].size() / 2 + 5, 80);
    cfg.dlog2 <= 3'(to);
    repeat (2) @(posedge clk);
    expect_quiet(40);

    marks_before = epoch_seen;
    epoch <= 1'b1;
    @(posedge clk);
    epoch <= 1'b0;
    cur_d    = to;
    got      = 0;
    checking = 1'b1;
    drive(to, 0, stim[to].size(), 90);
    idle(80 * (1 << to) + 100);
    if (got != expect_data[to].size()) begin
      $fatal(1, "D=%0d after D=%0d: %0d outputs, expected %0d", 1 << to, 1 << from, got,
             expect_data[to].size());
    end
    if (epoch_seen != marks_before + 1) $fatal(1, "D=%0d: epoch not marked once", 1 << to);
    $display("D=%2d after D=%2d: %0d outputs match", 1 << to, 1 << from, got);
  endtask

  // SEQUENCE
  initial begin
    int half;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    for (int d = 0; d < NUM_D; d++) begin
      load("stim", d, stim[d]);
      load("exp", d, expect_data[d]);
    end
    void'($urandom(1234));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // every ratio, full rate and with gaps
    for (int d = 0; d < NUM_D; d++) begin
      run_case(d, 100, d == 3);
      run_case(d, 60, d == 5);
    end

    // change of ratio in mid-traffic flushes the old one
    start_case(3, 1'b0);
    half = stim[3].size() / 2;
    drive(3, 0, half, 80);
    cfg.dlog2 <= 3'd2;
    repeat (2) @(posedge clk);
    expect_quiet(40);
    run_case(2, 90, 1'b1);

    // lower ratio in mid-group, within the CIC and out of it
    lower_mid_group(5, 3);
    lower_mid_group(4, 2);

    // reset in mid-traffic
    start_case(4, 1'b0);
    drive(4, 0, stim[4].size() / 2, 100);
    rst_n <= 1'b0;
    checking = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    expect_quiet(40);
    run_case(4, 100, 1'b0);

    // clear in mid-traffic, at D = 64 and at D = 1
    start_case(6, 1'b0);
    drive(6, 0, stim[6].size() / 2, 100);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    checking = 1'b0;
    expect_quiet(60);
    run_case(6, 100, 1'b0);
    start_case(0, 1'b0);
    drive(0, 0, 200, 100);
    clear <= 1'b1;
    in_valid <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    in_valid <= 1'b0;
    @(posedge clk);
    expect_quiet(10);
    run_case(0, 70, 1'b1);

    $display("TEST PASSED");
    $finish;
  end

endmodule
