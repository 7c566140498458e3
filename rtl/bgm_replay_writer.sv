// Writer and RAM port of the replay ring.
module bgm_replay_writer
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH = RING_DEPTH
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  logic                                i_wr_valid,
    input  bgm_ring_smp_t                       i_wr_smp,
    input  logic                                i_hold_target,   // settle pass keeps its target
    input  logic             [WORD_INDEX_W-1:0] i_target_word,
    input  logic             [WORD_INDEX_W-1:0] i_fetch,
    input  logic             [    QCOUNT_W-1:0] i_qcount,
    input  logic                                i_issued,        // read issued in the last clock
    output bgm_ring_writer_t                    o_ring,
    output logic             [     INDEX_W-1:0] o_oldest_index,
    output logic                                o_near_nxt,
    output logic                                o_overrun_now,
    output logic                                o_overrun,
    output logic                                o_issue,
    output bgm_ring_word_t                      o_rdata
);

  localparam int WORDS = DEPTH / SAMPLES_PER_WORD;
  localparam int WAW = $clog2(WORDS);
  localparam int SLACK_WORDS = (WORDS >= 64) ? WORDS / 16 : 1;  // room left after an overrun
  localparam int MARGIN_WORDS = 2;  // room left below a clamped rewind target

  localparam int RESTART_OFFSET = 1 + SLACK_WORDS - WORDS;
  localparam int FLOOR_OFFSET = MARGIN_WORDS - WORDS;
  localparam logic [WORD_INDEX_W-1:0] LAP_RESET = WORD_INDEX_W'(-WORDS);
  localparam logic [WORD_INDEX_W-1:0] RESTART_RESET = WORD_INDEX_W'(RESTART_OFFSET);
  localparam logic [WORD_INDEX_W-1:0] FLOOR_RESET = WORD_INDEX_W'(FLOOR_OFFSET);

  // WRITE SIDE STATE
  logic [INDEX_W-1:0] wr_index_r;
  logic [INDEX_W-1:0] wr_index_nxt;
  bgm_ring_slot_t [SAMPLES_PER_WORD-2:0] open_r;  // first samples of the word being filled
  bgm_ring_slot_t [SAMPLES_PER_WORD-2:0] open_nxt;
  logic wpend_r;
  logic wpend_nxt;
  bgm_ring_word_t wword_r;
  bgm_ring_word_t wword_nxt;
  logic [WORD_INDEX_W-1:0] commit_r;  // next word to be written
  logic [WORD_INDEX_W-1:0] commit_nxt;
  logic [WORD_INDEX_W-1:0] lap_r;  // oldest word, destroyed by the next write once filled
  logic [WORD_INDEX_W-1:0] lap_nxt;
  logic [WORD_INDEX_W-1:0] restart_r;  // reader restart word after an overrun
  logic [WORD_INDEX_W-1:0] restart_nxt;
  logic [WORD_INDEX_W-1:0] floor_r;  // oldest word plus the margin
  logic [WORD_INDEX_W-1:0] floor_nxt;
  logic filled_r;
  logic filled_nxt;
  logic near_r;
  logic near_nxt;
  logic overrun_r;

  // COMBINATIONAL SIGNALS
  logic ram_ce;
  logic ram_we;
  logic [WAW-1:0] ram_addr;
  logic issue;
  logic overrun;
  logic [WORD_INDEX_W-1:0] hold_word;

  // RING RAM
  bgm_spram #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wword_r),
      .o_rdata(o_rdata)
  );

  // WRITER
  always_comb begin
    wr_index_nxt = wr_index_r;
    open_nxt = open_r;
    wpend_nxt = 1'b0;
    wword_nxt = wword_r;
    commit_nxt = commit_r;
    lap_nxt = lap_r;
    restart_nxt = restart_r;
    floor_nxt = floor_r;
    filled_nxt = filled_r;
    near_nxt = near_r;

    if (i_wr_valid) begin
      wr_index_nxt = wr_index_r + INDEX_W'(1);
      if (wr_index_r[1:0] == 2'd3) begin
        wpend_nxt = 1'b1;
        wword_nxt = {to_slot(i_wr_smp), open_r};
      end else begin
        open_nxt[wr_index_r[1:0]] = to_slot(i_wr_smp);
      end
    end

    // The write of word commit_r goes out the cycle after it fills
    if (wpend_r) begin
      commit_nxt = commit_r + WORD_INDEX_W'(1);
      lap_nxt = lap_r + WORD_INDEX_W'(1);
      restart_nxt = restart_r + WORD_INDEX_W'(1);
      floor_nxt = floor_r + WORD_INDEX_W'(1);
      filled_nxt = filled_r || (lap_r == '1);
      near_nxt = near_r || (floor_r == '1);
    end
  end

  // RAM PORT
  // Writes take the port when due, at most once every four clocks. Reads fill the
  // remaining cycles.
  always_comb begin
    hold_word = i_hold_target ? i_target_word : i_fetch;
    overrun = wpend_r && filled_r && !word_before(lap_r, hold_word);

    ram_we = wpend_r;
    ram_addr = wpend_r ? commit_r[WAW-1:0] : i_fetch[WAW-1:0];
    issue = !wpend_r && word_before(i_fetch, commit_r) &&
        ((i_qcount + QCOUNT_W'(i_issued)) < QCOUNT_W'(QUEUE_DEPTH));
    ram_ce = wpend_r || issue;
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_index_r <= '0;
      wpend_r <= 1'b0;
      commit_r <= '0;
      lap_r <= LAP_RESET;
      restart_r <= RESTART_RESET;
      floor_r <= FLOOR_RESET;
      filled_r <= 1'b0;
      near_r <= 1'b0;
      overrun_r <= 1'b0;
    end else begin
      wr_index_r <= wr_index_nxt;
      wpend_r <= wpend_nxt;
      commit_r <= commit_nxt;
      lap_r <= lap_nxt;
      restart_r <= restart_nxt;
      floor_r <= floor_nxt;
      filled_r <= filled_nxt;
      near_r <= near_nxt;
      overrun_r <= overrun;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    open_r  <= open_nxt;
    wword_r <= wword_nxt;
  end

  // OUTPUTS
  assign o_ring.wr_index = wr_index_r;
  assign o_ring.commit = commit_r;
  assign o_ring.lap = lap_r;
  assign o_ring.restart = restart_r;
  assign o_ring.floor = floor_r;
  assign o_ring.filled = filled_r;
  assign o_ring.near_full = near_r;
  assign o_ring.wpend = wpend_r;
  assign o_oldest_index = filled_r ? {lap_r, 2'b00} : '0;
  assign o_near_nxt = near_nxt;
  assign o_overrun_now = overrun;
  assign o_overrun = overrun_r;
  assign o_issue = issue;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WORD_INDEX_W-1:0] wr_word;

  assign wr_word = wr_index_r[INDEX_W-1:2];

  // RAM ACCESS
  a_queue_bound :
  assert property (@(posedge i_clk) !i_rst_n || ((32'(i_qcount) + 32'(i_issued)) <= QUEUE_DEPTH));

  a_read_live_word :
  assert property (@(posedge i_clk) !i_rst_n || !(issue && filled_r) || !word_before(
      i_fetch, lap_r
  ));

  a_read_written_word :
  assert property (@(posedge i_clk) !i_rst_n || !issue || word_before(i_fetch, commit_r));

  // WRITER INVARIANTS
  a_commit_follows_writer :
  assert property (@(posedge i_clk) !i_rst_n || ((commit_r + WORD_INDEX_W'(wpend_r)) == wr_word));

  a_word_offsets :
  assert property (@(posedge i_clk) !i_rst_n || ((lap_r == commit_r + LAP_RESET) &&
                   (restart_r == commit_r + RESTART_RESET) && (floor_r == commit_r + FLOOR_RESET)));

  a_filled_flags :
  assert property (@(posedge i_clk) !i_rst_n || ((filled_r || (commit_r < WORD_INDEX_W'(WORDS))) &&
                   (near_r || (commit_r < WORD_INDEX_W'(WORDS - MARGIN_WORDS))) &&
                   (!filled_r || near_r)));
`endif

endmodule
