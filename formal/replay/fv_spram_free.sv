// RAM wrapper with free read data, for proofs that never look at the stored samples.
module bgm_spram #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

  // ASSERTIONS
  a_addr_range :
  assert property (@(posedge i_clk) !i_ce || (32'(i_addr) < DEPTH));

endmodule
