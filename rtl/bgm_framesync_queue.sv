// Beat queue of the frame synchronizer, holding beats back until their late flags are known.
module bgm_framesync_queue
  import bgm_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_push,
    input  bgm_beat_t               i_push_beat,
    input  logic                    i_push_hold,     // user is filled in at release
    input  logic                    i_release,
    input  logic      [AXIS_UW-1:0] i_release_user,
    input  logic                    i_push_raw,      // raw beat, waits for later flags
    input  logic                    i_raw_release,   // oldest waiting raw beat leaves
    input  logic                    i_raw_flush,     // all waiting raw beats leave
    // Only the fault flags of a bit are kept, so its other user bits go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [AXIS_UW-1:0] i_raw_flags,     // flags of a raw bit
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_empty,
    output logic                    o_beat_valid,
    output bgm_beat_t               o_beat,
    output logic                    o_frame_good,
    output logic                    o_frame_flagged
);

  localparam int AW = $clog2(DEPTH);
  localparam int STORED_UW = USER_SKIP + 1;  // upper user bits are always zero
  localparam int LATE_W = USER_NOTRACK - USER_OVR + 1;

  typedef struct packed {
    logic [AXIS_DW-1:0]   data;
    logic                 last;
    logic [STORED_UW-1:0] user;
    logic                 hold;
  } entry_t;

  // STORAGE
  entry_t                  entry_r                                        [DEPTH];
  logic      [     AW-1:0] wr_ptr_r;
  logic      [     AW-1:0] rd_ptr_r;
  logic      [       AW:0] count_r;

  // HELD BEAT
  logic                    hold_stored_r;  // a hold entry is in the queue
  logic                    released_r;
  logic      [AXIS_UW-1:0] held_user_r;
  logic                    hold_stored_nxt;
  logic                    released_nxt;
  logic      [AXIS_UW-1:0] held_user_nxt;

  // WAITING RAW BEATS
  logic      [  DEPTH-1:0] raw_wait_r;
  logic      [ LATE_W-1:0] late_r                                         [DEPTH];
  logic      [  DEPTH-1:0] raw_wait_nxt;
  logic      [ LATE_W-1:0] late_nxt                                       [DEPTH];

  // POP
  logic                    head_raw_waits;
  entry_t                  head;
  logic                    pop;
  logic      [       AW:0] count_nxt;
  logic                    beat_valid_nxt;
  bgm_beat_t               beat_nxt;
  logic                    good_nxt;
  logic                    flagged_nxt;

  assign head_raw_waits = raw_wait_r[rd_ptr_r] && !i_raw_release && !i_raw_flush;

  always_comb begin
    head            = entry_r[rd_ptr_r];
    pop             = (count_r != '0) && !(head.hold && !released_r) && !head_raw_waits;

    hold_stored_nxt = hold_stored_r;
    released_nxt    = released_r;
    held_user_nxt   = held_user_r;

    beat_valid_nxt  = pop;
    beat_nxt.data   = head.data;
    beat_nxt.last   = head.last;
    beat_nxt.user   = AXIS_UW'(head.user);
    if (head.hold) begin
      beat_nxt.user = held_user_r;
    end
    // Late flags are zero on framed entries. The bit that releases a raw beat is the last of its
    // window, so its flags join directly.
    beat_nxt.user[USER_OVR+:LATE_W] = beat_nxt.user[USER_OVR+:LATE_W] | late_r[rd_ptr_r]
        | (i_raw_release ? i_raw_flags[USER_OVR+:LATE_W] : '0);

    good_nxt    = pop && head.last && !beat_nxt.user[USER_RAW] && ((beat_nxt.user & USER_FLAGGED) == '0);
    flagged_nxt = pop && head.last && !beat_nxt.user[USER_RAW] && ((beat_nxt.user & USER_FLAGGED) != '0);

    if (pop && head.hold) begin
      hold_stored_nxt = 1'b0;
      released_nxt    = 1'b0;
    end
    if (i_release) begin
      released_nxt  = 1'b1;
      held_user_nxt = i_release_user;
    end
    if (i_push && i_push_hold) begin
      hold_stored_nxt = 1'b1;
    end

    count_nxt = count_r + (AW + 1)'(i_push) - (AW + 1)'(pop);

    for (int e = 0; e < DEPTH; e++) begin
      raw_wait_nxt[e] = raw_wait_r[e];
      late_nxt[e]     = late_r[e];
      if (raw_wait_r[e]) begin
        late_nxt[e] = late_r[e] | i_raw_flags[USER_OVR+:LATE_W];
      end
      if (i_raw_flush || (pop && (rd_ptr_r == AW'(e)))) begin
        raw_wait_nxt[e] = 1'b0;
      end
      if (i_push && (wr_ptr_r == AW'(e))) begin
        raw_wait_nxt[e] = i_push_raw;
        late_nxt[e]     = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r        <= '0;
      rd_ptr_r        <= '0;
      count_r         <= '0;
      hold_stored_r   <= 1'b0;
      released_r      <= 1'b0;
      o_beat_valid    <= 1'b0;
      o_frame_good    <= 1'b0;
      o_frame_flagged <= 1'b0;
      raw_wait_r      <= '0;
    end else begin
      wr_ptr_r        <= wr_ptr_r + AW'(i_push);
      rd_ptr_r        <= rd_ptr_r + AW'(pop);
      count_r         <= count_nxt;
      hold_stored_r   <= hold_stored_nxt;
      released_r      <= released_nxt;
      o_beat_valid    <= beat_valid_nxt;
      o_frame_good    <= good_nxt;
      o_frame_flagged <= flagged_nxt;
      raw_wait_r      <= raw_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    held_user_r <= held_user_nxt;
    late_r      <= late_nxt;
    o_beat      <= beat_nxt;
    if (i_push) begin
      entry_r[wr_ptr_r] <= '{
          data: i_push_beat.data,
          last: i_push_beat.last,
          user: i_push_beat.user[STORED_UW-1:0],
          hold: i_push_hold
      };
    end
  end

  assign o_empty = (count_r == '0) && !o_beat_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> (count_r < (AW + 1)'(DEPTH)) || pop);
  a_one_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (i_push && i_push_hold) |-> !hold_stored_r);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_release |-> hold_stored_r && !released_r);
  a_hold_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (i_push && i_push_hold) |-> i_push_beat.last);
  a_raw_release_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_raw_release |-> (count_r != '0) && raw_wait_r[rd_ptr_r]);
  a_raw_release_on_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_raw_release |-> i_push && i_push_raw);
  a_raw_push_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_raw_flush |-> !(i_push && i_push_raw));
  a_raw_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (i_push && i_push_raw) |-> !i_push_hold && !i_push_beat.last);
  a_upper_user_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> i_push_beat.user[AXIS_UW-1:STORED_UW] == '0);
`endif

endmodule
