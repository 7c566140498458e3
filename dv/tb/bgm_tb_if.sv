// Bench-side view of every port of the demodulator, with one clocking block.
interface bgm_tb_if (
    input logic clk
);
  import bgm_pkg::*;

  // SAMPLES
  logic                      smp_valid;
  logic signed [   IN_W-1:0] smp_i;
  logic signed [   IN_W-1:0] smp_q;
  logic                      smp_ovr;

  // APB
  logic                      rst_n = 1'b0;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic        [ APB_AW-1:0] paddr;
  logic        [ APB_DW-1:0] pwdata;
  logic        [        3:0] pstrb;
  logic        [        2:0] pprot;
  logic                      pready;
  logic        [ APB_DW-1:0] prdata;
  logic                      pslverr;
  logic                      irq;

  // AXI4-STREAM
  logic                      tvalid;
  logic                      tready;
  logic        [AXIS_DW-1:0] tdata;
  logic                      tlast;
  logic        [AXIS_UW-1:0] tuser;

  // The probes and clocking-block signals are reached through a virtual interface, which the
  // unused-signal check does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [INDEX_W-1:0] ring_rd_index;  // verification probes of the ring
  logic        [INDEX_W-1:0] ring_wr_index;

  clocking cb @(posedge clk);
    output smp_valid, smp_i, smp_q, smp_ovr;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input pready, prdata, pslverr, irq;
    input tvalid, tdata, tlast, tuser;
    output tready;
  endclocking
  /* verilator lint_on UNUSEDSIGNAL */
endinterface
