// Reader of the replay ring: word queue, read index and the two samples offered to the Farrow.
module bgm_replay_reader
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH = RING_DEPTH,
    parameter int LEAD  = REPLAY_LEAD
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    input  logic              [             1:0] i_rd_take,
    input  logic                                 i_credit,
    input  logic                                 i_deliver,
    input  logic                                 i_track,
    input  logic                                 i_car_lock,
    input  logic                                 i_tim_lock,
    input  bgm_rewind_state_e                    i_state,
    input  logic              [            15:0] i_settle_left,
    input  logic                                 i_gap_pend,
    input  logic                                 i_rewind_pend,
    input  logic                                 i_present0,
    input  logic                                 i_present1,
    input  logic                                 i_epoch_hit,
    input  logic                                 i_jump,
    input  logic              [     INDEX_W-1:0] i_jump_index,
    // Only the assertions read the writer pointers
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_ring_writer_t                     i_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [     INDEX_W-1:0] i_oldest_index,
    input  logic                                 i_issue,
    input  bgm_ring_word_t                       i_rdata,
    output logic              [             1:0] o_rd_count,
    output bgm_ring_smp_t                        o_rd_smp0,
    output bgm_ring_smp_t                        o_rd_smp1,
    output logic                                 o_dlv,
    output logic                                 o_settle_cut,
    output logic                                 o_epoch_taken,
    output logic              [     INDEX_W-1:0] o_rd_adv,
    output logic              [     INDEX_W-1:0] o_rd_index,
    output logic              [     INDEX_W-1:0] o_undel,
    output logic              [     INDEX_W-1:0] o_earliest,
    output logic              [     INDEX_W-1:0] o_dlv_index,
    output logic              [WORD_INDEX_W-1:0] o_fetch,
    output logic              [    QCOUNT_W-1:0] o_qcount,
    output logic                                 o_issued
);

  // READ SIDE STATE
  logic [INDEX_W-1:0] rd_index_r;
  logic [INDEX_W-1:0] rd_index_nxt;
  logic [WORD_INDEX_W-1:0] fetch_r;
  logic [WORD_INDEX_W-1:0] fetch_nxt;
  bgm_ring_word_t [QUEUE_DEPTH-1:0] queue_r;
  bgm_ring_word_t [QUEUE_DEPTH-1:0] queue_nxt;
  logic [QCOUNT_W-1:0] qcount_r;
  logic [QCOUNT_W-1:0] qcount_nxt;
  logic issue_r;
  logic squash_r;  // the read in flight was issued before a jump
  logic epoch_pend_r;
  logic epoch_pend_nxt;
  logic [INDEX_W-1:0] undel_r;  // first sample not yet delivered
  logic [INDEX_W-1:0] undel_nxt;
  logic [INDEX_W-1:0] epoch_end_r;  // one past the newest epoch sample taken outside settle
  logic [INDEX_W-1:0] epoch_end_nxt;

  // COMBINATIONAL SIGNALS
  logic [1:0] offset;
  logic [1:0] avail;
  logic [1:0] count;
  logic [1:0] take;
  logic pop;
  logic push;
  logic settle;
  logic deliver;
  logic [INDEX_W-1:0] undel_ahead;
  logic below;
  logic dlv0;
  logic dlv1;
  logic dlv;
  logic [INDEX_W-1:0] lead_index;
  logic [INDEX_W-1:0] raise_index;
  logic notrack;
  logic [INDEX_W-1:0] rd_adv;
  bgm_ring_slot_t slot0;
  bgm_ring_slot_t slot1;
  logic epoch_taken;
  logic settle_cut;

  // PRESENTATION
  always_comb begin
    offset = rd_index_r[1:0];
    slot0  = queue_r[0][offset];
    slot1  = (offset == 2'd3) ? queue_r[1][0] : queue_r[0][offset+2'd1];

    if (qcount_r == '0) begin
      avail = 2'd0;
    end else if ((qcount_r == QCOUNT_W'(1)) && (offset == 2'd3)) begin
      avail = 2'd1;
    end else begin
      avail = 2'd2;
    end

    settle = (i_state == RW_SETTLE);
    count  = avail;
    if (settle && (i_settle_left < 16'd2) && (i_settle_left[1:0] < avail)) begin
      count = i_settle_left[1:0];
    end

    // The settle pass stops short of an epoch sample, which pass 2 then takes for the first time.
    // Taken in pass 1 it would switch the reader side to the new configuration for the replay of
    // the older samples in pass 2, and it would be taken twice.
    settle_cut = settle && (avail != 2'd0) && slot0.epoch;
    if (settle_cut) begin
      count = 2'd0;
    end else if (settle && (count == 2'd2) && slot1.epoch) begin
      count = 2'd1;
    end
    if (!i_credit || (i_state == RW_MERGE) || (i_state == RW_CLAMP) || (i_state == RW_SIZE)) begin
      count = 2'd0;
    end

    take = i_rd_take;

    // DELIVERY FLAG
    // A rewind starts up to LEAD samples before the first undelivered sample. Those samples are
    // replayed with dlv clear, so no output built on them is delivered twice.
    deliver = i_deliver && !settle;
    undel_ahead = undel_r - rd_index_r;
    below = (undel_ahead != '0) && !undel_ahead[INDEX_W-1];
    dlv0 = deliver && !below;
    dlv1 = deliver && (!below || (undel_ahead == INDEX_W'(1)));
    dlv = (take == 2'd2) ? dlv1 : dlv0;

    // The controller ignores a loss of lock while replaying, so the lock levels are taken here
    // directly. Bits read with either detector low are flagged even though the state is TRACK.
    notrack = !i_track || !i_car_lock || !i_tim_lock;

    rd_adv = rd_index_r + INDEX_W'(take);
    pop = ({1'b0, offset} + {1'b0, take}) >= 3'd4;

    o_rd_count = count;

    o_rd_smp0 = '0;
    o_rd_smp0.i = slot0.i;
    o_rd_smp0.q = slot0.q;
    o_rd_smp0.flags.ovr = slot0.ovr;
    o_rd_smp0.flags.epoch = slot0.epoch || epoch_pend_r;
    o_rd_smp0.flags.gap = i_gap_pend;
    o_rd_smp0.flags.rewind = i_rewind_pend;
    o_rd_smp0.flags.settle = settle;
    o_rd_smp0.flags.dlv = dlv0;
    o_rd_smp0.flags.notrack = notrack;
    o_rd_smp0.flags.present = i_present0;

    o_rd_smp1 = '0;
    o_rd_smp1.i = slot1.i;
    o_rd_smp1.q = slot1.q;
    o_rd_smp1.flags.ovr = slot1.ovr;
    o_rd_smp1.flags.epoch = slot1.epoch;
    o_rd_smp1.flags.settle = settle;
    o_rd_smp1.flags.dlv = dlv1;
    o_rd_smp1.flags.notrack = notrack;
    o_rd_smp1.flags.present = i_present1;

    epoch_taken = ((take != 2'd0) && o_rd_smp0.flags.epoch) ||
        ((take == 2'd2) && o_rd_smp1.flags.epoch);
  end

  // READER
  always_comb begin
    rd_index_nxt = rd_adv;
    fetch_nxt = fetch_r + WORD_INDEX_W'(i_issue);
    queue_nxt = queue_r;
    qcount_nxt = qcount_r;
    push = issue_r && !squash_r && !i_jump;
    undel_nxt = undel_r;
    epoch_end_nxt = epoch_end_r;

    // The first undelivered sample, the mark and the decision point are raised to the oldest sample.
    // Left behind during a long run without delivery they would drift more than 2^39 from the
    // writer, and the modulo compares would then place them ahead of it.
    // An epoch sample taken outside the settle pass raises the first undelivered sample past it,
    // so no rewind replays samples of the old configuration or takes the epoch sample again.
    // The raise stops at the read index, because the queue can still hold samples below the
    // oldest one, and those must keep dlv.
    raise_index = index_before(rd_index_r, i_oldest_index) ? rd_index_r : i_oldest_index;
    if (index_before(undel_r, raise_index)) begin
      undel_nxt = raise_index;
    end
    if (index_before(epoch_end_r, raise_index)) begin
      epoch_end_nxt = raise_index;
    end
    // An epoch sample in the lead of a rewind would already have moved the epoch end past it, so
    // the raise cannot fall inside the lead. It is still kept from moving back.
    if ((take != 2'd0) && dlv) begin
      undel_nxt = rd_adv;
    end else if ((take != 2'd0) && epoch_taken && !settle && !index_before(rd_adv, undel_r)) begin
      undel_nxt = rd_adv;
    end
    if ((take != 2'd0) && epoch_taken && !settle) begin
      epoch_end_nxt = rd_adv;
    end

    if (pop) begin
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
        queue_nxt[k] = queue_r[k+1];
      end
      qcount_nxt = qcount_nxt - QCOUNT_W'(1);
    end
    if (push) begin
      queue_nxt[qcount_nxt[1:0]] = i_rdata;
      qcount_nxt = qcount_nxt + QCOUNT_W'(1);
    end

    if (i_jump) begin
      rd_index_nxt = i_jump_index;
      fetch_nxt = i_jump_index[INDEX_W-1:2];
      qcount_nxt = '0;
    end
  end

  // EARLIEST REWIND TARGET
  // The lead never reaches back past an epoch sample, which must not be taken twice. Below
  // index LEAD the subtraction wraps, and the modulo compare then picks the epoch end.
  assign lead_index = undel_r - INDEX_W'(LEAD);
  assign o_earliest = index_later(lead_index, epoch_end_r);

  // EPOCH CARRY
  assign epoch_pend_nxt = (epoch_pend_r && (take == 2'd0)) || i_epoch_hit;

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_index_r <= '0;
      fetch_r <= '0;
      qcount_r <= '0;
      issue_r <= 1'b0;
      squash_r <= 1'b0;
      epoch_pend_r <= 1'b0;
      undel_r <= '0;
      epoch_end_r <= '0;
    end else begin
      rd_index_r <= rd_index_nxt;
      fetch_r <= fetch_nxt;
      qcount_r <= qcount_nxt;
      issue_r <= i_issue;
      squash_r <= i_jump;
      epoch_pend_r <= epoch_pend_nxt;
      undel_r <= undel_nxt;
      epoch_end_r <= epoch_end_nxt;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // OUTPUTS
  assign o_dlv = dlv;
  assign o_settle_cut = settle_cut;
  assign o_epoch_taken = epoch_taken;
  assign o_rd_adv = rd_adv;
  assign o_rd_index = rd_index_r;
  assign o_undel = undel_r;
  assign o_dlv_index = dlv0 ? rd_index_r : rd_index_r + INDEX_W'(1);
  assign o_fetch = fetch_r;
  assign o_qcount = qcount_r;
  assign o_issued = issue_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [INDEX_W-1:0] LEVEL_MAX = INDEX_W'(level_limit(DEPTH));
  localparam logic [WORD_INDEX_W-1:0] WORD_SPAN = WORD_INDEX_W'(level_limit(
      DEPTH
  ) / SAMPLES_PER_WORD);

  logic [WORD_INDEX_W-1:0] rd_word;
  logic [WORD_INDEX_W-1:0] wr_word;
  logic in_flight;

  assign rd_word   = rd_index_r[INDEX_W-1:2];
  assign wr_word   = i_ring.wr_index[INDEX_W-1:2];
  assign in_flight = issue_r && !squash_r;

  // PORT RULES
  a_take_le_count :
  assert property (@(posedge i_clk) !i_rst_n || (i_rd_take <= o_rd_count));

  a_level_bound :
  assert property (@(posedge i_clk) !i_rst_n || ((i_ring.wr_index - rd_index_r) <= LEVEL_MAX));

  a_present_written :
  assert property (@(posedge i_clk) !i_rst_n || (o_rd_count == 2'd0) || !index_before(
      {i_ring.commit, 2'b00}, rd_index_r + INDEX_W'(o_rd_count)
  ));

  // READER INVARIANTS
  a_fetch_from_queue :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (fetch_r == rd_word + WORD_INDEX_W'(qcount_r) + WORD_INDEX_W'(in_flight)));

  a_fetch_behind_writer :
  assert property (@(posedge i_clk) !i_rst_n || (((wr_word - fetch_r) <= WORD_SPAN) &&
                   (!((qcount_r != '0) || in_flight) || ((i_ring.commit - fetch_r) <= WORD_SPAN))));

  a_fetch_ahead_of_lap :
  assert property (@(posedge i_clk) !i_rst_n || !i_ring.filled ||
                   ((fetch_r - i_ring.lap) <= WORD_SPAN));

  a_undel_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || ((i_ring.wr_index - undel_r) <= LEVEL_MAX));

  a_epoch_end_behind_undel :
  assert property (@(posedge i_clk) !i_rst_n || ((undel_r - epoch_end_r) <= LEVEL_MAX));

  a_dlv_from_undel :
  assert property (@(posedge i_clk) !i_rst_n || !((take != 2'd0) && dlv) || !index_before(
      o_dlv_index, undel_r
  ));
`endif

endmodule
