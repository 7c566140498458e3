// Self-checking bench for bgm_detector against the bit-true NumPy model.
module tb_detector;
  import bgm_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int MAX_LOST = 40;  // bits held in the delay when a reset or clear hits
  localparam int EV_RESET = 1;
  localparam int EV_CLEAR = 2;
  localparam int EV_LOAD = 3;
  localparam int EV_NEXT_CFG = 4;
  localparam int EV_FIRST_CFG = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic cfg_load = 1'b0;
  bgm_rcfg_t rcfg;
  logic in_valid = 1'b0;
  bgm_bb_smp_t in_smp;
  logic freeze = 1'b0;
  logic bit_valid;
  bgm_bit_t bit_out;
  logic [15:0] ebn0;
  logic [SOFT_W-1:0] soft_out;
  bgm_flags_t bit_flags;

  always #1 clk = ~clk;

  bgm_detector dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_clear   (clear),
      .i_rcfg    (rcfg),
      .i_cfg_load(cfg_load),
      .i_valid   (in_valid),
      .i_smp     (in_smp),
      .i_freeze  (freeze),
      .o_valid   (bit_valid),
      .o_bit     (bit_out),
      .o_ebn0    (ebn0)
  );

  // The soft field is read by position.
  assign soft_out  = bit_out[FLAGS_W+:SOFT_W];
  assign bit_flags = bit_out[FLAGS_W-1:0];

  // CONFIGURATION FILES
  string dir;
  bgm_rcfg_t cfgs[3];

  task automatic read_cfg(input int index);
    int fd;
    int v[9];
    string name;
    name = $sformatf("%s/cfg%0d.txt", dir, index);
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    foreach (v[k]) if ($fscanf(fd, "%d", v[k]) != 1) $fatal(1, "short %s", name);
    $fclose(fd);
    cfgs[index] = '0;
    cfgs[index].wiener_w0 = 16'(v[0]);
    cfgs[index].wiener_w1 = 16'(v[1]);
    cfgs[index].wiener_w2 = 16'(v[2]);
    cfgs[index].q_thresh = 8'(v[3]);
    cfgs[index].ebn0_shift = 4'(v[4]);
    cfgs[index].soft_fixed = v[5][0];
    cfgs[index].qual_floor = 8'(v[6]);
    cfgs[index].qual_hyst = 8'(v[7]);
    cfgs[index].qual_window = 4'(v[8]);
    // fields owned by other units are left random
    cfgs[index].nco_scale = $urandom;
    cfgs[index].c0_taps[3] = 16'($urandom);
  endtask

  // EXPECTED BITS
  int bit_seg[$], bit_soft[$], bit_flag[$];
  int ebn0_seg[$], ebn0_val[$];

  task automatic read_expected();
    int fd;
    int count;
    int s, a, b;
    fd = $fopen({dir, "/exp_bits.txt"}, "r");
    if (fd == 0) $fatal(1, "no expected bits");
    void'($fscanf(fd, "%d", count));
    repeat (count) begin
      void'($fscanf(fd, "%d %d %d", s, a, b));
      bit_seg.push_back(s);
      bit_soft.push_back(a);
      bit_flag.push_back(b);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp_ebn0.txt"}, "r");
    void'($fscanf(fd, "%d", count));
    repeat (count) begin
      void'($fscanf(fd, "%d %d", s, a));
      ebn0_seg.push_back(s);
      ebn0_val.push_back(a);
    end
    $fclose(fd);
  endtask

  task automatic check_ebn0();
    if (ebn0_val.size() == 0) $fatal(1, "no expected Eb/N0 left");
    if (ebn0 != 16'(ebn0_val[0]))
      $fatal(1, "Eb/N0 readback %04h, expected %04h", ebn0, 16'(ebn0_val[0]));
    void'(ebn0_seg.pop_front());
    void'(ebn0_val.pop_front());
  endtask

  // MONITOR
  int segment = 0;
  int bit_count = 0;
  int low_count = 0;
  longint cycle = 0;
  logic in_reset_r = 1'b1;  // the power-on reset is not an event
  logic armed = 1'b0;  // outputs are random until the first reset edge

  always @(posedge clk) begin
    int lost;
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) $fatal(1, "watchdog");
    if (!rst_n) armed <= 1'b1;

    if (bit_valid && armed) begin
      if (bit_seg.size() == 0) $fatal(1, "unexpected bit");
      if (soft_out != 4'(bit_soft[0]) || bit_flags != FLAGS_W'(bit_flag[0]))
        $fatal(
            1,
            "bit %0d: got soft_out %0d flags %03h, expected %0d %03h",
            bit_count,
            $signed(
                soft_out
            ),
            bit_flags,
            $signed(
                4'(bit_soft[0])
            ),
            bit_flag[0]
        );
      if (bit_flags.lowq) low_count++;
      void'(bit_seg.pop_front());
      void'(bit_soft.pop_front());
      void'(bit_flag.pop_front());
      bit_count++;
    end

    in_reset_r <= !rst_n || clear;
    if ((!rst_n || clear) && !in_reset_r) begin
      segment++;
      lost = 0;
      while (bit_seg.size() > 0 && bit_seg[0] < segment) begin
        void'(bit_seg.pop_front());
        void'(bit_soft.pop_front());
        void'(bit_flag.pop_front());
        lost++;
      end
      if (lost > MAX_LOST) $fatal(1, "%0d bits lost at a reset or clear", lost);
    end
  end

  // DRIVER
  initial begin
    int fd;
    int gap, event_code, si, sq, sf;
    int rows;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    for (int k = 0; k < 3; k++) read_cfg(k);
    read_expected();
    rcfg   = cfgs[0];
    in_smp = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stimulus");
    rows = 0;
    while ($fscanf(
        fd, "%d %d %d %d %d", gap, event_code, si, sq, sf
    ) == 5) begin
      in_valid <= 1'b0;
      if (event_code == EV_RESET) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end else if (event_code == EV_CLEAR) begin
        repeat (gap) @(posedge clk);
        check_ebn0();
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        gap = 1;
      end else if (event_code == EV_LOAD) begin
        repeat (gap) @(posedge clk);
        check_ebn0();
        rcfg <= cfgs[2];
        cfg_load <= 1'b1;
        @(posedge clk);
        cfg_load <= 1'b0;
        gap = 2;
      end else if (event_code == EV_NEXT_CFG) begin
        rcfg <= cfgs[1];
      end else if (event_code == EV_FIRST_CFG) begin
        rcfg <= cfgs[0];
      end
      repeat (gap) @(posedge clk);
      in_valid <= 1'b1;
      in_smp.i <= si[15:0];
      in_smp.q <= sq[15:0];
      in_smp.flags <= sf[FLAGS_W-1:0];
      freeze <= sf[FLAGS_W];  // one bit above the flags
      @(posedge clk);
      rows++;
    end
    $fclose(fd);
    in_valid <= 1'b0;
    repeat (40) @(posedge clk);
    check_ebn0();

    if (bit_seg.size() != 0) $fatal(1, "%0d expected bits missing", bit_seg.size());
    if (low_count == 0) $fatal(1, "no low-quality bits seen");
    $display("detector: %0d samples, %0d bits, %0d flagged low quality, Eb/N0 readback %0d/256",
             rows, bit_count, low_count, ebn0);
    $display("TEST PASSED");
    $finish;
  end

endmodule
