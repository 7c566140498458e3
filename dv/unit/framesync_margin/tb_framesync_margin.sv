// Testbench of the search margin against the division written in the specification.
module tb_framesync_margin;

  logic        clk = 1'b0;
  logic        rst_n;
  logic [15:0] latency;
  logic [31:0] ratio;
  logic [15:0] margin;
  int          errors = 0;
  int          checks = 0;

  localparam logic [31:0] RATIOS[6] = '{32'h4000_0000, 32'h4800_0000, 32'h5A00_0000,
                                       32'h6000_0000, 32'h7FFF_FFFF, 32'hFFFF_FFFF};

  always #1 clk = ~clk;

  bgm_framesync_margin dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_latency     (latency),
      .i_farrow_ratio(ratio),
      .o_margin      (margin)
  );

  function automatic logic [15:0] expected(input logic [15:0] lat, input logic [31:0] r);
    longint unsigned q;
    if (r == '0) return '1;
    q = ((longint'(lat) + 16) << 27) / longint'(r);
    return (q > 64'hFFFF) ? 16'hFFFF : 16'(q);
  endfunction

  // A new pair is settled within two rounds of 17 clocks, and the output must then hold
  task automatic check(input logic [15:0] lat, input logic [31:0] r);
    latency = lat;
    ratio   = r;
    repeat (34) @(posedge clk);
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      if (margin !== expected(lat, r)) begin
        errors++;
        if (errors < 10)
          $display("latency %0d ratio %h: margin %0d, expected %0d", lat, r, margin,
                   expected(lat, r));
      end
    end
    checks++;
  endtask

  initial begin
    rst_n   = 1'b0;
    latency = 16'd2064;
    ratio   = 32'h4000_0000;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (margin !== 16'hFFFF) begin
      errors++;
      $display("margin %0d in reset", margin);
    end
    rst_n = 1'b1;

    // every window at 4, 4.5, 5.625, 6 and 8 samples per bit, and near both ends of the range
    for (int w = 4; w <= 14; w++) begin
      foreach (RATIOS[i]) check(16'((1 << (w + 1)) + 16), RATIOS[i]);
    end

    // saturation and a zero ratio
    check(16'd32784, 32'h0000_1000);
    check(16'd32784, 32'h0000_0000);
    check(16'd2064, 32'h0200_0000);

    // random pairs, changed in mid-round
    for (int n = 0; n < 300; n++) begin
      repeat ($urandom_range(0, 16)) @(posedge clk);
      check(16'($urandom_range(0, 32784)), $urandom_range(32'h0100_0000, 32'hFFFF_FFFF));
    end

    if (checks < 360) $fatal(1, "only %0d checks ran", checks);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("%0d settings checked", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
