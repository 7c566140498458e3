// Strobe instant record from the timing probe of the top, for the timing error at lock.

`ifdef BGM_TIM_RECORD
module bgm_tb_timlock (
    input logic        i_clk,
    input logic        i_tim_valid,
    input logic [39:0] i_tim_index,
    input logic [15:0] i_tim_frac,
    input logic        i_tim_lock
);
  int fd = 0;

  initial begin
    string path;
    if (!$value$plusargs("tim_dump=%s", path)) path = "tim_strobe.bin";
    fd = $fopen(path, "wb");
    if (fd == 0) $display("timlock: cannot open %s", path);
  end

  // One record per strobe: index low word, index high byte, fraction, lock level
  always @(posedge i_clk) begin
    if (fd != 0 && i_tim_valid)
      $fwrite(
          fd,
          "%u%u%u%u",
          i_tim_index[31:0],
          32'(i_tim_index[39:32]),
          32'(i_tim_frac),
          32'(i_tim_lock)
      );
  end

  final if (fd != 0) $fclose(fd);
endmodule

bind bgm_top bgm_tb_timlock timlock_record (
    .i_clk      (i_clk),
    .i_tim_valid(probe_tim_valid),
    .i_tim_index(probe_tim_index),
    .i_tim_frac (probe_tim_frac),
    .i_tim_lock (probe_tim_lock)
);
`endif
