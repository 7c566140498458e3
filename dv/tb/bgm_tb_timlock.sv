// Strobe timing record for the acquisition target, bound into the top once the timing probe exists.

`ifdef BGM_PROBE_TIM_PHASE
module bgm_tb_timlock (
    input logic        i_clk,
    input logic        i_smp_valid,
    input logic [39:0] i_rd_index,
    input logic [31:0] i_tim_phase,
    input logic        i_tim_valid
);
  int fd = 0;
  logic [31:0] samples = '0;  // counts as the bench's sample index does

  always @(posedge i_clk) if (i_smp_valid) samples <= samples + 1;

  initial begin
    string path;
    if ($value$plusargs("tim_dump=%s", path)) fd = $fopen(path, "wb");
    else fd = $fopen("tim_phase.bin", "wb");
  end

  // One record per strobe: input sample count, ring index of the oldest Farrow sample, probe phase
  always @(posedge i_clk) begin
    if (fd != 0 && i_tim_valid) $fwrite(fd, "%u%u%u", samples, i_rd_index[31:0], i_tim_phase);
  end
endmodule

bind bgm_top bgm_tb_timlock timlock_record (
    .i_clk      (i_clk),
    .i_smp_valid(i_smp_valid),
    .i_rd_index (probe_ring_rd_index),
    .i_tim_phase(32'(probe_tim_phase)),
    .i_tim_valid(probe_tim_phase_valid)
);
`endif
