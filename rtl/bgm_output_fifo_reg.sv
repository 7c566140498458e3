// Small register FIFO with the head word visible while it waits to be popped.
module bgm_output_fifo_reg #(
    parameter int WIDTH = 49,
    parameter int DEPTH = 4,
    parameter int AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_head,
    output logic [     AW:0] o_count
);

  // STORAGE
  logic [WIDTH-1:0] word_r   [DEPTH];
  logic [   AW-1:0] wr_ptr_r;
  logic [   AW-1:0] rd_ptr_r;
  logic [     AW:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + AW'(i_push);
      rd_ptr_r <= rd_ptr_r + AW'(i_pop);
      count_r  <= count_r + (AW + 1)'(i_push) - (AW + 1)'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      word_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_head  = word_r[rd_ptr_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r < (AW + 1)'(DEPTH)) || i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);
`endif

endmodule
