// Gate-level check that the control outputs are known once reset is released from an unknown state.

`timescale 1ps / 1ps

module tb_bgm_xreset;
  localparam int HALF_PERIOD_PS = 1389;  // 360 MHz
  localparam int RESET_CYCLES = 8;  // as in the top-level testbench
  localparam int CHECK_CYCLES = 64;

  logic        clk;
  logic        rst_n;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        tvalid;
  logic [31:0] tdata;
  logic        tlast;
  logic [15:0] tuser;
  logic        irq;
  int          errors;

  // DUT
  // Every input is driven to a known value from time zero, so only the state starts unknown.
  bgm_top dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_smp_valid(1'b0),
      .i_smp_i    (12'd0),
      .i_smp_q    (12'd0),
      .i_smp_ovr  (1'b0),
      .i_psel     (1'b0),
      .i_penable  (1'b0),
      .i_pwrite   (1'b0),
      .i_paddr    (12'd0),
      .i_pwdata   (32'd0),
      .i_pstrb    (4'd0),
      .i_pprot    (3'd0),
      .o_pready   (pready),
      .o_prdata   (prdata),
      .o_pslverr  (pslverr),
      .o_tvalid   (tvalid),
      .i_tready   (1'b1),
      .o_tdata    (tdata),
      .o_tlast    (tlast),
      .o_tuser    (tuser),
      .o_irq      (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  // CHECK
  task automatic check_known(input int cycle);
    logic [4:0] control;
    control = {pready, pslverr, tvalid, tlast, irq};
    if ((^control) === 1'bx) begin
      $display("cycle %0d after reset: o_pready %b o_pslverr %b o_tvalid %b o_tlast %b o_irq %b",
               cycle, pready, pslverr, tvalid, tlast, irq);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD_PS / 2) rst_n = 1'b1;
    check_known(-1);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(HALF_PERIOD_PS / 2);
      check_known(cycle);
    end
    if (errors == 0) begin
      $display("XRESET PASSED: control outputs known for %0d cycles after reset", CHECK_CYCLES);
    end else begin
      $display("XRESET FAILED: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end
endmodule
