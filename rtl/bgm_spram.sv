// Single-port synchronous RAM wrapper with one cycle of read latency.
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

`ifdef BGM_ASAP7
  localparam int FLOP_LIMIT = 4096;  // bits kept as flops

  // MACRO CATALOGUE
  // Tiles are costed with the 2 um placement halo included, so a few deep macros win over
  // hundreds of tiny ones. The 64x256 cell is left out because it has twice the area per bit.
  localparam int NUM_MACROS = 8;
  localparam int MAX_MACRO_AW = 11;
  localparam int MAX_MACRO_W = 256;

  typedef int macro_table_t[NUM_MACROS];

  localparam macro_table_t MACRO_DEPTH = '{2048, 256, 256, 256, 128, 64, 64, 64};
  localparam macro_table_t MACRO_WIDTH = '{39, 256, 34, 32, 64, 28, 25, 21};
  localparam macro_table_t MACRO_AREA = '{4151, 3278, 595, 569, 530, 186, 171, 145};  // um^2

  // An index only needs the low bits of its int argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int tile_count(input int macro);
    return ((WIDTH + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro]) *
      ((DEPTH + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Smallest total area wins, fewer tiles on a tie
  function automatic int pick_macro();
    int best;
    int area;
    int best_area;
    best = 0;
    best_area = tile_count(0) * MACRO_AREA[0];
    for (int m = 1; m < NUM_MACROS; m++) begin
      area = tile_count(m) * MACRO_AREA[m];
      if ((area < best_area) || ((area == best_area) && (tile_count(m) < tile_count(best)))) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int MACRO = pick_macro();
  localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int TILE_AW = $clog2(TILE_DEPTH);
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLUMNS * TILE_WIDTH;

  localparam bit USE_MACROS = (WIDTH * DEPTH > FLOP_LIMIT);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops

    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
`ifdef BGM_ASAP7

    // ADDRESS SPLIT
    // Buses are sized for the largest macro and a tile uses their low bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MAX_MACRO_AW-1:0] tile_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] row_rdata;

    always_comb begin
      tile_addr = '0;
      tile_addr[TILE_AW-1:0] = TILE_AW'(i_addr);
      row = '0;
      if (ROWS > 1) begin
        row = ROW_W'(i_addr >> TILE_AW);
      end
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
    end

    // Steer the output by the row of the last read only. The macro output is not held across a
    // write or an idle cycle, so o_rdata is defined only in the cycle after a read.
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        row_r <= row;
      end
    end

    assign o_rdata = row_rdata[row_r][WIDTH-1:0];

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = i_ce && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        /* verilator lint_off UNUSEDSIGNAL */  // a tile uses the low bits of its buses
        logic [MAX_MACRO_W-1:0] tile_wd;
        logic [MAX_MACRO_W-1:0] tile_rd;
        /* verilator lint_on UNUSEDSIGNAL */

        always_comb begin
          tile_wd = '0;
          tile_wd[TILE_WIDTH-1:0] = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        end

        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd[TILE_WIDTH-1:0];

        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[10:0]),
              .wd_in  (tile_wd[38:0]),
              .rd_out (tile_rd[38:0])
          );
          assign tile_rd[MAX_MACRO_W-1:39] = '0;
        end else if (MACRO == 1) begin : g_256x256
          fakeram7_256x256 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[7:0]),
              .wd_in  (tile_wd[255:0]),
              .rd_out (tile_rd[255:0])
          );
        end else if (MACRO == 2) begin : g_256x34
          fakeram7_256x34 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[7:0]),
              .wd_in  (tile_wd[33:0]),
              .rd_out (tile_rd[33:0])
          );
          assign tile_rd[MAX_MACRO_W-1:34] = '0;
        end else if (MACRO == 3) begin : g_256x32
          fakeram7_256x32 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[7:0]),
              .wd_in  (tile_wd[31:0]),
              .rd_out (tile_rd[31:0])
          );
          assign tile_rd[MAX_MACRO_W-1:32] = '0;
        end else if (MACRO == 4) begin : g_128x64
          fakeram7_128x64 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[6:0]),
              .wd_in  (tile_wd[63:0]),
              .rd_out (tile_rd[63:0])
          );
          assign tile_rd[MAX_MACRO_W-1:64] = '0;
        end else if (MACRO == 5) begin : g_64x28
          fakeram7_64x28 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[5:0]),
              .wd_in  (tile_wd[27:0]),
              .rd_out (tile_rd[27:0])
          );
          assign tile_rd[MAX_MACRO_W-1:28] = '0;
        end else if (MACRO == 6) begin : g_64x25
          fakeram7_64x25 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[5:0]),
              .wd_in  (tile_wd[24:0]),
              .rd_out (tile_rd[24:0])
          );
          assign tile_rd[MAX_MACRO_W-1:25] = '0;
        end else begin : g_64x21
          fakeram7_64x21 u_ram (
              .clk    (i_clk),
              .ce_in  (tile_ce),
              .we_in  (i_we),
              .addr_in(tile_addr[5:0]),
              .wd_in  (tile_wd[20:0]),
              .rd_out (tile_rd[20:0])
          );
          assign tile_rd[MAX_MACRO_W-1:21] = '0;
        end
      end
    end
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> (32'(i_addr) < DEPTH));
`endif

endmodule
