// Top-level testbench of the demodulator, driven from a case folder written by the model.

module tb_bgm_top;
  import bgm_pkg::*;
  import bgm_tb_pkg::*;

  localparam int HALF_PERIOD_PS = 1389;  // 360 MHz
  localparam longint WATCHDOG_MARGIN = 200_000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  bgm_tb_if tb_if (.clk(clk));

  // DUT
  bgm_top dut (
      .i_clk      (clk),
      .i_rst_n    (tb_if.rst_n),
      .i_smp_valid(tb_if.smp_valid),
      .i_smp_i    (tb_if.smp_i),
      .i_smp_q    (tb_if.smp_q),
      .i_smp_ovr  (tb_if.smp_ovr),
      .i_psel     (tb_if.psel),
      .i_penable  (tb_if.penable),
      .i_pwrite   (tb_if.pwrite),
      .i_paddr    (tb_if.paddr),
      .i_pwdata   (tb_if.pwdata),
      .i_pstrb    (tb_if.pstrb),
      .i_pprot    (tb_if.pprot),
      .o_pready   (tb_if.pready),
      .o_prdata   (tb_if.prdata),
      .o_pslverr  (tb_if.pslverr),
      .o_tvalid   (tb_if.tvalid),
      .i_tready   (tb_if.tready),
      .o_tdata    (tb_if.tdata),
      .o_tlast    (tb_if.tlast),
      .o_tuser    (tb_if.tuser),
      .o_irq      (tb_if.irq)
  );

  assign tb_if.ring_rd_index = dut.probe_ring_rd_index;
  assign tb_if.ring_wr_index = dut.probe_ring_wr_index;

  // COVER POINTS
  bgm_tb_cover cover_points (
      .clk          (clk),
      .tb_if        (tb_if),
      .ring_rd_index(dut.probe_ring_rd_index)
  );

  // TEST
  bgm_env env;
  longint cycles;
  longint watchdog;

  initial begin
    string dir;
    int unsigned seed;
    cycles   = 0;
    watchdog = 0;

    // Draw a random scenario for the model instead of running a case
    if ($value$plusargs("draw=%d", seed)) begin
      automatic bgm_tb_scenario_pkg::bgm_scenario scenario;
      automatic string path;
      scenario = new(seed);
      if (!$value$plusargs("scenario=%s", path)) path = "scenario.json";
      if (scenario.randomize() == 0) $fatal(1, "scenario %0d: randomize() failed", seed);
      scenario.show();
      scenario.write_json(path);
      $display("scenario %0d written to %s", seed, path);
      $finish;
    end else begin
      if (!$value$plusargs("case=%s", dir)) dir = ".";
      env = new(dir, tb_if);
      watchdog = env.tc.samples + longint'(env.tc.drain) + WATCHDOG_MARGIN;
      env.run();
      $display("TEST PASSED");
      $finish;
    end
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (watchdog != 0 && cycles > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycles);
  end

  // PHASE PROBE DUMP
  int phase_fd = 0;

  initial begin
    string path;
    if ($value$plusargs("phase_dump=%s", path)) phase_fd = $fopen(path, "wb");
  end

  always @(posedge clk) begin
    if (phase_fd != 0 && dut.probe_nco_phase_valid) begin
      $fwrite(phase_fd, "%u%u", dut.probe_ring_rd_index[31:0], dut.probe_nco_phase);
    end
  end

  // ASSERTIONS
  logic rst_n_d;  // reset as the DUT saw it at the previous edge

  initial rst_n_d = 1'b1;

  always @(posedge clk) rst_n_d <= tb_if.rst_n;

  property p_axis_hold;
    @(posedge clk) disable iff (!tb_if.rst_n)
      tb_if.tvalid && !tb_if.tready |=> tb_if.tvalid && $stable(
        tb_if.tdata
    ) && $stable(
        tb_if.tlast
    ) && $stable(
        tb_if.tuser
    );
  endproperty

  a_axis_hold :
  assert property (p_axis_hold)
  else $fatal(1, "AXI4-Stream beat changed or dropped before TREADY");

  a_axis_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n) !$isunknown(tb_if.tvalid))
  else $fatal(1, "TVALID unknown");

  a_axis_reset :
  assert property (@(posedge clk) !rst_n_d |-> !tb_if.tvalid)
  else $fatal(1, "TVALID high in reset or in the first cycle after it");

  a_apb_reset :
  assert property (@(posedge clk) !rst_n_d |-> !tb_if.pready)
  else $fatal(1, "PREADY high in reset or in the first cycle after it");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n_d |-> !tb_if.irq)
  else $fatal(1, "IRQ high in reset");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!tb_if.rst_n)
                                tb_if.psel && tb_if.penable && tb_if.pready && !tb_if.pwrite
                                |-> !$isunknown(
      tb_if.prdata
  ))
  else $fatal(1, "APB read data unknown");
endmodule
