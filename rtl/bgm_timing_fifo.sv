// Loop correction FIFO primed with zero entries and a registered head.
module bgm_timing_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int PRIME = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_head,
    output logic             o_empty
);

  localparam int AW = $clog2(DEPTH);
  localparam int CW = $clog2(DEPTH + 1);
  localparam int ZW = $clog2(PRIME + 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] wr_ptr_nxt;
  logic [AW-1:0] rd_ptr_r;
  logic [AW-1:0] rd_ptr_nxt;
  logic [CW-1:0] count_r;  // stored entries, head included
  logic [CW-1:0] count_nxt;
  logic [ZW-1:0] zeros_r;  // primed zero entries still ahead of the stored ones
  logic [ZW-1:0] zeros_nxt;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] head_nxt;
  logic [AW-1:0] rd_next;

  assign rd_next = rd_ptr_r + AW'(1);

  // POINTERS AND HEAD
  // The head register always holds the entry the next pop returns, so a pop needs no
  // read mux in the consumer's path.
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    zeros_nxt  = zeros_r;
    head_nxt   = head_r;

    if (i_push) begin
      wr_ptr_nxt = wr_ptr_r + AW'(1);
    end

    if (i_pop && zeros_r > ZW'(1)) begin
      zeros_nxt = zeros_r - ZW'(1);
    end else if (i_pop && zeros_r == ZW'(1)) begin
      zeros_nxt = '0;
      head_nxt  = (count_r != '0) ? mem_r[rd_ptr_r] : (i_push ? i_data : '0);
    end else if (i_pop && count_r != '0) begin
      rd_ptr_nxt = rd_next;
      count_nxt  = count_r - CW'(1);
      head_nxt   = (count_r > CW'(1)) ? mem_r[rd_next] : (i_push ? i_data : '0);
    end else if (zeros_r == '0 && count_r == '0 && i_push) begin
      head_nxt = i_data;
    end

    if (i_push) begin
      count_nxt = count_nxt + CW'(1);
    end

    if (i_clear) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
      zeros_nxt  = ZW'(PRIME);
      head_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      zeros_r  <= ZW'(PRIME);
      head_r   <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      zeros_r  <= zeros_nxt;
      head_r   <= head_nxt;
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_head  = (zeros_r != '0 || count_r != '0) ? head_r : '0;
  assign o_empty = (zeros_r == '0 && count_r == '0);

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> !o_empty)
  else $error("loop correction FIFO popped while empty");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push && !i_pop |-> count_r < CW'(DEPTH))
  else $error("loop correction FIFO overflow");

  a_zeros_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zeros_r <= ZW'(PRIME));
`endif

endmodule
