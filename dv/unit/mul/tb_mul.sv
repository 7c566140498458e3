// Self-checking bench for bgm_mul against the simulator's own signed multiply.
module tb_mul;

  localparam int RANDOM_PAIRS = 200000;

  // WIDTHS UNDER TEST
  // The C0 filter and equalizer products, the estimator's chain product in full and cut to its low
  // bits, and the smallest legal case
  logic signed [16:0] a_17;
  logic signed [15:0] b_16;
  logic signed [32:0] p_17x16;
  logic signed [18:0] a_19;
  logic signed [19:0] b_20;
  logic signed [38:0] p_19x20;
  logic signed [25:0] p_19x20_low;
  logic signed [ 3:0] a_4;
  logic signed [ 3:0] b_4;
  logic signed [ 7:0] p_4x4;

  bgm_mul #(
      .A_W(17),
      .B_W(16)
  ) u_mul_17x16 (
      .i_a(a_17),
      .i_b(b_16),
      .o_p(p_17x16)
  );

  bgm_mul #(
      .A_W(19),
      .B_W(20)
  ) u_mul_19x20 (
      .i_a(a_19),
      .i_b(b_20),
      .o_p(p_19x20)
  );

  bgm_mul #(
      .A_W(19),
      .B_W(20),
      .P_W(26)
  ) u_mul_19x20_low (
      .i_a(a_19),
      .i_b(b_20),
      .o_p(p_19x20_low)
  );

  bgm_mul #(
      .A_W(4),
      .B_W(4)
  ) u_mul_4x4 (
      .i_a(a_4),
      .i_b(b_4),
      .o_p(p_4x4)
  );

  // CHECK
  int errors = 0;
  int checked = 0;

  task automatic check();
    #1;
    if (p_17x16 !== 33'(a_17 * b_16)) begin
      errors++;
      if (errors < 10) $display("17x16: %0d * %0d gave %0d", a_17, b_16, p_17x16);
    end
    if (p_19x20 !== 39'(a_19 * b_20)) begin
      errors++;
      if (errors < 10) $display("19x20: %0d * %0d gave %0d", a_19, b_20, p_19x20);
    end
    if (p_19x20_low !== 26'(a_19 * b_20)) begin
      errors++;
      if (errors < 10) $display("19x20 low: %0d * %0d gave %0d", a_19, b_20, p_19x20_low);
    end
    if (p_4x4 !== 8'(a_4 * b_4)) begin
      errors++;
      if (errors < 10) $display("4x4: %0d * %0d gave %0d", a_4, b_4, p_4x4);
    end
    checked++;
  endtask

  initial begin
    // Every 4 x 4 pair, with the wide operands at their extremes
    for (int a = -8; a < 8; a++) begin
      for (int b = -8; b < 8; b++) begin
        a_4  = 4'(a);
        b_4  = 4'(b);
        a_17 = (a < 0) ? 17'sh10000 : 17'sh0FFFF;
        b_16 = (b < 0) ? 16'sh8000 : 16'sh7FFF;
        a_19 = (a < 0) ? 19'sh40000 : 19'sh3FFFF;
        b_20 = (b < 0) ? 20'sh80000 : 20'sh7FFFF;
        if (a == 0) a_17 = '0;
        if (b == 0) b_20 = '0;
        check();
      end
    end

    // Random operands, a quarter of them with extreme or small values
    for (int n = 0; n < RANDOM_PAIRS; n++) begin
      a_17 = 17'($urandom);
      b_16 = 16'($urandom);
      a_19 = 19'($urandom);
      b_20 = 20'($urandom);
      a_4  = 4'($urandom);
      b_4  = 4'($urandom);
      case ($urandom_range(
          0, 7
      ))
        0: a_17 = 17'sh10000;
        1: b_16 = 16'sh8000;
        2: a_19 = 19'($signed(4'($urandom)));
        3: b_20 = 20'($signed(4'($urandom)));
        default: ;
      endcase
      check();
    end

    $display("mul: %0d operand sets, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "product mismatch");
    $display("TEST PASSED");
    $finish;
  end

endmodule
