// AXI4-Stream output with a RAM beat FIFO and a credit for the ring reader.
module bgm_output
  import bgm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_beat_valid,
    input  bgm_beat_t               i_beat,
    output logic                    o_credit,
    output logic                    o_drained,
    output logic                    o_tvalid,
    input  logic                    i_tready,
    output logic      [AXIS_DW-1:0] o_tdata,
    output logic                    o_tlast,
    output logic      [AXIS_UW-1:0] o_tuser
);

  localparam int BEAT_W = $bits(bgm_beat_t);
  localparam int STAGE_DEPTH = 2;
  localparam int LAND_DEPTH = 4;  // read data landing, enough for one read per clock
  localparam int RAM_AW = $clog2(OUT_FIFO_DEPTH);
  localparam int STORED_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int CREDIT_LIMIT = OUT_FIFO_DEPTH - OUT_CREDIT_BEATS;

  // OCCUPANCY
  // Every beat held anywhere in the unit counts against OUT_FIFO_DEPTH, so the RAM always has
  // room for the staged beat and a write never waits.
  logic [STORED_W-1:0] stored_r;
  logic [STORED_W-1:0] stored_nxt;
  logic                accept;
  logic                handshake;
  logic                credit_r;
  logic                drained_r;

  assign accept    = i_beat_valid && (stored_r < STORED_W'(OUT_FIFO_DEPTH));
  assign handshake = o_tvalid && i_tready;
  assign stored_nxt = stored_r + STORED_W'(accept) - STORED_W'(handshake);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r  <= '0;
      credit_r  <= 1'b1;
      drained_r <= 1'b1;
    end else begin
      stored_r  <= stored_nxt;
      credit_r  <= stored_nxt <= STORED_W'(CREDIT_LIMIT);
      drained_r <= stored_nxt == '0;
    end
  end

  assign o_credit  = credit_r;
  assign o_drained = drained_r;

  // STAGING
  logic [           BEAT_W-1:0] stage_head;
  logic [$clog2(STAGE_DEPTH):0] stage_count;
  logic                         ram_wr_take;

  bgm_output_fifo_reg #(
      .WIDTH(BEAT_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (accept),
      .i_data (i_beat),
      .i_pop  (ram_wr_take),
      .o_head (stage_head),
      .o_count(stage_count)
  );

  // RAM FIFO
  logic                        ram_rd_ready;
  logic                        ram_rd_issue;
  logic                        ram_rd_valid;
  logic [          BEAT_W-1:0] ram_rd_data;
  logic [            RAM_AW:0] ram_count;
  logic [$clog2(LAND_DEPTH):0] land_count;

  assign ram_rd_ready = (land_count + ($clog2(
      LAND_DEPTH
  ) + 1)'(ram_rd_valid)) < ($clog2(
      LAND_DEPTH
  ) + 1)'(LAND_DEPTH);

  bgm_output_fifo_ram #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_ram_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_req  (stage_count != '0),
      .i_wr_data (stage_head),
      .i_rd_ready(ram_rd_ready),
      .o_wr_take (ram_wr_take),
      .o_rd_issue(ram_rd_issue),
      .o_rd_valid(ram_rd_valid),
      .o_rd_data (ram_rd_data),
      .o_count   (ram_count)
  );

  // READ LANDING
  // RAM read data goes straight into these registers and nowhere else.
  logic [BEAT_W-1:0] land_head;
  logic              load;

  bgm_output_fifo_reg #(
      .WIDTH(BEAT_W),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ram_rd_valid),
      .i_data (ram_rd_data),
      .i_pop  (load),
      .o_head (land_head),
      .o_count(land_count)
  );

  // AXI OUTPUT REGISTER
  logic      tvalid_r;
  bgm_beat_t out_r;
  bgm_beat_t land_beat;

  assign land_beat = bgm_beat_t'(land_head);

  assign load = (land_count != '0) && (!tvalid_r || i_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
    end else if (load) begin
      tvalid_r <= 1'b1;
    end else if (i_tready) begin
      tvalid_r <= 1'b0;
    end
  end

  // TLAST is reset on its own so that the port leaves reset known, while the wide data and user
  // fields stay without reset.
  always_ff @(posedge i_clk) begin
    if (load) begin
      out_r.data <= land_beat.data;
      out_r.user <= land_beat.user;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.last <= 1'b0;
    end else if (load) begin
      out_r.last <= land_beat.last;
    end
  end

  // TVALID is gated by the reset itself so that it falls in the first cycle of a reset.
  assign o_tvalid = tvalid_r && i_rst_n;
  assign o_tdata  = out_r.data;
  assign o_tlast  = out_r.last;
  assign o_tuser  = out_r.user;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic rst_seen_r;

  always_ff @(posedge i_clk) begin
    rst_seen_r <= !i_rst_n;
  end

  a_axi_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> (o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  )));
  a_tvalid_after_reset :
  assert property (@(posedge i_clk) rst_seen_r |-> !o_tvalid);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> stored_r < STORED_W'(OUT_FIFO_DEPTH));
  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(stored_r) == 32'(stage_count) + 32'(ram_count) + 32'(ram_rd_valid) + 32'(land_count)
                     + 32'(tvalid_r));
  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_count <= ($clog2(
      STAGE_DEPTH
  ) + 1)'(1));
  a_issue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rd_issue |-> ram_rd_ready);
`endif

endmodule
