// Sequential signed-by-unsigned multiplier for the rare NCO word loads, one 17x17 product per clock.
module bgm_nco_mul #(
    parameter int A_W = 56,  // signed multiplicand
    parameter int B_W = 34,  // unsigned multiplier
    parameter int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic                  i_start,
    input  logic signed [A_W-1:0] i_a,
    input  logic        [B_W-1:0] i_b,
    output logic                  o_busy,  // assertions only
    output logic                  o_done,
    output logic signed [P_W-1:0] o_product
);

  localparam int CHUNK = 16;
  localparam int NA = (A_W + CHUNK - 1) / CHUNK;
  localparam int NB = (B_W + CHUNK - 1) / CHUNK;
  localparam int NC = NA + NB;  // result chunks, the last one holds the final carry
  localparam int IW = $clog2(NC + 1);
  localparam int ACC_W = 2 * CHUNK + 8;

  logic signed [NA*CHUNK-1:0] a_r;
  logic [NB*CHUNK-1:0] b_r;
  // Chunks above P_W only repeat the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NC*CHUNK-1:0] result_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // PRODUCT ORDER
  // Column c collects every chunk product with i + j = c. Products leave one per clock,
  // and a column is retired into the result as soon as its last product is summed.
  logic running_r;
  logic [IW-1:0] col_r;
  logic [IW-1:0] ia_r;
  logic [IW-1:0] ia_last;
  logic [IW-1:0] ia_first_next;
  logic [IW-1:0] jb;
  logic col_end;
  logic all_end;

  assign ia_last = (col_r < IW'(NA - 1)) ? col_r : IW'(NA - 1);
  assign ia_first_next = (col_r + IW'(1) > IW'(NB - 1)) ? col_r + IW'(1) - IW'(NB - 1) : '0;
  assign jb = col_r - ia_r;
  assign col_end = (ia_r == ia_last);
  assign all_end = col_end && (col_r == IW'(NA + NB - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r <= 1'b0;
      col_r     <= '0;
      ia_r      <= '0;
    end else if (i_start && !running_r) begin
      running_r <= 1'b1;
      col_r     <= '0;
      ia_r      <= '0;
    end else if (running_r) begin
      if (all_end) begin
        running_r <= 1'b0;
      end else if (col_end) begin
        col_r <= col_r + IW'(1);
        ia_r  <= ia_first_next;
      end else begin
        ia_r <= ia_r + IW'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && !running_r) begin
      a_r <= (NA * CHUNK)'(i_a);
      b_r <= (NB * CHUNK)'(i_b);
    end
  end

  // CHUNK PRODUCT
  logic signed [CHUNK:0] a_chunk;
  logic signed [CHUNK:0] b_chunk;
  logic signed [2*CHUNK+1:0] prod_r;
  logic prod_valid_r;
  logic prod_col_end_r;
  logic prod_all_end_r;
  logic [IW-1:0] prod_col_r;

  always_comb begin
    a_chunk = {1'b0, a_r[ia_r*CHUNK+:CHUNK]};
    if (ia_r == IW'(NA - 1)) begin
      a_chunk = {a_r[NA*CHUNK-1], a_r[ia_r*CHUNK+:CHUNK]};
    end
    b_chunk = {1'b0, b_r[jb*CHUNK+:CHUNK]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= running_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r         <= a_chunk * b_chunk;
    prod_col_end_r <= col_end;
    prod_all_end_r <= all_end;
    prod_col_r     <= col_r;
  end

  // COLUMN SUMS
  logic signed [ACC_W-1:0] acc_r;
  logic signed [ACC_W-1:0] acc_sum;
  logic done_r;
  logic [IW-1:0] top_col;

  assign top_col = prod_col_r + IW'(1);
  assign acc_sum = acc_r + ACC_W'(prod_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_r  <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= prod_valid_r && prod_all_end_r;
      if (i_start && !running_r) begin
        acc_r <= '0;
      end else if (prod_valid_r && prod_col_end_r) begin
        acc_r <= acc_sum >>> CHUNK;
      end else if (prod_valid_r) begin
        acc_r <= acc_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r && prod_col_end_r) begin
      result_r[prod_col_r*CHUNK+:CHUNK] <= acc_sum[CHUNK-1:0];
      if (prod_all_end_r) begin
        result_r[top_col*CHUNK+:CHUNK] <= CHUNK'(acc_sum >>> CHUNK);
      end
    end
  end

  assign o_busy = running_r || prod_valid_r;
  assign o_done = done_r;
  assign o_product = P_W'(result_r);

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) !i_rst_n || i_clear || !i_start || !o_busy);

  a_counters_in_range :
  assert property (@(posedge i_clk) !i_rst_n || !running_r
    || (col_r <= IW'(NA + NB - 2) && ia_r <= ia_last && col_r - ia_r <= IW'(NB - 1)));

  a_done_alone :
  assert property (@(posedge i_clk) !i_rst_n || !done_r || (!running_r && !prod_valid_r));

  a_last_product :
  assert property (@(posedge i_clk) !i_rst_n || running_r || !prod_valid_r || prod_all_end_r);
`endif

endmodule
