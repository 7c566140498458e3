// Bit-true test of input conditioning: DC removal, clip flags and burst detection.
module tb_cond_front;
  import bgm_pkg::*;

  localparam int WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic signed [IN_W-1:0] in_i = '0;
  logic signed [IN_W-1:0] in_q = '0;
  logic in_ovr = 1'b0;
  bgm_wcfg_t cfg = '0;
  logic out_valid;
  bgm_fe_smp_t out_smp;
  logic burst;
  logic burst_event;

  always #1 clk = ~clk;

  bgm_cond_front u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_cfg        (cfg),
      .i_valid      (in_valid),
      .i_i          (in_i),
      .i_q          (in_q),
      .i_ovr        (in_ovr),
      .o_valid      (out_valid),
      .o_smp        (out_smp),
      .o_burst      (burst),
      .o_burst_event(burst_event)
  );

  // FILES
  string dir;
  int num_seg;
  int seg_cfg[$][5];
  int stim[$][$][3];
  int expect_data[$][$][5];

  task automatic load_segment(input int k);
    int fd;
    int n;
    int c[5];
    int row[3];
    int e[5];
    int rows[$][3];
    int erows[$][5];
    fd = $fopen($sformatf("%s/stim_%0d.txt", dir, k), "r");
    if (fd == 0) $fatal(1, "cannot open stim_%0d.txt", k);
    void'($fscanf(fd, "%d %d %d %d %d %d", c[0], c[1], c[2], c[3], c[4], n));
    for (int j = 0; j < n; j++) begin
      void'($fscanf(fd, "%d %d %d", row[0], row[1], row[2]));
      rows.push_back(row);
    end
    $fclose(fd);
    fd = $fopen($sformatf("%s/exp_%0d.txt", dir, k), "r");
    if (fd == 0) $fatal(1, "cannot open exp_%0d.txt", k);
    for (int j = 0; j < n; j++) begin
      void'($fscanf(fd, "%d %d %d %d %d", e[0], e[1], e[2], e[3], e[4]));
      erows.push_back(e);
    end
    $fclose(fd);
    seg_cfg.push_back(c);
    stim.push_back(rows);
    expect_data.push_back(erows);
  endtask

  // MONITOR
  int cur = 0;
  int got = 0;
  bit checking = 1'b0;
  int cycle = 0;
  int events = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && burst_event && !out_valid) $fatal(1, "burst event without a sample");
    if (rst_n && out_valid) begin
      if (!checking) $fatal(1, "unexpected output at cycle %0d", cycle);
      if (got >= expect_data[cur].size()) $fatal(1, "segment %0d: extra output", cur);
      if (out_smp.i != 16'(expect_data[cur][got][0]) || out_smp.q != 16'(expect_data[cur][got][1])
          || out_smp.flags.ovr != expect_data[cur][got][2][0] || burst != expect_data[cur][got][3][0]
          || burst_event != expect_data[cur][got][4][0]) begin
        $fatal(1, "segment %0d sample %0d: got %0d %0d ovr %0b burst %0b event %0b, expected %p",
               cur, got, $signed(out_smp.i), $signed(out_smp.q), out_smp.flags.ovr, burst,
               burst_event, expect_data[cur][got]);
      end
      if ((out_smp.flags & ~bgm_flags_t'(1)) != '0) $fatal(1, "flag other than ovr set");
      if (burst_event) events++;
      got <= got + 1;
    end
  end

  // DRIVER
  task automatic drive(input int k, input int last, input int duty);
    for (int j = 0; j < last; j++) begin
      while ($urandom_range(
          99
      ) >= duty) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_i <= IN_W'(stim[k][j][0]);
      in_q <= IN_W'(stim[k][j][1]);
      in_ovr <= stim[k][j][2][0];
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic start_segment(input int k);
    cfg.dc_shift <= 4'(seg_cfg[k][0]);
    cfg.dc_bypass <= seg_cfg[k][1][0];
    cfg.burst_count <= 16'(seg_cfg[k][2]);
    cfg.burst_window <= 16'(seg_cfg[k][3]);
    cfg.dlog2 <= 3'(seg_cfg[k][4]);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    cur      = k;
    got      = 0;
    checking = 1'b1;
  endtask

  task automatic run_segment(input int k, input int duty);
    start_segment(k);
    drive(k, stim[k].size(), duty);
    if (got != stim[k].size()) $fatal(1, "segment %0d: %0d outputs", k, got);
    $display("segment %0d duty %0d%%: %0d samples match", k, duty, got);
  endtask

  // SEQUENCE
  initial begin
    int fd;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen($sformatf("%s/segments.txt", dir), "r");
    if (fd == 0) $fatal(1, "cannot open segments.txt");
    void'($fscanf(fd, "%d", num_seg));
    $fclose(fd);
    for (int k = 0; k < num_seg; k++) load_segment(k);
    void'($urandom(99));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int k = 0; k < num_seg; k++) begin
      run_segment(k, 100);
      run_segment(k, 55);
    end
    if (events == 0) $fatal(1, "no burst event seen");

    // reset in the middle of the clipping burst, then the segment again from the start
    start_segment(1);
    drive(1, 700, 100);
    checking = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (burst || out_valid) $fatal(1, "outputs active in reset");
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    run_segment(1, 80);

    // clear in the middle of the clipping burst
    start_segment(1);
    drive(1, 700, 100);
    if (!burst) $fatal(1, "burst expected before the clear");
    checking = 1'b0;
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    if (burst || out_valid) $fatal(1, "outputs active after clear");
    run_segment(1, 100);

    $display("TEST PASSED");
    $finish;
  end

endmodule
