// Replay ring of decimated samples with mark, two-pass rewind and overrun recovery.
module bgm_replay
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH    = RING_DEPTH,
    parameter int LOCK_LAG = 128,         // ring samples read before the level of a window arrives
    parameter int LEAD     = REPLAY_LEAD  // samples a rewind replays before the first undelivered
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

  localparam int EPOCH_AGE_LIMIT = level_limit(DEPTH) + SAMPLES_PER_WORD;  // past any dropped range

  if ((DEPTH < 16) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("bgm_replay DEPTH must be a power of two of at least 16");
  end

  // WRITER TO READER AND REWIND
  bgm_ring_writer_t ring;
  logic [INDEX_W-1:0] oldest_index;
  logic near_nxt;
  logic overrun;
  logic issue;
  bgm_ring_word_t ram_rdata;

  // READER TO WRITER AND REWIND
  logic [WORD_INDEX_W-1:0] fetch;
  logic [QCOUNT_W-1:0] qcount;
  logic issued;
  logic dlv;
  logic settle_cut;
  logic epoch_taken;
  logic [INDEX_W-1:0] rd_adv;
  logic [INDEX_W-1:0] rd_index;
  logic [INDEX_W-1:0] undel;
  logic [INDEX_W-1:0] earliest;
  logic [INDEX_W-1:0] dlv_index;

  // REWIND TO WRITER AND READER
  bgm_rewind_state_e state;
  logic hold_target;
  logic [WORD_INDEX_W-1:0] target_word;
  logic [15:0] settle_left;
  logic jump;
  logic [INDEX_W-1:0] jump_index;
  logic gap_pend;
  logic rewind_pend;
  logic [INDEX_W-1:0] backdated;

  // RECORD AND EPOCH CARRY TO READER
  logic present0;
  logic present1;
  logic epoch_hit;

  // WRITER AND RAM PORT
  bgm_replay_writer #(
      .DEPTH(DEPTH)
  ) u_writer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_wr_valid    (i_wr_valid),
      .i_wr_smp      (i_wr_smp),
      .i_hold_target (hold_target),
      .i_target_word (target_word),
      .i_fetch       (fetch),
      .i_qcount      (qcount),
      .i_issued      (issued),
      .o_ring        (ring),
      .o_oldest_index(oldest_index),
      .o_near_nxt    (near_nxt),
      .o_overrun_now (overrun),
      .o_overrun     (o_overrun),
      .o_issue       (issue),
      .o_rdata       (ram_rdata)
  );

  // READER
  bgm_replay_reader #(
      .DEPTH(DEPTH),
      .LEAD (LEAD)
  ) u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_rd_take     (i_rd_take),
      .i_credit      (i_credit),
      .i_deliver     (i_deliver),
      .i_track       (i_track),
      .i_car_lock    (i_car_lock),
      .i_tim_lock    (i_tim_lock),
      .i_state       (state),
      .i_settle_left (settle_left),
      .i_gap_pend    (gap_pend),
      .i_rewind_pend (rewind_pend),
      .i_present0    (present0),
      .i_present1    (present1),
      .i_epoch_hit   (epoch_hit),
      .i_jump        (jump),
      .i_jump_index  (jump_index),
      .i_ring        (ring),
      .i_oldest_index(oldest_index),
      .i_issue       (issue),
      .i_rdata       (ram_rdata),
      .o_rd_count    (o_rd_count),
      .o_rd_smp0     (o_rd_smp0),
      .o_rd_smp1     (o_rd_smp1),
      .o_dlv         (dlv),
      .o_settle_cut  (settle_cut),
      .o_epoch_taken (epoch_taken),
      .o_rd_adv      (rd_adv),
      .o_rd_index    (rd_index),
      .o_undel       (undel),
      .o_earliest    (earliest),
      .o_dlv_index   (dlv_index),
      .o_fetch       (fetch),
      .o_qcount      (qcount),
      .o_issued      (issued)
  );

  // MARK AND REWIND CONTROL
  bgm_replay_rewind #(
      .DEPTH   (DEPTH),
      .LOCK_LAG(LOCK_LAG),
      .LEAD    (LEAD)
  ) u_rewind (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_cfg          (i_cfg),
      .i_settle_len   (i_settle_len),
      .i_farrow_ratio (i_farrow_ratio),
      .i_lock_window  (i_lock_window),
      .i_cfg_load     (i_cfg_load),
      .i_rd_take      (i_rd_take),
      .i_mark_set     (i_mark_set),
      .i_mark_backdate(i_mark_backdate),
      .i_mark_clear   (i_mark_clear),
      .i_mark_oldest  (i_mark_oldest),
      .i_rewind_req   (i_rewind_req),
      .i_ring         (ring),
      .i_oldest_index (oldest_index),
      .i_near_nxt     (near_nxt),
      .i_overrun      (overrun),
      .i_dlv          (dlv),
      .i_settle_cut   (settle_cut),
      .i_epoch_taken  (epoch_taken),
      .i_rd_adv       (rd_adv),
      .i_undel        (undel),
      .i_earliest     (earliest),
      .i_dlv_index    (dlv_index),
      .i_rd_index     (rd_index),
      .i_fetch        (fetch),
      .i_issue        (issue),
      .o_state        (state),
      .o_hold_target  (hold_target),
      .o_target_word  (target_word),
      .o_settle_left  (settle_left),
      .o_jump         (jump),
      .o_jump_index   (jump_index),
      .o_gap_pend     (gap_pend),
      .o_rewind_pend  (rewind_pend),
      .o_backdated    (backdated),
      .o_rewind_busy  (o_rewind_busy),
      .o_rewind_done  (o_rewind_done),
      .o_head_lost    (o_head_lost)
  );

  // PRESENCE RECORD
  bgm_replay_record u_record (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_presence    (i_presence),
      .i_backdated   (backdated),
      .i_rd_index    (rd_index),
      .i_earliest    (earliest),
      .i_oldest_index(oldest_index),
      .o_present0    (present0),
      .o_present1    (present1)
  );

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
      .i_wr_index(ring.wr_index),
      .i_check   (overrun),
      .i_check_lo(rd_adv),
      .i_check_hi({ring.restart, 2'b00}),
      .o_hit     (epoch_hit)
  );

  // OUTPUTS
  assign o_level = LEVEL_W'(ring.wr_index - rd_index);
  assign o_rd_index = rd_index;
  assign o_wr_index = ring.wr_index;

endmodule
