// Stimulus, reference model and checks for one replay ring instance.
module tb_replay_env
  import bgm_pkg::*;
#(
    parameter int DEPTH  = 256,
    parameter int SEED   = 1,
    parameter int PHASES = 40
) (
    input  logic i_clk,
    output logic o_done
);

  // RING CONSTANTS AS SPECIFIED
  localparam longint WORDS = longint'(DEPTH) / 4;
  localparam longint SLACK = (WORDS >= 64) ? WORDS / 16 : 1;  // words skipped after an overrun
  localparam longint MARGIN = 2;  // words kept below a clamped target
  localparam longint PREFETCH = 4;  // words fetched ahead of the read index
  localparam longint STORE = 1 << 20;
  localparam longint LONG_DEPTH = longint'(DEPTH);
  localparam int STARVE_LIMIT = 8;

  localparam int M_IDLE = 0;
  localparam int M_MERGE = 1;
  localparam int M_CLAMP = 2;
  localparam int M_SIZE = 3;
  localparam int M_SETTLE = 4;

  // The lock lag and the lock windows shrink with the ring, so that settle passes stay shorter
  // than half of it
  localparam longint LOCK_LAG = (DEPTH >= 4096) ? 128 : 8;
  localparam int WINDOW_LO = (DEPTH >= 4096) ? 6 : 0;  // lock window, log2 of the bits
  localparam int RECORD_DEPTH = 4;
  localparam longint LEAD = longint'(bgm_replay_pkg::REPLAY_LEAD);  // samples replayed ahead of the undelivered

  // DUT PORTS
  logic rst_n;
  logic clear;
  bgm_wcfg_t cfg;
  logic [15:0] settle_len;
  logic [31:0] farrow_ratio;
  logic [3:0] lock_window;
  logic cfg_load;
  logic presence;
  logic wr_valid;
  bgm_ring_smp_t wr_smp;
  logic [1:0] rd_count;
  bgm_ring_smp_t rd_smp0;
  bgm_ring_smp_t rd_smp1;
  logic [1:0] rd_take;
  logic credit;
  logic mark_set;
  logic [15:0] mark_backdate;
  logic mark_clear;
  logic mark_oldest;
  logic rewind_req;
  logic deliver;
  logic track;
  logic car_lock;
  logic tim_lock;
  logic rewind_busy;
  logic rewind_done;
  logic overrun;
  logic head_lost;
  logic [LEVEL_W-1:0] level;
  logic [INDEX_W-1:0] rd_index;
  logic [INDEX_W-1:0] wr_index;

  bgm_replay #(
      .DEPTH   (DEPTH),
      .LOCK_LAG(int'(LOCK_LAG))
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_cfg          (cfg),
      .i_settle_len   (settle_len),
      .i_farrow_ratio (farrow_ratio),
      .i_lock_window  (lock_window),
      .i_cfg_load     (cfg_load),
      .i_wr_valid     (wr_valid),
      .i_wr_smp       (wr_smp),
      .o_rd_count     (rd_count),
      .o_rd_smp0      (rd_smp0),
      .o_rd_smp1      (rd_smp1),
      .i_rd_take      (rd_take),
      .i_credit       (credit),
      .i_mark_set     (mark_set),
      .i_mark_backdate(mark_backdate),
      .i_mark_clear   (mark_clear),
      .i_mark_oldest  (mark_oldest),
      .i_presence     (presence),
      .i_rewind_req   (rewind_req),
      .i_deliver      (deliver),
      .i_track        (track),
      .i_car_lock     (car_lock),
      .i_tim_lock     (tim_lock),
      .o_rewind_busy  (rewind_busy),
      .o_rewind_done  (rewind_done),
      .o_overrun      (overrun),
      .o_head_lost    (head_lost),
      .o_level        (level),
      .o_rd_index     (rd_index),
      .o_wr_index     (wr_index)
  );

  // PORT PROPERTIES OF THE FORMAL HARNESS
  fv_replay_check #(
      .DEPTH(DEPTH)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_rd_take    (rd_take),
      .i_track      (track),
      .i_car_lock   (car_lock),
      .i_tim_lock   (tim_lock),
      .i_rd_count   (rd_count),
      .i_rd_smp0    (rd_smp0),
      .i_rd_smp1    (rd_smp1),
      .i_overrun    (overrun),
      .i_rewind_busy(rewind_busy),
      .i_head_lost  (head_lost),
      .i_level      (level),
      .i_rd_index   (rd_index),
      .i_wr_index   (wr_index)
  );

  // RANDOM SOURCE
  // A private xorshift keeps each instance's stream fixed whatever the scheduling order.
  longint unsigned rng_state;

  function automatic int unsigned rand_below(input int unsigned limit);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (limit == 0) ? 0 : int'(rng_state[47:16] % limit);
  endfunction

  function automatic bit chance(input int unsigned percent_x10);
    return rand_below(1000) < percent_x10;
  endfunction

  // REFERENCE STATE
  bit [1:0] store[1<<20];  // epoch and ovr of each written sample
  longint r_wr;
  longint r_commit;
  bit r_pend;
  longint r_rd;
  longint r_undel;
  longint r_epoch_end;  // one past the newest epoch sample taken outside the settle pass
  longint r_last_dlv;
  bit r_dlv_seen;
  bit r_mark_valid;
  longint r_mark;
  longint r_target;
  bit r_lost;
  bit r_skip_valid;  // undelivered samples passed over at an epoch sample
  longint r_skip_end;
  bit r_skip_lost;
  int r_state;
  longint r_settle_len;
  longint r_settle_left;
  longint r_span;  // mark to presence decision point
  longint r_decision;
  longint r_ahead;  // decision point past the first undelivered sample, one clock late
  longint r_oldest;  // oldest sample one clock earlier
  longint r_raise;  // the earlier of that and the read index, to which the ring raises its undelivered
  bit r_gap;
  bit r_rew;
  bit r_epoch;
  bit exp_done;
  bit exp_head_lost;
  longint r_settle_min;  // settle length of at least one window
  longint r_settle_end;  // decision point plus the window, frozen while a rewind is formed
  longint r_tail;  // settle end past the clamped target, saturated
  longint m_ratio;  // lock window configuration as the reader side holds it
  int m_window_log2;
  longint m_lock_window;
  longint m_window;
  bit m_seen;  // presence level last seen
  bit m_edge;
  longint m_edge_index;
  longint m_record[$];  // kept presence changes, oldest first
  bit m_base;  // presence below the oldest kept change
  longint last_epoch;  // stimulus side, restarts with the index

  // Inputs of the previous cycle, replayed into the model after the clock edge
  typedef struct {
    bit rst_n;
    bit clear;
    bit wr_valid;
    bit wr_epoch;
    bit wr_ovr;
    longint take;
    bit dlv;
    longint dlv_first;
    bit mark_set;
    longint backdate;
    bit mark_clear;
    bit mark_oldest;
    bit rewind_req;
    bit replay_en;
    int dlog2;
    longint settle_len;
    longint ratio;
    int window_log2;
    bit cfg_load;
    bit presence;
  } cycle_in_t;

  cycle_in_t prev;
  bit have_prev;

  int starve;  // clocks a committed sample has waited unpresented
  bit trace_on;
  longint trace_from;

  // COVERAGE COUNTERS
  int n_overrun;
  int n_rewind;
  int n_head_lost;
  int n_no_rewind;
  int n_abort;
  int n_epoch_carry;
  int n_pass2;
  int n_take2;
  longint n_dlv;
  int n_clear;
  int n_reset;
  int n_drain;
  int n_lost_clean;  // lost-head rewinds with a free-running reader
  int n_epoch_raise;  // first undelivered sample raised past an epoch sample read without dlv
  int n_settle_cut;  // settle passes ended before an epoch sample
  int n_skip_lost;  // rewinds from a mark before samples passed over at an epoch sample
  int n_extended;  // settle passes run on past a presence decision point
  int n_window_end;  // settle passes sized from a target past the decision point
  int n_clamp_shorter;  // clamped targets that shortened the settle pass
  int n_lead;  // rewinds whose earliest target lies before the first undelivered sample
  longint n_lead_held;  // samples presented below the first undelivered sample while delivering
  int n_record_drop;  // presence changes dropped from a full record
  int n_record_retire;
  longint n_present_taken;  // samples taken with present set
  longint first_present;  // index of the first of them
  int n_present_lag;  // rise and fall read back by a reader lagging by more than the backdate
  longint n_unlocked;  // samples presented in TRACK with a lock detector low

  task automatic fail(input string msg);
    $fatal(1, "[replay %0d] cycle %0t: %s (rd %0d wr %0d state %0d)", DEPTH, $time, msg, r_rd,
           r_wr, r_state);
  endtask

  function automatic void ref_reset();
    r_wr = 0;
    r_commit = 0;
    r_pend = 0;
    r_rd = 0;
    r_undel = 0;
    r_epoch_end = 0;
    r_last_dlv = 0;
    r_dlv_seen = 0;
    r_mark_valid = 0;
    r_mark = 0;
    r_target = 0;
    r_lost = 0;
    r_skip_valid = 0;
    r_skip_end = 0;
    r_skip_lost = 0;
    r_state = M_IDLE;
    r_settle_len = 0;
    r_settle_left = 0;
    r_span = 0;
    r_decision = 0;
    r_ahead = 0;
    r_oldest = 0;
    r_raise = 0;
    r_gap = 0;
    r_rew = 0;
    r_epoch = 0;
    exp_done = 0;
    exp_head_lost = 0;
    r_settle_min = 0;
    r_settle_end = 0;
    r_tail = 0;
    m_seen = 0;
    m_edge = 0;
    m_edge_index = 0;
    m_record.delete();
    m_base = 0;
    last_epoch = -LONG_DEPTH;
  endfunction

  function automatic longint saturate(input longint value);
    return (value < 0) ? 0 : ((value > 65535) ? 65535 : value);
  endfunction

  // Presence of sample n as the record holds it
  function automatic bit present_at(input longint n);
    bit level;
    level = m_base;
    foreach (m_record[k]) if (m_record[k] <= n) level = !level;
    return level;
  endfunction

  function automatic longint later(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // MODEL STEP
  // Advance the model over one clock edge. Whether the DUT took an overrun is only known
  // inside a window set by its prefetch depth, so the choice is read from o_overrun and
  // checked against that window.
  task automatic ref_step(input cycle_in_t c, input bit overrun_seen, input bit done_seen);
    longint rd0;
    longint commit0;
    longint undel0;
    longint earliest0;
    longint wr0;
    longint lost_word;
    longint floor_word;
    longint floor_index;
    longint lo;
    longint hi;
    longint settle_left0;
    bit must;
    bit may;
    bit epoch_taken;
    bit cut;
    bit skip_valid0;
    longint skip_end0;
    bit skip_hit;
    bit epoch_skip;
    bit clamp_lost;
    longint ahead0;
    longint extend;
    longint undel_ring;
    longint window0;
    longint end_next;
    longint oldest0;
    bit config_take;
    bit retire;

    // Lock window copy: loaded in reset, on cfg_load and as an epoch sample is taken
    config_take = (c.take > 0) && (store[20'(r_rd%STORE)][1] || r_epoch ||
                                   ((c.take == 2) && store[20'((r_rd+1)%STORE)][1]));
    window0 = m_window;
    if (!c.rst_n) begin
      m_window = 0;
      m_lock_window = 0;
    end else begin
      m_window = (m_lock_window + LOCK_LAG > 65535) ? 65535 : m_lock_window + LOCK_LAG;
      m_lock_window = saturate(m_ratio >> (15 - m_window_log2));
    end
    if (!c.rst_n || c.cfg_load || config_take) begin
      m_ratio = c.ratio >> 13;
      m_window_log2 = c.window_log2;
    end

    exp_done = 0;
    exp_head_lost = 0;
    if (!c.rst_n || c.clear) begin
      if (overrun_seen) fail("overrun pulse after reset or clear");
      ref_reset();
      return;
    end

    rd0 = r_rd;
    commit0 = r_commit;
    undel0 = r_undel;
    earliest0 = later(later(r_undel, r_raise) - LEAD, later(r_epoch_end, r_raise));
    wr0 = r_wr;
    settle_left0 = r_settle_left;
    skip_valid0 = r_skip_valid;
    skip_end0 = r_skip_end;
    skip_hit = 0;
    epoch_skip = 0;
    ahead0 = r_ahead;
    end_next = (r_state == M_IDLE) ? r_decision + window0 : r_settle_end;
    oldest0 = (commit0 >= WORDS) ? (commit0 - WORDS) * 4 : 0;

    // Presence record: a change is kept at its backdated index until the reader has reached it
    // and so has the first undelivered or the oldest sample, and a full record drops its oldest
    // change
    retire = (m_record.size() > 0) && (m_record[0] <= rd0) &&
        ((m_record[0] <= earliest0) || (m_record[0] <= oldest0));
    if (retire || (m_edge && (m_record.size() == RECORD_DEPTH))) begin
      void'(m_record.pop_front());
      m_base = !m_base;
      if (retire) n_record_retire++;
      else n_record_drop++;
    end
    if (m_edge) m_record.push_back(m_edge_index);
    m_edge = c.presence != m_seen;
    m_seen = c.presence;
    m_edge_index = (wr0 < c.backdate) ? 0 : wr0 - c.backdate;

    undel_ring = later(undel0, r_raise);
    // The ring raises its decision point to the oldest sample, as it does the undelivered one
    r_ahead = saturate((c.mark_set ? wr0 : later(r_decision, r_oldest)) - undel_ring + LEAD);
    r_oldest = (commit0 >= WORDS) ? (commit0 - WORDS) * 4 : 0;
    r_raise = (rd0 < r_oldest) ? rd0 : r_oldest;

    // Reads
    // Outside the settle pass an epoch sample moves the first undelivered sample past it.
    if (c.take > 0) begin
      epoch_taken = store[20'(r_rd%STORE)][1] || r_epoch ||
          ((c.take == 2) && store[20'((r_rd+1)%STORE)][1]);
      if (epoch_taken && (r_state != M_SETTLE)) r_epoch_end = r_rd + c.take;
      if (!c.dlv && epoch_taken && (r_state != M_SETTLE)) begin
        r_undel = r_rd + c.take;
        epoch_skip = 1;
        n_epoch_raise++;
      end
      if (c.dlv) begin
        if (r_dlv_seen && (c.dlv_first <= r_last_dlv)) fail("delivered index did not increase");
        r_dlv_seen = 1;
        r_last_dlv = r_rd + c.take - 1;
        r_undel = r_rd + c.take;
        n_dlv += c.take;
      end
      r_gap   = 0;
      r_rew   = 0;
      r_epoch = 0;
      r_rd += c.take;
      if (r_state == M_SETTLE) r_settle_left -= c.take;
      if (c.take == 2) n_take2++;
    end

    // Overrun window
    must = 0;
    may  = 0;
    if (r_pend && (commit0 >= WORDS)) begin
      lost_word = commit0 - WORDS;
      if ((r_state == M_SIZE) || (r_state == M_SETTLE)) begin
        must = (r_target / 4) <= lost_word;
        may  = must;
      end else begin
        must = (rd0 / 4 + PREFETCH) <= lost_word;
        may  = (rd0 / 4) <= lost_word;
      end
    end
    if (overrun_seen && !may) fail("overrun without a lapped reader");
    if (!overrun_seen && must) fail("lapped reader was not moved");

    // Rewind sequence
    case (r_state)
      M_IDLE: begin
        if (c.rewind_req) begin
          if (r_mark_valid && c.replay_en && (c.dlog2 != 0)) begin
            r_state = M_MERGE;
            r_target = r_mark;
            // The floor is lifted by the pass that the unclamped target would need: one lock
            // window past the later of the target and the decision point
            extend = (ahead0 < r_span) ? ahead0 : r_span;
            r_settle_len = (c.settle_len == 0) ? 0 :
                later(c.settle_len, saturate(window0 + extend));
            r_settle_min = later(c.settle_len, window0);
          end else begin
            exp_done = 1;
            n_no_rewind++;
          end
          r_mark_valid = 0;
        end
      end
      M_MERGE: begin
        skip_hit = skip_valid0 && (r_target < skip_end0);
        r_skip_lost = skip_hit;
        if (skip_hit) n_skip_lost++;
        if (earliest0 < later(undel0, r_raise)) n_lead++;
        r_target = later(r_target, earliest0);
        r_state  = M_CLAMP;
      end
      M_CLAMP: begin
        if (!overrun_seen) begin
          floor_word = commit0 - WORDS + MARGIN + ((r_settle_len < DEPTH / 2) ?
                                                    r_settle_len : DEPTH / 2) / 4;
          floor_index = (floor_word >= 0) ? floor_word * 4 : 0;
          clamp_lost = r_target < floor_index;
          r_lost = clamp_lost || r_skip_lost;
          if (clamp_lost) r_target = floor_index;
          if (r_lost) n_head_lost++;
          exp_head_lost = r_lost;
          r_rd = r_target;
          r_rew = 1;
          r_tail = saturate(r_settle_end - r_target);
          n_rewind++;
          if (r_settle_len == 0) begin
            r_gap = r_gap || r_lost;
            exp_done = 1;
            r_state = M_IDLE;
            n_pass2++;
          end else begin
            r_state = M_SIZE;
          end
        end
      end
      // The pass ends one lock window past the later of the target and the decision point, and
      // is never shorter than the settle length
      M_SIZE: begin
        if (overrun_seen) begin
          exp_done = 1;
          r_state  = M_IDLE;
          n_abort++;
        end else begin
          if (r_tail > r_settle_min) n_extended++;
          if (r_target >= r_decision) n_window_end++;
          if (later(r_tail, r_settle_min) < r_settle_len) n_clamp_shorter++;
          if (later(r_tail, r_settle_min) > r_settle_len)
            fail("settle pass longer than its floor lift");
          r_settle_len = later(r_tail, r_settle_min);
          r_settle_left = r_settle_len;
          r_state = M_SETTLE;
        end
      end
      // The DUT ends pass 1 early once an epoch sample is at the head of its queue. The model
      // takes that moment from o_rewind_done and checks the sample.
      default: begin
        cut = done_seen && !overrun_seen && (settle_left0 != 0);
        if (cut) begin
          if ((c.take != 0) || (rd0 >= commit0 * 4) || !store[20'(rd0%STORE)][1]) begin
            fail("settle pass ended early without an epoch sample at its head");
          end
          n_settle_cut++;
        end
        if (overrun_seen) begin
          exp_done = 1;
          r_state  = M_IDLE;
          n_abort++;
        end else if ((settle_left0 == 0) || cut) begin
          r_rd = r_target;
          r_rew = 1;
          r_gap = r_gap || r_lost;
          exp_done = 1;
          r_state = M_IDLE;
          n_pass2++;
        end
      end
    endcase

    // Overrun jump and epoch carry
    if (overrun_seen) begin
      lo = rd0 + c.take;
      hi = (commit0 - WORDS + 1 + SLACK) * 4;
      for (longint k = lo; k < hi; k++) begin
        if (store[20'(k%STORE)][1]) begin
          if (!r_epoch) n_epoch_carry++;
          r_epoch = 1;
        end
      end
      r_gap = 1;
      r_rd  = hi;
      n_overrun++;
    end

    // Skipped samples: forgotten below the oldest sample or once reported
    if (skip_hit || (skip_end0 < ((commit0 >= WORDS) ? (commit0 - WORDS) * 4 : 0))) begin
      r_skip_valid = 0;
    end
    if (epoch_skip) begin
      r_skip_valid = 1;
      r_skip_end   = rd0 + c.take;
    end

    // Mark, later requests win
    if (c.mark_oldest) begin
      r_mark_valid = 1;
      r_mark = later((commit0 >= WORDS) ? (commit0 - WORDS) * 4 : 0, earliest0);
      r_span = 0;
      r_decision = r_mark;
    end
    if (c.mark_set) begin
      r_mark_valid = 1;
      r_mark = (wr0 < c.backdate) ? 0 : wr0 - c.backdate;
      r_span = wr0 - r_mark;
      r_decision = wr0;
    end
    if (c.mark_clear) r_mark_valid = 0;
    r_settle_end = end_next;

    // Writer
    if (r_pend) r_commit++;
    r_pend = 0;
    if (c.wr_valid) begin
      store[20'(r_wr%STORE)] = {c.wr_epoch, c.wr_ovr};
      if ((r_wr % 4) == 3) r_pend = 1;
      r_wr++;
    end
  endtask

  // PER-CYCLE CHECKS
  task automatic check_state();
    if (rd_index != INDEX_W'(r_rd)) fail($sformatf("o_rd_index %0d", rd_index));
    if (wr_index != INDEX_W'(r_wr)) fail($sformatf("o_wr_index %0d", wr_index));
    if (level != LEVEL_W'(r_wr - r_rd)) fail($sformatf("o_level %0d", level));
    if (rewind_busy != (r_state != M_IDLE)) fail("o_rewind_busy");
    if (rewind_done != exp_done) fail("o_rewind_done");
    if (head_lost != exp_head_lost) fail("o_head_lost");
  endtask

  task automatic check_sample(input bgm_ring_smp_t smp, input longint index, input bit first);
    bgm_flags_t flags;
    bit [1:0] stored;
    stored = store[20'(index%STORE)];
    flags = '0;
    flags.ovr = stored[0];
    flags.epoch = stored[1] || (first && r_epoch);
    flags.gap = first && r_gap;
    flags.rewind = first && r_rew;
    flags.settle = (r_state == M_SETTLE);
    flags.dlv = deliver && (r_state != M_SETTLE) && (index >= r_undel);
    flags.notrack = !track || !car_lock || !tim_lock;
    flags.present = present_at(index);
    if (index >= r_wr) fail("sample presented before it was written");
    if (smp.i != RING_W'(index)) fail($sformatf("sample I %0d for index %0d", smp.i, index));
    if (smp.q != RING_W'(index >> RING_W)) fail($sformatf("sample Q for index %0d", index));
    if (smp.flags != flags) begin
      fail($sformatf("flags %b expected %b at index %0d", smp.flags, flags, index));
    end
  endtask

  task automatic check_presentation();
    longint count;
    count = longint'(rd_count);
    if (count > 2) fail("count above two");
    if ((!credit || (r_state == M_MERGE) || (r_state == M_CLAMP) || (r_state == M_SIZE)) &&
        (count != 0)) begin
      fail("samples presented while reading is held");
    end
    if ((r_state == M_SETTLE) && (count > r_settle_left)) fail("settle pass overran");
    if ((r_state == M_SETTLE) && (((count >= 1) && store[20'(r_rd%STORE)][1]) ||
                                  ((count >= 2) && store[20'((r_rd+1)%STORE)][1]))) begin
      fail("epoch sample presented in the settle pass");
    end
    if (r_rd + count > r_commit * 4) fail("uncommitted sample presented");
    if (count >= 1) check_sample(rd_smp0, r_rd, 1'b1);
    if ((count >= 1) && track && !(car_lock && tim_lock)) n_unlocked++;
    if ((count >= 1) && deliver && (r_state != M_SETTLE) && (r_rd < r_undel)) n_lead_held++;
    if (count >= 2) check_sample(rd_smp1, r_rd + 1, 1'b0);

    // Progress whenever a committed sample waits and reading is allowed
    if (credit && rst_n && !clear && (r_rd < r_commit * 4) && (count == 0) &&
        ((r_state == M_IDLE) || ((r_state == M_SETTLE) && (r_settle_left > 0)))) begin
      starve++;
      if (starve > STARVE_LIMIT) fail("reader starved");
    end else begin
      starve = 0;
    end
  endtask

  // STIMULUS KNOBS
  int spacing;  // clocks per written sample
  int credit_on_pct;
  int take_max_pct;
  int rewind_pct_x10;
  int mark_pct_x10;
  int deliver_flip_pct_x10;
  bit hold_credit_low;
  bit take_greedy;
  int spacing_phase;
  int settle_pick;
  bit force_mark;
  bit force_rewind;
  bit force_epoch;  // the next written sample carries epoch
  bit no_epochs;  // no random epoch samples
  int deliver_request;  // level applied in the next cycle, -1 for none
  int settle_force;  // settle length of the next cycle, -1 for random
  int presence_flip_x10;
  int presence_request;  // level applied in the next cycle, -1 for none
  longint presence_wr;  // write index in the cycle of that level
  int backdate_force;  // mark and presence backdate, -1 for random

  // ONE CLOCK OF STIMULUS
  task automatic drive_cycle(input bit allow_events);
    cycle_in_t c;

    @(negedge i_clk);
    if (have_prev) ref_step(prev, overrun, rewind_done);
    if (trace_on && ($time > trace_from)) begin
      $display("%0t [%0d] rd %0d/%0d wr %0d commit %0d state %0d overrun %b done %b count %0d",
               $time, DEPTH, rd_index, r_rd, r_wr, r_commit, r_state, overrun, rewind_done,
               rd_count);
    end
    check_state();

    // Inputs for this cycle
    clear = 1'b0;
    rst_n = 1'b1;
    wr_valid = (spacing_phase == 0);
    spacing_phase = (spacing_phase + 1) % spacing;
    wr_smp = '0;
    wr_smp.i = RING_W'(r_wr);
    wr_smp.q = RING_W'(r_wr >> RING_W);
    wr_smp.flags.ovr = chance(100);
    // Epochs are kept over half a ring apart, as register commits are in use
    wr_smp.flags.epoch = wr_valid && (r_wr - last_epoch > LONG_DEPTH / 2 + 16) &&
        (rand_below(DEPTH) == 0) && !no_epochs;
    if (force_epoch && wr_valid) begin
      wr_smp.flags.epoch = 1'b1;
      force_epoch = 0;
    end
    if (wr_smp.flags.epoch) last_epoch = r_wr;
    wr_smp.flags.lowq = chance(500);  // not stored, so must read back as zero
    if (hold_credit_low) credit = 1'b0;
    else if (chance(50)) credit = rand_below(100) < credit_on_pct;
    mark_set = force_mark || (allow_events && chance(mark_pct_x10));
    mark_backdate = 16'(rand_below(4) == 0 ? rand_below(65536) : rand_below(DEPTH));
    if (backdate_force >= 0) mark_backdate = 16'(backdate_force);
    if (chance(presence_flip_x10)) presence = !presence;
    if (presence_request >= 0) begin
      presence = presence_request[0];
      presence_wr = r_wr;
    end
    presence_request = -1;
    cfg_load = chance(2);
    if (chance(2)) begin
      farrow_ratio = 32'h4000_0000 + 32'(rand_below(32'h4000_0000));
      lock_window  = 4'(WINDOW_LO + rand_below(4));
    end
    mark_oldest = allow_events && chance(mark_pct_x10 / 4);
    mark_clear  = allow_events && chance(mark_pct_x10 / 6);
    rewind_req  = force_rewind || (allow_events && chance(rewind_pct_x10));
    if (allow_events && chance(deliver_flip_pct_x10)) deliver = !deliver;
    if (deliver_request >= 0) deliver = deliver_request[0];
    deliver_request = -1;
    if (chance(5)) track = !track;
    if (chance(car_lock ? 3 : 20)) car_lock = !car_lock;
    if (chance(tim_lock ? 3 : 20)) tim_lock = !tim_lock;
    cfg.replay_en = !chance(30);
    cfg.dlog2 = chance(30) ? 3'd0 : 3'(1 + rand_below(6));
    settle_len = 16'(rand_below(4) == 0 ? 0 : rand_below(settle_pick + 1));
    if (settle_force >= 0) settle_len = 16'(settle_force);
    if (force_rewind) begin
      cfg.replay_en = 1'b1;
      cfg.dlog2 = 3'd2;
    end

    #1;
    if (take_greedy) rd_take = rd_count;
    else if (rand_below(100) < take_max_pct) rd_take = rd_count;
    else rd_take = 2'(rand_below(int'(rd_count) + 1));
    if ((rd_take != 0) && rd_smp0.flags.present) begin
      if (n_present_taken == 0) first_present = r_rd;
      n_present_taken++;
    end
    if ((rd_take == 2) && rd_smp1.flags.present) n_present_taken++;
    #1;
    check_presentation();

    c.rst_n = rst_n;
    c.clear = clear;
    c.wr_valid = wr_valid;
    c.wr_epoch = wr_smp.flags.epoch;
    c.wr_ovr = wr_smp.flags.ovr;
    c.take = longint'(rd_take);
    // Samples below the first undelivered sample are replayed without dlv
    c.dlv = deliver && (r_state != M_SETTLE) && (c.take > 0) && (r_rd + c.take - 1 >= r_undel);
    c.dlv_first = (r_rd >= r_undel) ? r_rd : r_rd + 1;
    c.mark_set = mark_set;
    c.backdate = longint'(mark_backdate);
    c.mark_clear = mark_clear;
    c.mark_oldest = mark_oldest;
    c.rewind_req = rewind_req;
    c.replay_en = cfg.replay_en;
    c.dlog2 = int'(cfg.dlog2);
    c.settle_len = longint'(settle_len);
    c.ratio = longint'(farrow_ratio);
    c.window_log2 = int'(lock_window);
    c.cfg_load = cfg_load;
    c.presence = presence;
    prev = c;
    have_prev = 1;
  endtask

  // Reset or clear in the middle of traffic, with traffic again in the next cycle
  task automatic drive_reset(input bit is_clear);
    cycle_in_t c;
    @(negedge i_clk);
    if (have_prev) ref_step(prev, overrun, rewind_done);
    check_state();
    rst_n = is_clear;
    clear = is_clear;
    wr_valid = chance(500);
    wr_smp = '0;
    rd_take = 2'd0;
    rewind_req = chance(500);
    mark_set = chance(500);
    cfg_load = 1'b0;
    #2;
    c = prev;
    c.rst_n = rst_n;
    c.clear = clear;
    c.take = 0;
    c.cfg_load = 1'b0;
    c.presence = presence;
    prev = c;
    starve = 0;
    if (is_clear) n_clear++;
    else n_reset++;
  endtask

  // PHASES
  task automatic run_phase(input int kind);
    int cycles;
    int backlog;
    int overruns;
    int aborts;
    int lost;
    int passes;
    int raises;
    int cuts;
    int drops;
    int ends;
    longint rise;
    longint fall;
    starve = 0;
    hold_credit_low = 0;
    take_greedy = 0;
    spacing = 1 << rand_below(5);
    spacing_phase = 0;
    credit_on_pct = 50 + rand_below(51);
    take_max_pct = rand_below(101);
    rewind_pct_x10 = 1 + rand_below(5);
    mark_pct_x10 = 2 + rand_below(8);
    deliver_flip_pct_x10 = rand_below(4);
    settle_pick = (rand_below(3) == 0) ? 4 : rand_below(DEPTH);
    cycles = 2000 + rand_below((DEPTH < 4096) ? 8 * DEPTH : 30000);

    unique case (kind)
      // Mixed traffic with marks and rewinds
      0: begin
        repeat (cycles) drive_cycle(1'b1);
      end

      // Stalled consumer: overruns, then recovery
      1: begin
        credit_on_pct = rand_below(20);
        spacing = 1;
        hold_credit_low = 1;
        repeat (DEPTH + 64 + rand_below(DEPTH / 4)) drive_cycle(1'b1);
        hold_credit_low = 0;
        spacing = 1 + rand_below(2);
        repeat (cycles + DEPTH) drive_cycle(1'b1);
      end

      // Mark, fill past the ring, then rewind with the mark overwritten
      2: begin
        spacing = 2 + rand_below(3);
        credit_on_pct = 100;
        deliver_request = 0;
        repeat (400) drive_cycle(1'b0);
        force_mark = 1;
        drive_cycle(1'b0);
        force_mark = 0;
        repeat (spacing * (DEPTH + 64 + rand_below(DEPTH))) drive_cycle(1'b0);
        force_rewind = 1;
        drive_cycle(1'b0);
        force_rewind = 0;
        deliver_request = 1;
        repeat (cycles) drive_cycle(1'b0);
      end

      // Lost head with a reader that is never held back must reach pass 2 without an overrun.
      // The settle pass is long enough to outlast a floor only two words above the oldest word.
      // An epoch sample read after the mark would move the rewind past it, so there is none.
      4: begin
        no_epochs = 1;
        spacing = 1;
        credit_on_pct = 100;
        credit = 1;
        take_greedy = 1;
        deliver_request = 0;
        repeat (400) drive_cycle(1'b0);
        force_mark = 1;
        drive_cycle(1'b0);
        force_mark = 0;
        repeat (DEPTH + 64 + rand_below(DEPTH)) drive_cycle(1'b0);
        spacing = 2 << rand_below((DEPTH >= 4096) ? 4 : 2);
        repeat (64) drive_cycle(1'b0);
        overruns = n_overrun;
        aborts = n_abort;
        lost = n_head_lost;
        passes = n_pass2;
        ends = n_window_end;
        settle_force = (DEPTH >= 4096) ? 1600 : DEPTH / 2;
        force_rewind = 1;
        drive_cycle(1'b0);
        force_rewind = 0;
        settle_force = -1;
        deliver_request = 1;
        repeat (cycles) drive_cycle(1'b0);
        if ((n_head_lost != lost + 1) || (n_pass2 != passes + 1) || (n_abort != aborts) ||
            (n_overrun != overruns) || (n_window_end != ends + 1)) begin
          fail($sformatf(
               "lost-head rewind at D = %0d: head lost %0d, pass 2 %0d, aborted %0d, overruns %0d, past the decision point %0d",
               spacing,
               n_head_lost - lost,
               n_pass2 - passes,
               n_abort - aborts,
               n_overrun - overruns,
               n_window_end - ends
               ));
        end
        n_lost_clean++;
        no_epochs = 0;
      end

      // Epoch samples around a rewind. The first is read live before the rewind, so the rewind
      // must start after it and report the samples between the mark and it as a lost head. The
      // second is written while the settle pass waits for the writer, so pass 1 must end before
      // it and pass 2 must take it.
      5: begin
        drive_reset(1'b1);
        spacing = 2;
        credit_on_pct = 100;
        credit = 1;
        take_greedy = 1;
        deliver_request = 0;
        repeat (200) drive_cycle(1'b0);
        force_mark = 1;
        drive_cycle(1'b0);
        force_mark = 0;
        repeat (100) drive_cycle(1'b0);
        raises = n_epoch_raise;
        cuts = n_settle_cut;
        passes = n_pass2;
        lost = n_skip_lost;
        force_epoch = 1;
        repeat (60) drive_cycle(1'b0);
        settle_force = 64;
        force_rewind = 1;
        drive_cycle(1'b0);
        force_rewind = 0;
        settle_force = -1;
        repeat (16) drive_cycle(1'b0);
        force_epoch = 1;
        deliver_request = 1;
        repeat (cycles) drive_cycle(1'b0);
        if ((n_epoch_raise == raises) || (n_settle_cut != cuts + 1) || (n_pass2 != passes + 1) ||
            (n_skip_lost != lost + 1)) begin
          fail($sformatf(
               "epochs around a rewind: raises %0d, settle cuts %0d, pass 2 %0d, skipped heads %0d",
               n_epoch_raise - raises,
               n_settle_cut - cuts,
               n_pass2 - passes,
               n_skip_lost - lost
               ));
        end
      end

      // Presence rise and fall read back by a reader that lags the writer by more than the
      // backdate, then more changes than the record holds
      6: begin
        drive_reset(1'b1);
        presence_flip_x10 = 0;
        presence = 1'b0;
        spacing = 1;
        hold_credit_low = 1;
        take_greedy = 1;
        deliver_request = 1;
        backdate_force = (DEPTH >= 4096) ? 1000 : 40;
        backlog = (DEPTH >= 4096) ? 3200 : 160;
        repeat (backdate_force + backlog / 4) drive_cycle(1'b0);
        presence_request = 1;
        drive_cycle(1'b0);
        rise = presence_wr;
        repeat (backlog / 2) drive_cycle(1'b0);
        presence_request = 0;
        drive_cycle(1'b0);
        fall = presence_wr;
        repeat (backlog / 4) drive_cycle(1'b0);
        if (rd_index + backdate_force >= fall) fail("reader not behind the fall");
        n_present_taken = 0;
        hold_credit_low = 0;
        credit_on_pct = 100;
        credit = 1;
        repeat (backlog * 2) drive_cycle(1'b0);
        if ((n_present_taken != fall - rise) || (first_present != rise - backdate_force)) begin
          fail($sformatf(
               "present from %0d for %0d samples, expected from %0d for %0d",
               first_present,
               n_present_taken,
               rise - backdate_force,
               fall - rise
               ));
        end
        n_present_lag++;

        drops = n_record_drop;
        hold_credit_low = 1;
        repeat (backdate_force + backlog / 8) drive_cycle(1'b0);
        for (int k = 0; k < RECORD_DEPTH + 2; k++) begin
          presence_request = int'(!presence);
          repeat (backlog / 8) drive_cycle(1'b0);
        end
        hold_credit_low = 0;
        credit = 1;
        repeat (backlog * 2) drive_cycle(1'b0);
        if (n_record_drop != drops + 2) fail($sformatf("record drops %0d", n_record_drop - drops));
        backdate_force = -1;
        presence_flip_x10 = 2;
      end

      // Two samples per clock draining a backlog at one written sample per clock
      default: begin
        drive_reset(1'b1);
        spacing = 1;
        hold_credit_low = 1;
        backlog = DEPTH / 2;
        repeat (backlog) drive_cycle(1'b0);
        hold_credit_low = 0;
        credit_on_pct = 100;
        credit = 1;
        take_greedy = 1;
        repeat (backlog * 2 + 64) drive_cycle(1'b0);
        if (level > 16) fail($sformatf("backlog not drained at D = 1, level %0d", level));
        n_drain++;
      end
    endcase

    if (chance(150)) drive_reset(chance(500));
  endtask

  // MAIN

  initial begin
    trace_on = $test$plusargs("trace");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(SEED);
    o_done = 1'b0;
    have_prev = 0;
    force_mark = 0;
    force_rewind = 0;
    force_epoch = 0;
    no_epochs = 0;
    deliver_request = -1;
    settle_force = -1;
    backdate_force = -1;
    presence_flip_x10 = 2;
    presence_request = -1;
    presence = 1'b0;
    cfg_load = 1'b0;
    farrow_ratio = 32'h4800_0000;
    lock_window = 4'(WINDOW_LO + 2);
    m_ratio = longint'(farrow_ratio) >> 13;
    m_window_log2 = int'(lock_window);
    m_lock_window = saturate(m_ratio >> (15 - m_window_log2));
    m_window = saturate(m_lock_window + LOCK_LAG);
    rst_n = 1'b0;
    clear = 1'b0;
    cfg = '0;
    settle_len = '0;
    wr_valid = 1'b0;
    wr_smp = '0;
    rd_take = '0;
    credit = 1'b1;
    mark_set = 1'b0;
    mark_backdate = '0;
    mark_clear = 1'b0;
    mark_oldest = 1'b0;
    rewind_req = 1'b0;
    deliver = 1'b0;
    track = 1'b0;
    car_lock = 1'b0;
    tim_lock = 1'b0;
    ref_reset();
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;
    @(negedge i_clk);

    for (int p = 0; p < PHASES; p++) begin
      run_phase((p < 7) ? p : int'(rand_below(7)));
    end

    $display("[replay %0d] overruns %0d, rewinds %0d, head lost %0d, no rewind %0d, aborted %0d",
             DEPTH, n_overrun, n_rewind, n_head_lost, n_no_rewind, n_abort);
    $display("[replay %0d] pass 2 %0d, epoch carries %0d, two-sample takes %0d, delivered %0d",
             DEPTH, n_pass2, n_epoch_carry, n_take2, n_dlv);
    $display("[replay %0d] clears %0d, resets %0d, drains %0d, clean lost heads %0d", DEPTH,
             n_clear, n_reset, n_drain, n_lost_clean);
    $display("[replay %0d] presented in TRACK without lock %0d", DEPTH, n_unlocked);
    $display("[replay %0d] undelivered raised at an epoch %0d, settle passes cut at an epoch %0d",
             DEPTH, n_epoch_raise, n_settle_cut);
    $display("[replay %0d] heads lost to samples skipped at an epoch %0d", DEPTH, n_skip_lost);
    $display("[replay %0d] settle passes run on past the decision point %0d", DEPTH, n_extended);
    $display("[replay %0d] settle passes from a target past the decision point %0d", DEPTH,
             n_window_end);
    $display("[replay %0d] settle passes shortened by the clamp %0d", DEPTH, n_clamp_shorter);
    $display("[replay %0d] rewinds led before the undelivered %0d, samples held without dlv %0d",
             DEPTH, n_lead, n_lead_held);
    $display("[replay %0d] presence changes retired %0d, dropped from a full record %0d", DEPTH,
             n_record_retire, n_record_drop);
    if ((n_overrun == 0) || (n_pass2 == 0) || (n_head_lost == 0) || (n_drain == 0) ||
        (n_take2 == 0) || (n_lost_clean == 0) || (n_unlocked == 0) || (n_epoch_raise == 0) ||
        (n_settle_cut == 0) || (n_skip_lost == 0) || (n_extended == 0) || (n_window_end == 0) ||
        (n_clamp_shorter == 0) || (n_record_retire == 0) || (n_record_drop == 0) ||
        (n_present_lag == 0) || (n_lead == 0) || (n_lead_held == 0)) begin
      fail("a required event was never reached");
    end

    // Park the instance in reset while the other one finishes
    @(negedge i_clk);
    rd_take = 2'd0;
    wr_valid = 1'b0;
    rst_n = 1'b0;
    o_done = 1'b1;
  end

endmodule
