// Output beat FIFO in single-port RAM, with writes taking the port ahead of reads.
module bgm_output_fifo_ram #(
    parameter int WIDTH = 49,
    parameter int DEPTH = 256,
    parameter int AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_wr_req,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_ready,  // room for one more read in flight
    output logic             o_wr_take,
    output logic             o_rd_issue,  // assertions only
    output logic             o_rd_valid,  // read data on o_rd_data this cycle
    output logic [WIDTH-1:0] o_rd_data,
    output logic [     AW:0] o_count      // assertions only
);

  // POINTERS
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic [  AW:0] count_r;
  logic          rd_valid_r;
  logic          write;
  logic          read;

  // PORT ARBITRATION
  // Bursts from the frame synchronizer are short, so a write may hold off reads for a few
  // cycles. This keeps the staging buffer at one beat.
  always_comb begin
    write = i_wr_req && (count_r < (AW + 1)'(DEPTH));
    read  = !write && i_rd_ready && (count_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      count_r    <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      wr_ptr_r   <= wr_ptr_r + AW'(write);
      rd_ptr_r   <= rd_ptr_r + AW'(read);
      count_r    <= count_r + (AW + 1)'(write) - (AW + 1)'(read);
      rd_valid_r <= read;
    end
  end

  // RAM
  bgm_spram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (write || read),
      .i_we   (write),
      .i_addr (write ? wr_ptr_r : rd_ptr_r),
      .i_wdata(i_wr_data),
      .o_rdata(o_rd_data)
  );

  assign o_wr_take  = write;
  assign o_rd_issue = read;
  assign o_rd_valid = rd_valid_r;
  assign o_count    = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pointer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r[AW-1:0] == AW'(wr_ptr_r - rd_ptr_r));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (AW + 1)'(DEPTH));
  a_write_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_req |-> count_r < (AW + 1)'(DEPTH));
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read));
`endif

endmodule
