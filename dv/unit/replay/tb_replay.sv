// Unit test of the replay ring at full depth and at a small depth.
module tb_replay;

  localparam int CYCLE_LIMIT = 6_000_000;

  logic clk;
  logic done_full;
  logic done_small;

  tb_replay_env #(
      .DEPTH (65536),
      .SEED  (11),
      .PHASES(8)
  ) u_full (
      .i_clk (clk),
      .o_done(done_full)
  );

  tb_replay_env #(
      .DEPTH (256),
      .SEED  (5),
      .PHASES(120)
  ) u_small (
      .i_clk (clk),
      .o_done(done_small)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // WATCHDOG
  initial begin
    int cycle;
    cycle = 0;
    while (!(done_full && done_small)) begin
      @(posedge clk);
      cycle++;
      if (cycle >= CYCLE_LIMIT) begin
        $fatal(1, "watchdog: test did not finish in %0d cycles", CYCLE_LIMIT);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
