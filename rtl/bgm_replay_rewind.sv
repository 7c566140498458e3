// Rewind control of the replay ring: mark, clamped target, settle pass and its lock window.
module bgm_replay_rewind
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH    = RING_DEPTH,
    parameter int LOCK_LAG = 128,         // ring samples read before the level of a window arrives
    parameter int LEAD     = REPLAY_LEAD
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    // Only replay_en and dlog2 of the writer configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_wcfg_t                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [            15:0] i_settle_len,
    // Lock windows of up to 2^15 bits need no ratio bit below 2^-17
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [            31:0] i_farrow_ratio,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [             3:0] i_lock_window,
    input  logic                                 i_cfg_load,
    input  logic              [             1:0] i_rd_take,
    input  logic                                 i_mark_set,
    input  logic              [            15:0] i_mark_backdate,
    input  logic                                 i_mark_clear,
    input  logic                                 i_mark_oldest,
    input  logic                                 i_rewind_req,
    input  bgm_ring_writer_t                     i_ring,
    input  logic              [     INDEX_W-1:0] i_oldest_index,
    input  logic                                 i_near_nxt,
    input  logic                                 i_overrun,        // overrun in this clock
    input  logic                                 i_dlv,
    input  logic                                 i_settle_cut,
    input  logic                                 i_epoch_taken,
    input  logic              [     INDEX_W-1:0] i_rd_adv,
    input  logic              [     INDEX_W-1:0] i_undel,
    input  logic              [     INDEX_W-1:0] i_earliest,
    // Read only by the assertions
    input  logic              [     INDEX_W-1:0] i_dlv_index,
    input  logic              [     INDEX_W-1:0] i_rd_index,
    input  logic              [WORD_INDEX_W-1:0] i_fetch,
    input  logic                                 i_issue,
    output bgm_rewind_state_e                    o_state,
    output logic                                 o_hold_target,
    output logic              [WORD_INDEX_W-1:0] o_target_word,
    output logic              [            15:0] o_settle_left,
    output logic                                 o_jump,
    output logic              [     INDEX_W-1:0] o_jump_index,
    output logic                                 o_gap_pend,
    output logic                                 o_rewind_pend,
    output logic              [     INDEX_W-1:0] o_backdated,
    output logic                                 o_rewind_busy,
    output logic                                 o_rewind_done,
    output logic                                 o_head_lost
);

  localparam int LIFT_LIMIT = DEPTH / 2;  // longest settle pass kept above the floor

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
  logic head_lost_r;
  logic head_lost_nxt;
  logic skip_valid_r;  // undelivered samples were passed over at an epoch sample
  logic skip_valid_nxt;
  logic [INDEX_W-1:0] skip_end_r;  // one past the epoch sample that passed them over
  logic [INDEX_W-1:0] skip_end_nxt;
  logic skip_lost_r;  // the rewind being formed starts past skipped samples
  logic skip_lost_nxt;
  logic clamp_lost;
  logic gap_pend_r;
  logic gap_pend_nxt;
  logic rewind_pend_r;
  logic rewind_pend_nxt;

  // COMBINATIONAL SIGNALS
  logic jump;
  logic [INDEX_W-1:0] jump_index;
  logic [1:0] take;
  logic settle;
  logic settle_state;
  logic [INDEX_W-1:0] floor_index;
  logic [WORD_INDEX_W-1:0] clamp_sum;
  logic [INDEX_W-1:0] backdated;
  logic clipped;
  logic epoch_skip;

  assign take = i_rd_take;
  assign settle = (state_r == RW_SETTLE);
  assign settle_state = (state_r == RW_SIZE) || (state_r == RW_SETTLE);

  // MARK AND REWIND CONTROL
  always_comb begin
    floor_index = clamp_near_r ? {clamp_r, 2'b00} : '0;
    clipped = (i_ring.wr_index[INDEX_W-1:16] == '0) && (i_ring.wr_index[15:0] < i_mark_backdate);
    backdated = clipped ? '0 : i_ring.wr_index - INDEX_W'(i_mark_backdate);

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
        target_nxt = index_later(target_r, i_earliest);
        skip_lost_nxt = skip_valid_r && index_before(target_r, skip_end_r);
        state_nxt = RW_CLAMP;
      end

      // Retry when an overrun takes the reader this cycle
      RW_CLAMP: begin
        if (!i_overrun) begin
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
        if (i_overrun) begin
          done_nxt  = 1'b1;
          state_nxt = RW_IDLE;
        end else begin
          state_nxt = RW_SETTLE;
        end
      end

      // An overrun during the settle pass ends the rewind at the restart point
      RW_SETTLE: begin
        settle_left_nxt = settle_left_r - 16'(take);
        if (i_overrun) begin
          done_nxt  = 1'b1;
          state_nxt = RW_IDLE;
        end else if ((settle_left_r == '0) || i_settle_cut) begin
          jump = 1'b1;
          rewind_pend_nxt = 1'b1;
          gap_pend_nxt = gap_pend_nxt || lost_r;
          done_nxt = 1'b1;
          state_nxt = RW_IDLE;
        end
      end

      default: state_nxt = RW_IDLE;
    endcase

    if (i_overrun) begin
      jump = 1'b1;
      jump_index = {i_ring.restart, 2'b00};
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

    if (index_before(mark_r, i_oldest_index)) begin
      mark_nxt = i_oldest_index;
    end
    if (index_before(decision_r, i_oldest_index)) begin
      decision_nxt = i_oldest_index;
    end

    // SKIPPED SAMPLES
    // Samples passed over at an epoch sample are not replayed. A rewind from a mark before them
    // reports a lost head, once. Below the oldest sample every mark lies past them.
    epoch_skip = (take != 2'd0) && i_epoch_taken && !settle && !i_dlv;
    skip_valid_nxt = skip_valid_r;
    skip_end_nxt = skip_end_r;
    // Only the rewind being formed uses up the valid bit. The lost flag of an earlier rewind is
    // still held and must not clear a later stretch.
    if (index_before(skip_end_r, i_oldest_index) || ((state_r == RW_MERGE) && skip_lost_nxt)) begin
      skip_valid_nxt = 1'b0;
    end
    if (epoch_skip) begin
      skip_valid_nxt = 1'b1;
      skip_end_nxt   = i_rd_adv;
    end

    // Later requests win: clear over set over oldest
    if (i_mark_oldest) begin
      mark_valid_nxt = 1'b1;
      mark_nxt = index_later(i_oldest_index, i_earliest);
      span_nxt = '0;
      decision_nxt = mark_nxt;
    end
    if (i_mark_set) begin
      mark_valid_nxt = 1'b1;
      mark_nxt = backdated;
      span_nxt = clipped ? i_ring.wr_index[15:0] : i_mark_backdate;
      decision_nxt = i_ring.wr_index;
    end
    if (i_mark_clear) begin
      mark_valid_nxt = 1'b0;
    end
  end

  // DECISION POINT AHEAD OF THE EARLIEST TARGET
  // A new decision point is taken at once, so that a request in the next clock sizes the floor
  // for it. The lead is counted in full, and a first undelivered sample one clock old or an epoch
  // end above the lead can only make the lift longer.
  assign ahead = (i_mark_set ? i_ring.wr_index : decision_r) - i_undel + INDEX_W'(LEAD);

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
    if (!i_rst_n || i_cfg_load || i_epoch_taken) begin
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
  // the writer's floor, which covers a retried clamp.
  always_comb begin
    clamp_sum = i_ring.floor + WORD_INDEX_W'(lift_r) + WORD_INDEX_W'(i_ring.wpend);
    if (state_r == RW_MERGE) begin
      clamp_nxt = clamp_sum;
      clamp_near_nxt = i_near_nxt || !clamp_sum[WORD_INDEX_W-1];
    end else begin
      clamp_nxt = clamp_r + WORD_INDEX_W'(i_ring.wpend);
      clamp_near_nxt = clamp_near_r || (i_ring.wpend && (clamp_r == '1));
    end
  end


  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      gap_pend_r <= 1'b0;
      rewind_pend_r <= 1'b0;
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
      head_lost_r <= 1'b0;
      skip_valid_r <= 1'b0;
      skip_end_r <= '0;
      skip_lost_r <= 1'b0;
    end else begin
      gap_pend_r <= gap_pend_nxt;
      rewind_pend_r <= rewind_pend_nxt;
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
      head_lost_r <= head_lost_nxt;
      skip_valid_r <= skip_valid_nxt;
      skip_end_r <= skip_end_nxt;
      skip_lost_r <= skip_lost_nxt;
    end
  end

  // OUTPUTS
  assign o_state = state_r;
  assign o_hold_target = settle_state;
  assign o_target_word = target_r[INDEX_W-1:2];
  assign o_settle_left = settle_left_r;
  assign o_jump = jump;
  assign o_jump_index = jump_index;
  assign o_gap_pend = gap_pend_r;
  assign o_rewind_pend = rewind_pend_r;
  assign o_backdated = backdated;
  assign o_rewind_busy = (state_r != RW_IDLE);
  assign o_rewind_done = done_r;
  assign o_head_lost = head_lost_r;

  // ASSERTIONS
  // Every property is one clocked expression so that the formal flow can read it as well. The
  // invariants on the indices make the ordering properties inductive.
`ifndef SYNTHESIS
  localparam logic [INDEX_W-1:0] LEVEL_MAX = INDEX_W'(level_limit(DEPTH));
  localparam logic [INDEX_W-1:0] MARK_MAX = INDEX_W'(65536 + level_limit(
      DEPTH
  ));  // largest backdate
  localparam logic [WORD_INDEX_W-1:0] WORD_SPAN = WORD_INDEX_W'(level_limit(
      DEPTH
  ) / SAMPLES_PER_WORD);

  logic [INDEX_W-1:0] last_dlv_r;
  logic dlv_seen_r;
  logic pass2_r;
  logic [INDEX_W-1:0] expect_r;
  logic [INDEX_W-1:0] next_take_r;  // one past the last sample taken
  logic stale_r;  // last delivery has fallen behind the level bound
  logic fresh;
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
      if ((take != 2'd0) && i_dlv) begin
        dlv_seen_r <= 1'b1;
        last_dlv_r <= i_rd_adv - INDEX_W'(1);
        stale_r <= 1'b0;
      end else if ((i_ring.wr_index - last_dlv_r) > LEVEL_MAX) begin
        stale_r <= 1'b1;
      end
      if (take != 2'd0) begin
        next_take_r <= i_rd_adv;
      end
      expect_r <= expect_r + INDEX_W'(take);
      if (jump) begin
        pass2_r <= !i_overrun && ((state_r == RW_SETTLE) ||
                                  ((state_r == RW_CLAMP) && (settle_len_r == '0)));
        expect_r <= jump_index;
      end
    end
  end

  // A delivery older than the level bound is behind every sample the reader can still reach,
  // so the modulo compare is only made against a recent one. Once stale it stays stale until
  // the next delivery, because the distance to the writer wraps after 2^40 samples.
  assign fresh = dlv_seen_r && !stale_r && ((i_ring.wr_index - last_dlv_r) <= LEVEL_MAX);
  assign rewinding = (state_r == RW_CLAMP) || settle_state;
  assign settle_tail = settle_end_r - target_r;

  // PORT RULES
  a_done_not_busy :
  assert property (@(posedge i_clk) !i_rst_n || !o_rewind_done || !o_rewind_busy);

  // ORDER
  a_dlv_increasing :
  assert property (@(posedge i_clk) !i_rst_n || !((take != 2'd0) && i_dlv && fresh) || index_before(
      last_dlv_r, i_dlv_index
  ));

  a_take_in_order :
  assert property (@(posedge i_clk) !i_rst_n || (take == 2'd0) || (i_rd_index == next_take_r) ||
                   gap_pend_r || rewind_pend_r);

  a_pass2_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !(pass2_r && (take != 2'd0)) ||
                   (i_rd_index == expect_r));

  a_rewind_at_earliest :
  assert property (@(posedge i_clk) !i_rst_n || !(jump && !i_overrun) || !index_before(
      jump_index, i_earliest
  ));

  a_earliest_within_lead :
  assert property (@(posedge i_clk) !i_rst_n || ((i_undel - i_earliest) <= INDEX_W'(LEAD)));

  a_clamp_not_past_writer :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !((state_r == RW_CLAMP) && !i_overrun && clamp_lost) || !word_before(
      i_ring.commit, clamp_r
  ));

  // INDEX INVARIANTS
  // Before the first lap every index counts up from zero, so plain compares hold as well.
  a_indices_from_zero :
  assert property (@(posedge i_clk) !i_rst_n || i_ring.filled ||
                   ((i_rd_index <= i_ring.wr_index) && (i_undel <= i_ring.wr_index) &&
                    (!mark_valid_r || (mark_r <= i_ring.wr_index)) &&
                    ((state_r == RW_IDLE) || (target_r <= i_ring.wr_index)) &&
                    (!fresh || (last_dlv_r < i_ring.wr_index))));

  a_mark_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || !mark_valid_r ||
                   ((i_ring.wr_index - mark_r) <= MARK_MAX));

  a_expect_is_read :
  assert property (@(posedge i_clk) !i_rst_n || (expect_r == i_rd_index));

  a_taken_or_flagged :
  assert property (@(posedge i_clk) !i_rst_n || (next_take_r == i_rd_index) || gap_pend_r ||
                   rewind_pend_r);

  // REWIND INVARIANTS
  a_target_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || (state_r == RW_IDLE) ||
                   ((i_ring.wr_index - target_r) <= MARK_MAX));

  a_clamp_target_covers_earliest :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_CLAMP) || ((index_later(
      target_r, i_oldest_index
  ) - i_earliest) <= MARK_MAX));

  a_settle_target_live :
  assert property (@(posedge i_clk) !i_rst_n || !settle_state ||
                   (((target_r - i_earliest) <= MARK_MAX) &&
                    (!i_ring.filled || ((target_r[INDEX_W-1:2] - i_ring.lap) <= WORD_SPAN))));

  a_settle_progress :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_SETTLE) ||
                   (((i_rd_index - target_r) <= INDEX_W'(settle_len_r)) &&
                    (settle_left_r == settle_len_r - 16'(i_rd_index - target_r))));

  a_clamp_sum :
  assert property (@(posedge i_clk) !i_rst_n || (state_r != RW_CLAMP) ||
                   ((clamp_r == i_ring.floor + WORD_INDEX_W'(lift_r)) &&
                    (clamp_near_r == (i_ring.near_full || !clamp_r[WORD_INDEX_W-1]))));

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
  assert property (@(posedge i_clk) !i_rst_n || !(i_issue && (settle_state || pass2_r)) ||
                   !i_ring.filled || !word_before(
      i_fetch, i_ring.lap
  ));

  a_target_in_ring :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !(jump && !i_overrun && ((state_r == RW_CLAMP) || (state_r == RW_SETTLE))) ||
                   !i_ring.filled || !word_before(
      jump_index[INDEX_W-1:2], i_ring.lap
  ));

  a_lift_bound :
  assert property (@(posedge i_clk) !i_rst_n || (32'(lift_r) <= LIFT_LIMIT / SAMPLES_PER_WORD));

  a_skip_near_writer :
  assert property (@(posedge i_clk) !i_rst_n || !skip_valid_r ||
                   ((i_ring.wr_index - skip_end_r) <= LEVEL_MAX));

  // DELIVERY INVARIANTS
  a_dlv_behind_writer :
  assert property (@(posedge i_clk) !i_rst_n || !fresh ||
                   ((i_ring.wr_index - last_dlv_r - INDEX_W'(1)) <= LEVEL_MAX));

  a_undel_after_dlv :
  assert property (@(posedge i_clk) !i_rst_n || !fresh ||
                   ((i_undel - last_dlv_r - INDEX_W'(1)) <= LEVEL_MAX));

  a_read_after_dlv :
  assert property (@(posedge i_clk) !i_rst_n || !fresh ||
                   ((i_rd_index + INDEX_W'(LEAD) - last_dlv_r - INDEX_W'(1)) <=
                    LEVEL_MAX + INDEX_W'(LEAD)));

  a_target_after_dlv :
  assert property (@(posedge i_clk) !i_rst_n || !fresh || !rewinding ||
                   ((target_r + INDEX_W'(LEAD) - last_dlv_r - INDEX_W'(1)) <= MARK_MAX));
`endif

endmodule
