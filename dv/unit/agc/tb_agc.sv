// Bit-true test of the AGC: level steps, burst freeze, hold, reset and clear.
module tb_agc;
  import bgm_pkg::*;

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic freeze = 1'b0;
  logic in_valid = 1'b0;
  bgm_fe_smp_t in_smp = '0;
  bgm_wcfg_t cfg = '0;
  logic out_valid;
  bgm_ring_smp_t out_smp;
  logic [15:0] gain;

  always #1 clk = ~clk;

  bgm_agc u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (clear),
      .i_cfg   (cfg),
      .i_freeze(freeze),
      .i_valid (in_valid),
      .i_smp   (in_smp),
      .o_valid (out_valid),
      .o_smp   (out_smp),
      .o_gain  (gain)
  );

  // FILES
  string dir;
  int target;
  int attack;
  int decay;
  int num;
  int final_gain;
  int stim[$][4];
  int expect_data[$][4];

  task automatic load();
    int fd;
    int r  [4];
    fd = $fopen($sformatf("%s/stim.txt", dir), "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    void'($fscanf(fd, "%d %d %d %d %d", target, attack, decay, num, final_gain));
    for (int k = 0; k < num; k++) begin
      void'($fscanf(fd, "%d %d %d %d", r[0], r[1], r[2], r[3]));
      stim.push_back(r);
    end
    $fclose(fd);
    fd = $fopen($sformatf("%s/exp.txt", dir), "r");
    if (fd == 0) $fatal(1, "cannot open exp.txt");
    for (int k = 0; k < num; k++) begin
      void'($fscanf(fd, "%d %d %d %d", r[0], r[1], r[2], r[3]));
      expect_data.push_back(r);
    end
    $fclose(fd);
  endtask

  // MONITOR
  int got = 0;
  bit checking = 1'b0;
  int cycle = 0;
  logic [15:0] gain_prev;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    gain_prev <= gain;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
    if (rst_n && (freeze || cfg.agc_hold) && $past(
            freeze || cfg.agc_hold
        ) && gain != gain_prev) begin
      $fatal(1, "gain moved while frozen at cycle %0d", cycle);
    end
    if (rst_n && out_valid) begin
      if (!checking) $fatal(1, "unexpected output at cycle %0d", cycle);
      if (got >= num) $fatal(1, "extra output");
      if ($signed(
              out_smp.i
          ) != expect_data[got][0] || $signed(
              out_smp.q
          ) != expect_data[got][1] || out_smp.flags.ovr != expect_data[got][2][0]) begin
        $fatal(1, "sample %0d: got %0d %0d ovr %0b, expected %p", got, $signed(out_smp.i),
               $signed(out_smp.q), out_smp.flags.ovr, expect_data[got]);
      end
      got <= got + 1;
    end
  end

  // DRIVER
  task automatic drive(input int last, input int duty);
    for (int k = 0; k < last; k++) begin
      // Code 4 is a freeze pulse in the gap before the sample only.
      freeze <= stim[k][3][0] || stim[k][3][2];
      cfg.agc_hold <= stim[k][3][1];
      if (stim[k][3][2]) begin
        in_valid <= 1'b0;
        @(posedge clk);
        freeze <= 1'b0;
      end
      while ($urandom_range(
          99
      ) >= duty) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_smp.i <= 16'(stim[k][0]);
      in_smp.q <= 16'(stim[k][1]);
      in_smp.flags <= '0;
      in_smp.flags.ovr <= stim[k][2][0];
      @(posedge clk);
    end
    in_valid <= 1'b0;
    freeze <= 1'b0;
    cfg.agc_hold <= 1'b0;
    repeat (20) @(posedge clk);
  endtask

  task automatic restart();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    if (gain != 16'h0400) $fatal(1, "gain not back to one after clear");
    got      = 0;
    checking = 1'b1;
  endtask

  task automatic run(input int duty);
    restart();
    drive(num, duty);
    if (got != num) $fatal(1, "%0d outputs, expected %0d", got, num);
    if (gain != 16'(final_gain)) $fatal(1, "final gain %0d, expected %0d", gain, final_gain);
    $display("duty %0d%%: %0d samples match, gain 0x%04h", duty, got, gain);
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    load();
    void'($urandom(5));
    cfg.agc_target <= 12'(target);
    cfg.agc_attack <= 4'(attack);
    cfg.agc_decay  <= 4'(decay);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run(100);
    run(30);

    // reset in mid-traffic
    restart();
    drive(num / 2, 100);
    checking = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (out_valid) $fatal(1, "output valid in reset");
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (gain != 16'h0400) $fatal(1, "gain not back to one after reset");
    run(100);

    // clear in mid-traffic, with samples still in the pipeline
    restart();
    drive(num / 3, 100);
    run(70);

    $display("TEST PASSED");
    $finish;
  end

endmodule
