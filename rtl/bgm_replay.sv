// Replay ring of decimated samples with mark, two-pass rewind and overrun recovery.
module bgm_replay
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH    = RING_DEPTH,
    parameter int LOCK_LAG = 128  // ring samples read before the level of a window arrives
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    // Only replay_en and dlog2 of the writer configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_wcfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [       15:0] i_settle_len,
    // Lock windows of up to 2^15 bits need no ratio bit below 2^-17
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [       31:0] i_farrow_ratio,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [        3:0] i_lock_window,
    input  logic                        i_cfg_load,
    input  logic                        i_wr_valid,
    input  bgm_ring_smp_t               i_wr_smp,
    output logic          [        1:0] o_rd_count,
    output bgm_ring_smp_t               o_rd_smp0,
    output bgm_ring_smp_t               o_rd_smp1,
    input  logic          [        1:0] i_rd_take,
    input  logic                        i_credit,
    input  logic                        i_mark_set,
    input  logic          [       15:0] i_mark_backdate,
    input  logic                        i_mark_clear,
    input  logic                        i_mark_oldest,
    input  logic                        i_presence,
    input  logic                        i_rewind_req,
    input  logic                        i_deliver,
    input  logic                        i_track,
    input  logic                        i_car_lock,
    input  logic                        i_tim_lock,
    output logic                        o_rewind_busy,
    output logic                        o_rewind_done,
    output logic                        o_overrun,
    output logic                        o_head_lost,
    output logic          [LEVEL_W-1:0] o_level,
    output logic          [INDEX_W-1:0] o_rd_index,
    output logic          [INDEX_W-1:0] o_wr_index
);

  localparam int WORDS = DEPTH / SAMPLES_PER_WORD;
  localparam int WAW = $clog2(WORDS);
  localparam int QUEUE_DEPTH = 4;  // fetched RAM words
  localparam int QCOUNT_W = 3;
  localparam int SLACK_WORDS = (WORDS >= 64) ? WORDS / 16 : 1;  // room left after an overrun
  localparam int MARGIN_WORDS = 2;  // room left below a clamped rewind target
  localparam int LIFT_LIMIT = DEPTH / 2;  // longest settle pass kept above the floor
  localparam int LEVEL_LIMIT = DEPTH + (QUEUE_DEPTH + 2) * SAMPLES_PER_WORD;
  localparam int EPOCH_AGE_LIMIT = LEVEL_LIMIT + SAMPLES_PER_WORD;  // past any dropped range
  localparam int RECORD_DEPTH = 4;  // presence transitions kept for a lagging reader
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  localparam int RESTART_OFFSET = 1 + SLACK_WORDS - WORDS;
  localparam int FLOOR_OFFSET = MARGIN_WORDS - WORDS;
  localparam logic [WORD_INDEX_W-1:0] LAP_RESET = WORD_INDEX_W'(-WORDS);
  localparam logic [WORD_INDEX_W-1:0] RESTART_RESET = WORD_INDEX_W'(RESTART_OFFSET);
  localparam logic [WORD_INDEX_W-1:0] FLOOR_RESET = WORD_INDEX_W'(FLOOR_OFFSET);

  if ((DEPTH < 16) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("bgm_replay DEPTH must be a power of two of at least 16");
  end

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
  logic gap_pend_r;
  logic gap_pend_nxt;
  logic rewind_pend_r;
  logic rewind_pend_nxt;
  logic epoch_pend_r;
  logic epoch_pend_nxt;
  logic [INDEX_W-1:0] undel_r;  // first sample not yet delivered
  logic [INDEX_W-1:0] undel_nxt;

  // MARK AND REWIND STATE
  bgm_rewind_state_e state_r;
  bgm_rewind_state_e state_nxt;
  logic mark_valid_r;
  logic mark_valid_nxt;
  logic [INDEX_W-1:0] mark_r;
  logic [INDEX_W-1:0] mark_nxt;
  logic [15:0] span_r;  // mark to presence decision point
  logic [15:0] span_nxt;
  logic [INDEX_W-1:0] decision_r;
  logic [INDEX_W-1:0] decision_nxt;
  logic [INDEX_W-1:0] ahead;
  logic [15:0] ahead_r;  // decision point past the first undelivered sample, saturated
  logic [15:0] extend;
  logic [16:0] reach_sum;
  logic [15:0] reach;
  logic [15:0] settle_req;
  logic [15:0] lock_window_r;  // timing lock window in ring samples, saturated
  logic [15:0] window_r;  // lock window plus its lag
  logic [16:0] window_sum;
  logic [18:0] ratio_r;  // FARROW_RATIO over 2^13
  logic [18:0] window_shift;
  logic [3:0] window_log2_r;
  logic [INDEX_W-1:0] settle_end_r;  // decision point plus the window
  logic [INDEX_W-1:0] tail;
  logic [INDEX_W-1:0] tail_floor;
  logic [INDEX_W-1:0] tail_target;
  logic [15:0] tail_r;  // settle end past the clamped target, saturated
  logic [15:0] tail_nxt;
  logic [15:0] settle_min_r;  // settle length, at least one window
  logic [15:0] settle_min_nxt;
  logic [15:0] sized_len;
  logic [15:0] tail_clip;
  logic [INDEX_W-1:0] target_r;
  logic [INDEX_W-1:0] target_nxt;
  logic [15:0] settle_len_r;
  logic [15:0] settle_len_nxt;
  logic [15:0] settle_left_r;
  logic [15:0] settle_left_nxt;
  logic [15:0] lift_r;  // settle pass length in words, capped
  logic [15:0] lift_nxt;
  logic [WORD_INDEX_W-1:0] clamp_r;  // lowest target word that survives the settle pass
  logic [WORD_INDEX_W-1:0] clamp_nxt;
  logic clamp_near_r;
  logic clamp_near_nxt;
  logic lost_r;
  logic lost_nxt;
  logic done_r;
  logic done_nxt;
  logic overrun_r;
  logic head_lost_r;
  logic head_lost_nxt;
  logic skip_valid_r;  // undelivered samples were passed over at an epoch sample
  logic skip_valid_nxt;
  logic [INDEX_W-1:0] skip_end_r;  // one past the epoch sample that passed them over
  logic [INDEX_W-1:0] skip_end_nxt;
  logic skip_lost_r;  // the rewind being formed starts past skipped samples
  logic skip_lost_nxt;
  logic clamp_lost;

  // COMBINATIONAL SIGNALS
  logic ram_ce;
  logic ram_we;
  logic [WAW-1:0] ram_addr;
  bgm_ring_word_t ram_rdata;
  logic issue;
  logic jump;
  logic [INDEX_W-1:0] jump_index;
  logic overrun;
  logic [WORD_INDEX_W-1:0] hold_word;
  logic [1:0] offset;
  logic [1:0] avail;
  logic [1:0] count;
  logic [1:0] take;
  logic pop;
  logic push;
  logic settle;
  logic dlv;
  logic notrack;
  logic [INDEX_W-1:0] rd_adv;
  logic [INDEX_W-1:0] oldest_index;
  logic [INDEX_W-1:0] floor_index;
  logic [WORD_INDEX_W-1:0] clamp_sum;
  logic [INDEX_W-1:0] backdated;
  logic clipped;
  bgm_ring_slot_t slot0;
  bgm_ring_slot_t slot1;
  logic epoch_hit;
  logic epoch_taken;
  logic epoch_skip;
  logic settle_cut;
  logic settle_state;

  // PRESENCE RECORD STATE
  logic presence_seen_r;  // level last recorded
  logic presence_edge_r;
  logic presence_edge_nxt;
  logic [INDEX_W-1:0] presence_index_r;  // backdated index of that change
  logic [RECORD_DEPTH-1:0][INDEX_W-1:0] record_r;
  logic [RECORD_DEPTH-1:0][INDEX_W-1:0] record_nxt;
  logic [RECORD_COUNT_W-1:0] record_count_r;
  logic [RECORD_COUNT_W-1:0] record_count_nxt;
  logic record_base_r;  // level below the oldest kept change
  logic record_base_nxt;
  logic [RECORD_DEPTH-1:0][INDEX_W-1:0] record_dist;
  logic [RECORD_DEPTH-1:0] record_kept;
  logic [RECORD_DEPTH-1:0] record_at0;
  logic [RECORD_DEPTH-1:0] record_at1;
  logic record_retire;
  logic record_drop;
  logic present0;
  logic present1;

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
      .o_rdata(ram_rdata)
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
    settle_state = (state_r == RW_SIZE) || (state_r == RW_SETTLE);
    hold_word = settle_state ? target_r[INDEX_W-1:2] : fetch_r;
    overrun = wpend_r && filled_r && !word_before(lap_r, hold_word);

    ram_we = wpend_r;
    ram_addr = wpend_r ? commit_r[WAW-1:0] : fetch_r[WAW-1:0];
    issue = !wpend_r && word_before(fetch_r, commit_r) &&
        ((qcount_r + QCOUNT_W'(issue_r)) < QCOUNT_W'(QUEUE_DEPTH));
    ram_ce = wpend_r || issue;
  end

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

    settle = (state_r == RW_SETTLE);
    count  = avail;
    if (settle && (settle_left_r < 16'd2) && (settle_left_r[1:0] < avail)) begin
      count = settle_left_r[1:0];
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
    if (!i_credit || (state_r == RW_MERGE) || (state_r == RW_CLAMP) || (state_r == RW_SIZE)) begin
      count = 2'd0;
    end

    take = i_rd_take;
    dlv = i_deliver && !settle;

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
    o_rd_smp0.flags.gap = gap_pend_r;
    o_rd_smp0.flags.rewind = rewind_pend_r;
    o_rd_smp0.flags.settle = settle;
    o_rd_smp0.flags.dlv = dlv;
    o_rd_smp0.flags.notrack = notrack;
    o_rd_smp0.flags.present = present0;

    o_rd_smp1 = '0;
    o_rd_smp1.i = slot1.i;
    o_rd_smp1.q = slot1.q;
    o_rd_smp1.flags.ovr = slot1.ovr;
    o_rd_smp1.flags.epoch = slot1.epoch;
    o_rd_smp1.flags.settle = settle;
    o_rd_smp1.flags.dlv = dlv;
    o_rd_smp1.flags.notrack = notrack;
    o_rd_smp1.flags.present = present1;

    epoch_taken = ((take != 2'd0) && o_rd_smp0.flags.epoch) ||
        ((take == 2'd2) && o_rd_smp1.flags.epoch);
  end

  // MARK AND REWIND CONTROL
  always_comb begin
    oldest_index = filled_r ? {lap_r, 2'b00} : '0;
    floor_index = clamp_near_r ? {clamp_r, 2'b00} : '0;
    clipped = (wr_index_r[INDEX_W-1:16] == '0) && (wr_index_r[15:0] < i_mark_backdate);
    backdated = clipped ? '0 : wr_index_r - INDEX_W'(i_mark_backdate);

    // SETTLE LENGTH
    // The pass runs one lock window past the later of the target and the decision point. This
    // bound, formed from the unclamped target, lifts the floor. The clamp can only shorten it.
    extend = (ahead_r < span_r) ? ahead_r : span_r;
    reach_sum = 17'(window_r) + 17'(extend);
    reach = reach_sum[16] ? '1 : reach_sum[15:0];
    if ((i_settle_len == '0) || (i_settle_len >= reach)) begin
      settle_req = i_settle_len;
    end else begin
      settle_req = reach;
    end

    // Both targets are tried in parallel so that the clamp compare only steers the result
    tail_floor = settle_end_r - floor_index;
    tail_target = settle_end_r - target_r;
    tail = tail_target;
    sized_len = (tail_r > settle_min_r) ? tail_r : settle_min_r;

    state_nxt = state_r;
    mark_valid_nxt = mark_valid_r;
    mark_nxt = mark_r;
    span_nxt = span_r;
    decision_nxt = decision_r;
    target_nxt = target_r;
    settle_len_nxt = settle_len_r;
    settle_left_nxt = settle_left_r;
    lift_nxt = lift_r;
    settle_min_nxt = settle_min_r;
    tail_nxt = tail_r;
    lost_nxt = lost_r;
    skip_lost_nxt = skip_lost_r;
    clamp_lost = 1'b0;
    done_nxt = 1'b0;
    head_lost_nxt = 1'b0;
    jump = 1'b0;
    jump_index = target_r;
    gap_pend_nxt = gap_pend_r && (take == 2'd0);
    rewind_pend_nxt = rewind_pend_r && (take == 2'd0);

    unique case (state_r)
      RW_IDLE: begin
        if (i_rewind_req) begin
          mark_valid_nxt = 1'b0;
          if (mark_valid_r && i_cfg.replay_en && (i_cfg.dlog2 != '0)) begin
            state_nxt = RW_MERGE;
            target_nxt = mark_r;
            settle_len_nxt = settle_req;
            settle_min_nxt = (i_settle_len >= window_r) ? i_settle_len : window_r;
            if (32'(settle_req) > LIFT_LIMIT) begin
              lift_nxt = 16'(LIFT_LIMIT / SAMPLES_PER_WORD);
            end else begin
              lift_nxt = {2'b00, settle_req[15:2]};
            end
          end else begin
            done_nxt = 1'b1;
          end
        end
      end

      RW_MERGE: begin
        target_nxt = index_later(target_r, undel_r);
        skip_lost_nxt = skip_valid_r && index_before(target_r, skip_end_r);
        state_nxt = RW_CLAMP;
      end

      // Retry when an overrun takes the reader this cycle
      RW_CLAMP: begin
        if (!overrun) begin
          clamp_lost = index_before(target_r, floor_index);
          lost_nxt = clamp_lost || skip_lost_r;
          jump = 1'b1;
          jump_index = clamp_lost ? floor_index : target_r;
          target_nxt = jump_index;
          tail = clamp_lost ? tail_floor : tail_target;
          head_lost_nxt = lost_nxt;
          rewind_pend_nxt = 1'b1;
          if (settle_len_r == '0) begin
            gap_pend_nxt = gap_pend_nxt || lost_nxt;
            done_nxt = 1'b1;
            state_nxt = RW_IDLE;
          end else begin
            state_nxt = RW_SIZE;
          end
        end
      end

      // The queue is empty for a clock after the jump, which leaves time to size the pass
      RW_SIZE: begin
        settle_len_nxt  = sized_len;
        settle_left_nxt = sized_len;
        if (overrun) begin
          done_nxt  = 1'b1;
          state_nxt = RW_IDLE;
        end else begin
          state_nxt = RW_SETTLE;
        end
      end

      // An overrun during the settle pass ends the rewind at the restart point
      RW_SETTLE: begin
        settle_left_nxt = settle_left_r - 16'(take);
        if (overrun) begin
          done_nxt  = 1'b1;
          state_nxt = RW_IDLE;
        end else if ((settle_left_r == '0) || settle_cut) begin
          jump = 1'b1;
          rewind_pend_nxt = 1'b1;
          gap_pend_nxt = gap_pend_nxt || lost_r;
          done_nxt = 1'b1;
          state_nxt = RW_IDLE;
        end
      end

      default: state_nxt = RW_IDLE;
    endcase

    if (overrun) begin
      jump = 1'b1;
      jump_index = {restart_r, 2'b00};
      gap_pend_nxt = 1'b1;
    end

    if (tail[INDEX_W-1]) begin
      tail_clip = '0;
    end else if (tail[INDEX_W-2:16] != '0) begin
      tail_clip = '1;
    end else begin
      tail_clip = tail[15:0];
    end
    if (state_r == RW_CLAMP) begin
      tail_nxt = tail_clip;
    end

    if (index_before(mark_r, oldest_index)) begin
      mark_nxt = oldest_index;
    end
    if (index_before(decision_r, oldest_index)) begin
      decision_nxt = oldest_index;
    end

    // SKIPPED SAMPLES
    // Samples passed over at an epoch sample are not replayed. A rewind from a mark before them
    // reports a lost head, once. Below the oldest sample every mark lies past them.
    epoch_skip = (take != 2'd0) && epoch_taken && !settle && !dlv;
    skip_valid_nxt = skip_valid_r;
    skip_end_nxt = skip_end_r;
    // Only the rewind being formed uses up the valid bit. The lost flag of an earlier rewind is
    // still held and must not clear a later stretch.
    if (index_before(skip_end_r, oldest_index) || ((state_r == RW_MERGE) && skip_lost_nxt)) begin
      skip_valid_nxt = 1'b0;
    end
    if (epoch_skip) begin
      skip_valid_nxt = 1'b1;
      skip_end_nxt   = rd_adv;
    end

    // Later requests win: clear over set over oldest
    if (i_mark_oldest) begin
      mark_valid_nxt = 1'b1;
      mark_nxt = index_later(oldest_index, undel_r);
      span_nxt = '0;
      decision_nxt = mark_nxt;
    end
    if (i_mark_set) begin
      mark_valid_nxt = 1'b1;
      mark_nxt = backdated;
      span_nxt = clipped ? wr_index_r[15:0] : i_mark_backdate;
      decision_nxt = wr_index_r;
    end
    if (i_mark_clear) begin
      mark_valid_nxt = 1'b0;
    end
  end

  // DECISION POINT AHEAD OF THE FIRST UNDELIVERED SAMPLE
  // A new decision point is taken at once, so that a request in the next clock sizes the floor
  // for it. A first undelivered sample one clock old can only make the lift longer.
  assign ahead = (i_mark_set ? wr_index_r : decision_r) - undel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ahead_r <= '0;
    end else if (ahead[INDEX_W-1]) begin
      ahead_r <= '0;
    end else if (ahead[INDEX_W-2:16] != '0) begin
      ahead_r <= '1;
    end else begin
      ahead_r <= ahead[15:0];
    end
  end

  // LOCK WINDOW
  // A window of 2^window bits holds 2^window * FARROW_RATIO / 2^28 ring samples. The copy follows
  // the timing unit's own, so it changes only as the reader takes an epoch sample.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_load || epoch_taken) begin
      ratio_r <= i_farrow_ratio[31:13];
      window_log2_r <= i_lock_window;
    end
  end

  assign window_shift = ratio_r >> (4'd15 - window_log2_r);
  // The lock level of a window reaches the ring some 40 clocks after its last sample is read, at
  // up to two samples per clock, so the settle pass runs LOCK_LAG samples past its last window.
  assign window_sum   = 17'(lock_window_r) + 17'(LOCK_LAG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_window_r <= '0;
      window_r <= '0;
    end else begin
      lock_window_r <= (window_shift[18:16] != '0) ? '1 : window_shift[15:0];
      window_r <= window_sum[16] ? '1 : window_sum[15:0];
    end
  end

  // The end is frozen while a rewind is formed, so a mark taken meanwhile cannot move it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      settle_end_r <= '0;
    end else if (state_r == RW_IDLE) begin
      settle_end_r <= decision_r + INDEX_W'(window_r);
    end
  end

  // CLAMP FLOOR
  // The floor is raised by the settle pass length, one clock ahead of the clamp, so that the
  // writer cannot reach a clamped target before pass 1 ends. It then follows the commits like
  // floor_r, which covers a retried clamp.
  always_comb begin
    clamp_sum = floor_r + WORD_INDEX_W'(lift_r) + WORD_INDEX_W'(wpend_r);
    if (state_r == RW_MERGE) begin
      clamp_nxt = clamp_sum;
      clamp_near_nxt = near_nxt || !clamp_sum[WORD_INDEX_W-1];
    end else begin
      clamp_nxt = clamp_r + WORD_INDEX_W'(wpend_r);
      clamp_near_nxt = clamp_near_r || (wpend_r && (clamp_r == '1));
    end
  end

  // READER
  always_comb begin
    rd_index_nxt = rd_adv;
    fetch_nxt = fetch_r + WORD_INDEX_W'(issue);
    queue_nxt = queue_r;
    qcount_nxt = qcount_r;
    push = issue_r && !squash_r && !jump;
    undel_nxt = undel_r;

    // The first undelivered sample, the mark and the decision point are raised to the oldest sample.
    // Left behind during a long run without delivery they would drift more than 2^39 from the
    // writer, and the modulo compares would then place them ahead of it.
    // An epoch sample taken outside the settle pass raises the first undelivered sample past it,
    // so no rewind replays samples of the old configuration or takes the epoch sample again.
    if (index_before(undel_r, oldest_index)) begin
      undel_nxt = oldest_index;
    end
    if ((take != 2'd0) && (dlv || (epoch_taken && !settle))) begin
      undel_nxt = rd_adv;
    end

    if (pop) begin
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
        queue_nxt[k] = queue_r[k+1];
      end
      qcount_nxt = qcount_nxt - QCOUNT_W'(1);
    end
    if (push) begin
      queue_nxt[qcount_nxt[1:0]] = ram_rdata;
      qcount_nxt = qcount_nxt + QCOUNT_W'(1);
    end

    if (jump) begin
      rd_index_nxt = jump_index;
      fetch_nxt = jump_index[INDEX_W-1:2];
      qcount_nxt = '0;
    end
  end

  // EPOCH CARRY
  // When an overrun drops a range holding one of the two newest epoch samples, epoch goes onto
  // the next sample read.
  bgm_replay_epoch #(
      .INDEX_WIDTH(INDEX_W),
      .AGE_LIMIT  (EPOCH_AGE_LIMIT)
  ) u_epoch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_wr_valid(i_wr_valid),
      .i_wr_epoch(i_wr_smp.flags.epoch),
      .i_wr_index(wr_index_r),
      .i_check   (overrun),
      .i_check_lo(rd_adv),
      .i_check_hi({restart_r, 2'b00}),
      .o_hit     (epoch_hit)
  );

  assign epoch_pend_nxt = (epoch_pend_r && (take == 2'd0)) || epoch_hit;

  // PRESENCE RECORD
  // Each change of presence is kept at its backdated index until every sample the reader can
  // still reach lies past it, which is once the reader has passed it and either the first
  // undelivered sample or the oldest sample has as well. A sample is present when an odd number
  // of kept changes lie at or before it, counted from the level below the oldest of them.
  assign presence_edge_nxt = i_presence != presence_seen_r;

  always_comb begin
    for (int k = 0; k < RECORD_DEPTH; k++) begin
      record_dist[k] = record_r[k] - rd_index_r;
      record_kept[k] = RECORD_COUNT_W'(k) < record_count_r;
      record_at0[k] = record_kept[k] && (record_dist[k][INDEX_W-1] || (record_dist[k] == '0));
      record_at1[k] = record_kept[k] && (record_dist[k][INDEX_W-1] ||
                                         (record_dist[k][INDEX_W-1:1] == '0));
    end
    present0 = record_base_r ^ (^record_at0);
    present1 = record_base_r ^ (^record_at1);

    // A full record drops its oldest change, which then applies from the read index on
    record_retire = record_at0[0] &&
        (!index_before(undel_r, record_r[0]) || !index_before(oldest_index, record_r[0]));
    record_drop = presence_edge_r && (record_count_r == RECORD_COUNT_W'(RECORD_DEPTH)) &&
        !record_retire;

    record_nxt = record_r;
    record_count_nxt = record_count_r;
    record_base_nxt = record_base_r;
    if (record_retire || record_drop) begin
      for (int k = 0; k < RECORD_DEPTH - 1; k++) begin
        record_nxt[k] = record_r[k+1];
      end
      record_count_nxt = record_count_nxt - RECORD_COUNT_W'(1);
      record_base_nxt  = !record_base_r;
    end
    if (presence_edge_r) begin
      record_nxt[record_count_nxt[$clog2(RECORD_DEPTH)-1:0]] = presence_index_r;
      record_count_nxt = record_count_nxt + RECORD_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      presence_seen_r <= 1'b0;
      presence_edge_r <= 1'b0;
      presence_index_r <= '0;
      record_count_r <= '0;
      record_base_r <= 1'b0;
    end else begin
      presence_seen_r <= i_presence;
      presence_edge_r <= presence_edge_nxt;
      presence_index_r <= backdated;
      record_count_r <= record_count_nxt;
      record_base_r <= record_base_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    record_r <= record_nxt;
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
      rd_index_r <= '0;
      fetch_r <= '0;
      qcount_r <= '0;
      issue_r <= 1'b0;
      squash_r <= 1'b0;
      gap_pend_r <= 1'b0;
      rewind_pend_r <= 1'b0;
      epoch_pend_r <= 1'b0;
      undel_r <= '0;
      state_r <= RW_IDLE;
      mark_valid_r <= 1'b0;
      mark_r <= '0;
      span_r <= '0;
      decision_r <= '0;
      target_r <= '0;
      settle_len_r <= '0;
      settle_left_r <= '0;
      lift_r <= '0;
      settle_min_r <= '0;
      tail_r <= '0;
      clamp_r <= '0;
      clamp_near_r <= 1'b0;
      lost_r <= 1'b0;
      done_r <= 1'b0;
      overrun_r <= 1'b0;
      head_lost_r <= 1'b0;
      skip_valid_r <= 1'b0;
      skip_end_r <= '0;
      skip_lost_r <= 1'b0;
    end else begin
      wr_index_r <= wr_index_nxt;
      wpend_r <= wpend_nxt;
      commit_r <= commit_nxt;
      lap_r <= lap_nxt;
      restart_r <= restart_nxt;
      floor_r <= floor_nxt;
      filled_r <= filled_nxt;
      near_r <= near_nxt;
      rd_index_r <= rd_index_nxt;
      fetch_r <= fetch_nxt;
      qcount_r <= qcount_nxt;
      issue_r <= issue;
      squash_r <= jump;
      gap_pend_r <= gap_pend_nxt;
      rewind_pend_r <= rewind_pend_nxt;
      epoch_pend_r <= epoch_pend_nxt;
      undel_r <= undel_nxt;
      state_r <= state_nxt;
      mark_valid_r <= mark_valid_nxt;
      mark_r <= mark_nxt;
      span_r <= span_nxt;
      decision_r <= decision_nxt;
      target_r <= target_nxt;
      settle_len_r <= settle_len_nxt;
      settle_left_r <= settle_left_nxt;
      lift_r <= lift_nxt;
      settle_min_r <= settle_min_nxt;
      tail_r <= tail_nxt;
      clamp_r <= clamp_nxt;
      clamp_near_r <= clamp_near_nxt;
      lost_r <= lost_nxt;
      done_r <= done_nxt;
      overrun_r <= overrun;
      head_lost_r <= head_lost_nxt;
      skip_valid_r <= skip_valid_nxt;
      skip_end_r <= skip_end_nxt;
      skip_lost_r <= skip_lost_nxt;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    open_r  <= open_nxt;
    wword_r <= wword_nxt;
    queue_r <= queue_nxt;
  end

  // OUTPUTS
  assign o_rewind_busy = (state_r != RW_IDLE);
  assign o_rewind_done = done_r;
  assign o_overrun = overrun_r;
  assign o_head_lost = head_lost_r;
  assign o_level = LEVEL_W'(wr_index_r - rd_index_r);
  assign o_rd_index = rd_index_r;
  assign o_wr_index = wr_index_r;

  // ASSERTIONS
  // Every property is one clocked expression so that the formal flow can read it as well. The
  // invariants on the indices make the ordering properties inductive.
`ifndef SYNTHESIS
  localparam logic [INDEX_W-1:0] LEVEL_MAX = INDEX_W'(LEVEL_LIMIT);
  localparam logic [INDEX_W-1:0] MARK_MAX = INDEX_W'(65536 + LEVEL_LIMIT);  // largest backdate
  localparam logic [WORD_INDEX_W-1:0] WORD_SPAN = WORD_INDEX_W'(LEVEL_LIMIT / SAMPLES_PER_WORD);

  logic [INDEX_W-1:0] last_dlv_r;
  logic dlv_seen_r;
  logic pass2_r;
  logic [INDEX_W-1:0] expect_r;
  logic [INDEX_W-1:0] next_take_r;  // one past the last sample taken
  logic stale_r;  // last delivery has fallen behind the level bound
  logic fresh;
  logic [WORD_INDEX_W-1:0] rd_word;
  logic [WORD_INDEX_W-1:0] wr_word;
  logic in_flight;
  logic rewinding;
  logic [INDEX_W-1:0] settle_tail;

  // Pass 2 runs from the pass-2 jump until the next jump of any kind
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      dlv_seen_r <= 1'b0;
      last_dlv_r <= '0;
      stale_r <= 1'b0;
      pass2_r <= 1'b0;
      expect_r <= '0;
      next_take_r <= '0;
    end else begin
      if ((take != 2'd0) && dlv) begin
        dlv_seen_r <= 1'b1;
        last_dlv_r <= rd_adv - INDEX_W'(1);
        stale_r <= 1'b0;
      end else if ((wr_index_r - last_dlv_r) > LEVEL_MAX) begin
        stale_r <= 1'b1;
      end
      if (take != 2'd0) begin
        next_take_r <= rd_adv;
      end
      expect_r <= expect_r + INDEX_W'(take);
      if (jump) begin
        pass2_r <= !overrun && ((state_r == RW_SETTLE) ||
                                ((state_r == RW_CLAMP) && (settle_len_r == '0)));
        expect_r <= jump_index;
      end
    end
  end

  // A delivery older than the level bound is behind every sample the reader can still reach,
  // so the modulo compare is only made against a recent one. Once stale it stays stale until
  // the next delivery, because the distance to the writer wraps after 2^40 samples.
  assign fresh = dlv_seen_r && !stale_r && ((wr_index_r - last_dlv_r) <= LEVEL_MAX);
  assign rd_word = rd_index_r[INDEX_W-1:2];
  assign wr_word = wr_index_r[INDEX_W-1:2];
  assign in_flight = issue_r && !squash_r;
  assign rewinding = (state_r == RW_CLAMP) || settle_state;
  assign settle_tail = settle_end_r - target_r;


  // PORT RULES
  a_take_le_count :
  assert property (@(posedge i_clk) !i_rst_n || (i_rd_take <= o_rd_count));

  a_done_not_busy :
  assert property (@(posedge i_clk) !i_rst_n || !o_rewind_done || !o_rewind_busy);

  a_level_bound :
  assert property (@(posedge i_clk) !i_rst_n || ((wr_index_r - rd_index_r) <= LEVEL_MAX));

  a_present_written :
  assert property (@(posedge i_clk) !i_rst_n || (o_rd_count == 2'd0) || !index_before(
      {commit_r, 2'b00}, rd_index_r + INDEX_W'(o_rd_count)
  ));

  // ORDER
  a_dlv_increasing :
  assert property (@(posedge i_clk) !i_rst_n || !((take != 2'd0) && dlv && fresh) || index_before(
      last_dlv_r, rd_index_r
  ));

  a_take_in_order :
  assert property (@(posedge i_clk) !i_rst_n || (take == 2'd0) || (rd_index_r == next_take_r) ||
                   gap_pend_r || rewind_pend_r);

  a_pass2_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !(pass2_r && (take != 2'd0)) ||
                   (rd_index_r == expect_r));

  a_rewind_at_undelivered :
  assert property (@(posedge i_clk) !i_rst_n || !(jump && !overrun) || !index_before(
      jump_index, undel_r
  ));

  a_clamp_not_past_writer :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !((state_r == RW_CLAMP) && !overrun && clamp_lost) || !word_before(
      commit_r, clamp_r
  ));

  // RAM ACCESS
  a_queue_bound :
  assert property (@(posedge i_clk) !i_rst_n || ((32'(qcount_r) + 32'(issue_r)) <= QUEUE_DEPTH));

  a_read_live_word :
  assert property (@(posedge i_clk) !i_rst_n || !(issue && filled_r) || !word_before(
      fetch_r, lap_r
  ));

  a_read_written_word :
  assert property (@(posedge i_clk) !i_rst_n || !issue || word_before(fetch_r, commit_r));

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

  // READER INVARIANTS
  // Before the first lap every index counts up from zero, so plain compares hold as well.
  a_indices_from_zero :
  assert property (@(posedge i_clk) !i_rst_n || filled_r || ((rd_index_r <= wr_index_r) &&
                   (undel_r <= wr_index_r) && (!mark_valid_r || (mark_r <= wr_index_r)) &&
                   ((state_r == RW_IDLE) || (target_r <= wr_index_r)) &&
                   (!fresh || (last_dlv_r < wr_index_r))));

  a_fetch_from_queue :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (fetch_r == rd_word + WORD_INDEX_W'(qcount_r) + WORD_INDEX_W'(in_flight)));

  a_fetch_behind_writer :
  assert property (@(posedge i_clk) !i_rst_n || (((wr_word - fetch_r) <= WORD_SPAN) &&
                   (!((qcount_r != '0) || in_flight) || ((commit_r - fetch_r) <= WORD_SPAN))));

  a_fetch_ahead_of_lap :
  assert property (@(posedge i_clk) !i_rst_n || !filled_r || ((fetch_r - lap_r) <= WORD_SPAN));

  a_undel_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || ((wr_index_r - undel_r) <= LEVEL_MAX));

  a_mark_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || !mark_valid_r ||
                   ((wr_index_r - mark_r) <= MARK_MAX));

  a_expect_is_read :
  assert property (@(posedge i_clk) !i_rst_n || (expect_r == rd_index_r));

  a_taken_or_flagged :
  assert property (@(posedge i_clk) !i_rst_n || (next_take_r == rd_index_r) || gap_pend_r ||
                   rewind_pend_r);

  // REWIND INVARIANTS
  a_target_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || (state_r == RW_IDLE) ||
                   ((wr_index_r - target_r) <= MARK_MAX));

  a_clamp_target_covers_undel :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_CLAMP) || ((index_later(
      target_r, oldest_index
  ) - undel_r) <= MARK_MAX));

  a_settle_target_live :
  assert property (@(posedge i_clk) !i_rst_n || !settle_state ||
                   (((target_r - undel_r) <= MARK_MAX) &&
                    (!filled_r || ((target_r[INDEX_W-1:2] - lap_r) <= WORD_SPAN))));

  a_settle_progress :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_SETTLE) ||
                   (((rd_index_r - target_r) <= INDEX_W'(settle_len_r)) &&
                    (settle_left_r == settle_len_r - 16'(rd_index_r - target_r))));

  a_clamp_sum :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_CLAMP) ||
                   ((clamp_r == floor_r + WORD_INDEX_W'(lift_r)) &&
                    (clamp_near_r == (near_r || !clamp_r[WORD_INDEX_W-1]))));

  // With a_settle_window, the settle pass ends one lock window past the later of its target and
  // the decision point
  a_size_tail :
  assert property (@(posedge i_clk) !i_rst_n || !settle_state ||
                   (settle_tail[INDEX_W-1] ? (tail_r == '0) :
                    ((settle_tail[INDEX_W-2:16] != '0) ? (tail_r == '1) :
                     (tail_r == settle_tail[15:0]))));

  a_settle_window :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_SETTLE) ||
                   ((settle_len_r >= settle_min_r) && (settle_len_r >= tail_r)));

  // No read of a rewind lands on a slot written since its target was set
  a_rewind_slot_unwritten :
  assert property (@(posedge i_clk) !i_rst_n || !(issue && (settle_state || pass2_r)) ||
                   !filled_r || !word_before(
      fetch_r, lap_r
  ));

  a_target_in_ring :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(jump && !overrun && ((state_r == RW_CLAMP) || (state_r == RW_SETTLE))) ||
                   !filled_r || !word_before(
      jump_index[INDEX_W-1:2], lap_r
  ));

  a_record_bound :
  assert property (@(posedge i_clk) !i_rst_n || (32'(record_count_r) <= RECORD_DEPTH));

  a_lift_bound :
  assert property (@(posedge i_clk) !i_rst_n || (32'(lift_r) <= LIFT_LIMIT / SAMPLES_PER_WORD));

  a_skip_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || !skip_valid_r ||
                   ((wr_index_r - skip_end_r) <= LEVEL_MAX));

  // DELIVERY INVARIANTS
  a_dlv_behind_writer :
  assert property (@(posedge i_clk) !i_rst_n || !fresh ||
                   ((wr_index_r - last_dlv_r - INDEX_W'(1)) <= LEVEL_MAX));

  a_undel_after_dlv :
  assert property (@(posedge i_clk) !i_rst_n || !fresh ||
                   ((undel_r - last_dlv_r - INDEX_W'(1)) <= LEVEL_MAX));

  a_read_after_dlv :
  assert property (@(posedge i_clk) !i_rst_n || !fresh ||
                   ((rd_index_r - last_dlv_r - INDEX_W'(1)) <= LEVEL_MAX));

  a_target_after_dlv :
  assert property (@(posedge i_clk) !i_rst_n || !fresh || !rewinding ||
                   ((target_r - last_dlv_r - INDEX_W'(1)) <= MARK_MAX));
`endif

endmodule
