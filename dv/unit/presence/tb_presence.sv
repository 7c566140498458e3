// Presence detection behind the AGC: onset latency, noise-only false alarms, reset and clear.
module tb_presence;
  import bgm_pkg::*;

  localparam int WATCHDOG = 2500000;
  localparam int SLACK = 24;  // samples between a model decision and the RTL edge

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  bgm_fe_smp_t in_smp = '0;
  bgm_wcfg_t cfg = '0;
  logic agc_valid;
  bgm_ring_smp_t agc_smp;
  logic [15:0] gain;
  logic present;
  logic [15:0] latency;

  always #1 clk = ~clk;

  bgm_agc u_agc (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (clear),
      .i_cfg   (cfg),
      .i_freeze(1'b0),
      .i_valid (in_valid),
      .i_smp   (in_smp),
      .o_valid (agc_valid),
      .o_smp   (agc_smp),
      .o_gain  (gain)
  );

  bgm_presence u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_clear  (clear),
      .i_cfg    (cfg),
      .i_valid  (agc_valid),
      .i_smp    (agc_smp),
      .o_present(present),
      .o_latency(latency)
  );

  // RUN FILES
  string dir;
  int num_runs;
  int expected_latency;
  int kind;  // 0 noise only, 1 signal, 2 noise ramp with the AGC held
  int onset;
  int num;
  int num_changes;
  int change_at[$];
  int change_to[$];
  int smp_i[$];
  int smp_q[$];

  task automatic load_run(input int k);
    int fd;
    int a;
    int b;
    fd = $fopen($sformatf("%s/run_%0d.txt", dir, k), "r");
    if (fd == 0) $fatal(1, "cannot open run_%0d.txt", k);
    void'($fscanf(fd, "%d %d %d %d", kind, onset, num, num_changes));
    change_at = {};
    change_to = {};
    smp_i = {};
    smp_q = {};
    for (int j = 0; j < num_changes; j++) begin
      void'($fscanf(fd, "%d %d", a, b));
      change_at.push_back(a);
      change_to.push_back(b);
    end
    for (int j = 0; j < num; j++) begin
      void'($fscanf(fd, "%d %d", a, b));
      smp_i.push_back(a);
      smp_q.push_back(b);
    end
    $fclose(fd);
    cfg.agc_hold <= (kind == 2);
  endtask

  // MONITOR
  // Records the number of samples fed to the AGC at every edge of o_present.
  int sent = 0;
  bit checking = 1'b0;
  int cycle = 0;
  logic present_d = 1'b0;
  int edge_at[$];
  int edge_to[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    present_d <= present;
    if (rst_n && checking && present != present_d) begin
      edge_at.push_back(sent);
      edge_to.push_back(int'(present));
    end
  end

  // DRIVER
  task automatic drive(input int last, input int duty);
    for (int j = 0; j < last; j++) begin
      while ($urandom_range(
          99
      ) >= duty) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_smp.i <= 16'(smp_i[j]);
      in_smp.q <= 16'(smp_q[j]);
      @(posedge clk);
      sent = j + 1;
    end
    in_valid <= 1'b0;
    repeat (SLACK) @(posedge clk);
  endtask

  task automatic restart();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    repeat (2) @(posedge clk);
    if (present) $fatal(1, "present after clear");
    sent = 0;
    edge_at = {};
    edge_to = {};
    checking = 1'b1;
  endtask

  task automatic check_run(input int k);
    if (edge_at.size() != num_changes) begin
      $fatal(1, "run %0d: %0d edges of o_present, model has %0d", k, edge_at.size(), num_changes);
    end
    for (int j = 0; j < num_changes; j++) begin
      if (edge_to[j] != change_to[j] || edge_at[j] <= change_at[j] ||
          edge_at[j] > change_at[j] + SLACK) begin
        $fatal(1, "run %0d edge %0d: to %0d after %0d samples, model to %0d at sample %0d", k, j,
               edge_to[j], edge_at[j], change_to[j], change_at[j]);
      end
    end
    if (kind == 2) begin
      $display("run %2d: floor tracking on a noise ramp matches the model", k);
    end else if (kind == 1) begin
      if (num_changes == 0 || edge_at[0] < onset || edge_at[0] - onset > int'(latency)) begin
        $fatal(1, "run %0d: onset %0d not detected within %0d samples", k, onset, latency);
      end
      $display("run %2d: detected %0d samples after onset (limit %0d)", k, edge_at[0] - onset,
               latency);
    end else begin
      if (num_changes != 0) $fatal(1, "run %0d: false alarm", k);
      $display("run %2d: %0d noise samples, no alarm", k, num);
    end
  endtask

  // SEQUENCE
  initial begin
    int fd;
    int target;
    int attack;
    int decay;
    int window;
    int floor_shift;
    int thresh;
    int hyst;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen($sformatf("%s/runs.txt", dir), "r");
    if (fd == 0) $fatal(1, "cannot open runs.txt");
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        num_runs,
        target,
        attack,
        decay,
        window,
        floor_shift,
        thresh,
        hyst,
        expected_latency
    ));
    $fclose(fd);
    void'($urandom(77));
    cfg.agc_target  <= 12'(target);
    cfg.agc_attack  <= 4'(attack);
    cfg.agc_decay   <= 4'(decay);
    cfg.pres_window <= 4'(window);
    cfg.pres_floor  <= 4'(floor_shift);
    cfg.pres_thresh <= 8'(thresh);
    cfg.pres_hyst   <= 8'(hyst);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (int'(latency) != expected_latency) begin
      $fatal(1, "o_latency %0d, expected %0d", latency, expected_latency);
    end

    for (int k = 0; k < num_runs; k++) begin
      load_run(k);
      restart();
      drive(num, (k % 4 == 1) ? 40 : 100);
      check_run(k);
    end

    // reset while present, then the same run again
    load_run(0);
    restart();
    drive(change_at[0] + 2000, 100);
    if (!present) $fatal(1, "run 0: expected presence before the reset");
    checking = 1'b0;
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    if (present) $fatal(1, "present during reset");
    rst_n <= 1'b1;
    restart();
    drive(num, 100);
    check_run(0);

    // clear while present
    load_run(6);
    restart();
    drive(change_at[0] + 3000, 100);
    if (!present) $fatal(1, "run 6: expected presence before the clear");
    restart();
    drive(num, 100);
    check_run(6);

    $display("TEST PASSED");
    $finish;
  end

endmodule
