// Frame side of the frame synchronizer: rotation correction, beat packing, frame status and queue.
module bgm_framesync_frame
  import bgm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_close_req,
    input  logic                    i_raw_active,    // mode of the stream being closed
    input  logic      [        1:0] i_rotation,
    input  logic                    i_stop,
    input  logic                    i_switch,        // configuration switch that restarts
    input  logic                    i_switch_raw,    // the switch goes to raw mode
    input  logic                    i_bit_valid,     // delivered bit
    input  logic                    i_raw,           // delivered bit in raw mode
    input  logic      [ SOFT_W-1:0] i_soft,
    input  logic      [AXIS_UW-1:0] i_bit_user,
    input  logic                    i_start,         // marker found, a frame starts
    input  logic      [AXIS_UW-1:0] i_start_user,
    input  logic                    i_payload,
    input  logic                    i_payload_last,
    input  logic                    i_check,
    input  logic      [AXIS_UW-1:0] i_check_user,    // flags of the marker, for the next frame
    input  logic                    i_check_hit,
    input  logic                    i_check_slip,
    input  logic                    i_check_leave,   // a miss that leaves the frame timing
    input  logic                    i_check_false,   // a miss that takes the marker as false
    output logic                    o_held_skip,     // held frame unchecked, with SKIP
    output logic                    o_open,
    output logic                    o_closed,
    output logic                    o_beat_valid,
    output bgm_beat_t               o_beat,
    output logic                    o_frame_good,
    output logic                    o_frame_flagged
);

  localparam int QUEUE_DEPTH = 32;
  localparam int RAW_WAIT_BEATS = FLAG_LAG / BITS_PER_BEAT;
  localparam int RAW_W = $clog2(RAW_WAIT_BEATS + 1);
  localparam int LAG_W = $clog2(FLAG_LAG + 1);
  localparam int NIBBLE_W = $clog2(BITS_PER_BEAT);

  // FRAME STATE
  logic                     open_r;
  logic      [NIBBLE_W-1:0] nibble_r;
  logic      [ AXIS_DW-1:0] pack_r;
  logic      [ AXIS_UW-1:0] user_r;  // flags of the open frame, or of the raw beat
  logic                     hold_r;
  logic                     checked_r;
  logic      [   LAG_W-1:0] lag_r;
  logic      [ AXIS_UW-1:0] hold_user_r;
  logic                     closed_r;
  logic      [   RAW_W-1:0] raw_waiting_r;  // raw beats queued for their late flags
  logic                     gap_pend_r;  // gap outside any frame, for the next frame

  logic                     open_nxt;
  logic      [NIBBLE_W-1:0] nibble_nxt;
  logic      [ AXIS_DW-1:0] pack_nxt;
  logic      [ AXIS_UW-1:0] user_nxt;
  logic                     hold_nxt;
  logic                     checked_nxt;
  logic      [   LAG_W-1:0] lag_nxt;
  logic      [ AXIS_UW-1:0] hold_user_nxt;
  logic                     closed_nxt;
  logic      [   RAW_W-1:0] raw_waiting_nxt;
  logic                     gap_pend_nxt;

  // QUEUE REQUESTS
  logic                     push;
  bgm_beat_t                push_beat;
  logic                     push_hold;
  logic                     release_hold;
  logic      [ AXIS_UW-1:0] release_user;
  logic                     queue_empty;
  logic                     push_raw;
  logic                     raw_release;
  logic                     raw_flush;
  logic      [ AXIS_UW-1:0] raw_flags;

  // HELPERS
  function automatic logic [AXIS_UW-1:0] rot_user(input logic [1:0] rotation);
    logic [AXIS_UW-1:0] user;
    user                  = '0;
    user[USER_ROT_LSB+:2] = rotation;
    return user;
  endfunction

  function automatic logic [SOFT_W-1:0] negate_sat(input logic [SOFT_W-1:0] value);
    logic [SOFT_W-1:0] most_negative;
    most_negative = {1'b1, {(SOFT_W - 1) {1'b0}}};
    return (value == most_negative) ? ~most_negative : -value;
  endfunction

  function automatic logic [AXIS_UW-1:0] one_hot(input int position);
    return AXIS_UW'(1) << position;
  endfunction

  // BEAT ASSEMBLY
  logic               invert;
  logic [ SOFT_W-1:0] soft_out;
  logic               hold_started;
  logic [AXIS_UW-1:0] close_mode;

  always_comb begin
    open_nxt        = open_r;
    nibble_nxt      = nibble_r;
    pack_nxt        = pack_r;
    user_nxt        = user_r;
    hold_nxt        = hold_r;
    checked_nxt     = checked_r;
    lag_nxt         = lag_r;
    hold_user_nxt   = hold_user_r;
    raw_waiting_nxt = raw_waiting_r;
    gap_pend_nxt    = gap_pend_r;

    push            = 1'b0;
    push_beat       = '0;
    push_hold       = 1'b0;
    release_hold    = 1'b0;
    release_user    = '0;
    push_raw        = 1'b0;
    raw_release     = 1'b0;
    raw_flush       = 1'b0;
    raw_flags       = '0;
    hold_started    = 1'b0;
    invert          = 1'b0;
    soft_out        = i_soft;
    close_mode      = i_raw_active ? one_hot(USER_RAW) : rot_user(i_rotation);

    // STREAM STOP
    if (i_stop) begin
      if (open_r) begin
        push           = 1'b1;
        push_beat.data = pack_r;
        push_beat.last = 1'b1;
        push_beat.user = user_r | one_hot(USER_ABORT) | close_mode;
        open_nxt       = 1'b0;
      end
      if (hold_r) begin
        release_hold = 1'b1;
        release_user = hold_user_r | one_hot(USER_ABORT);
        hold_nxt     = 1'b0;
      end
      raw_flush       = raw_waiting_r != '0;
      raw_waiting_nxt = '0;
      nibble_nxt      = '0;
      pack_nxt        = '0;
      user_nxt        = '0;
    end

    // CONFIGURATION SWITCH
    if (i_switch) begin
      if (open_nxt) begin
        push           = 1'b1;
        push_beat.data = pack_r;
        push_beat.last = 1'b1;
        push_beat.user = user_r | one_hot(USER_ABORT) | close_mode;
        open_nxt       = 1'b0;
      end
      if (hold_nxt && !checked_r) begin
        hold_user_nxt[USER_MISSED] = 1'b1;
        checked_nxt                = 1'b1;
      end
      // Raw beats queue behind a held frame. Release it now so that a full lag window of raw
      // beats cannot overfill the queue.
      if (hold_nxt && i_switch_raw) begin
        release_hold = 1'b1;
        release_user = hold_user_nxt | one_hot(USER_ABORT);
        hold_nxt     = 1'b0;
      end
      nibble_nxt      = '0;
      pack_nxt        = '0;
      user_nxt        = '0;
      raw_flush       = raw_waiting_r != '0;
      raw_waiting_nxt = '0;
    end

    if (i_bit_valid) begin
      if (i_raw) begin
        // RAW MODE
        // A full beat waits in the queue for the flags of the next FLAG_LAG bits. The bit that
        // ends a beat is the last of the window of the beat RAW_WAIT_BEATS before it.
        pack_nxt[SOFT_W*nibble_nxt+:SOFT_W] = i_soft;
        user_nxt = user_nxt | i_bit_user;
        open_nxt = 1'b1;
        raw_flags = i_bit_user;
        if (nibble_nxt == NIBBLE_W'(BITS_PER_BEAT - 1)) begin
          push           = 1'b1;
          push_raw       = 1'b1;
          push_beat.data = pack_nxt;
          push_beat.last = 1'b0;
          push_beat.user = user_nxt | one_hot(USER_RAW);
          pack_nxt       = '0;
          user_nxt       = '0;
          if (raw_waiting_nxt == RAW_W'(RAW_WAIT_BEATS)) begin
            raw_release = 1'b1;
          end else begin
            raw_waiting_nxt = raw_waiting_nxt + RAW_W'(1);
          end
        end
        nibble_nxt = nibble_nxt + NIBBLE_W'(1);
      end else if (i_bit_user[USER_GAP]) begin
        // GAP ABORT
        if (open_nxt) begin
          push           = 1'b1;
          push_beat.data = pack_nxt;
          push_beat.last = 1'b1;
          push_beat.user = user_nxt | i_bit_user | one_hot(USER_ABORT) | rot_user(i_rotation);
          open_nxt       = 1'b0;
        end else begin
          // Samples lost before any frame (a lost replay head) are reported on the next frame.
          gap_pend_nxt = 1'b1;
        end
        if (hold_nxt && !checked_r) begin
          hold_user_nxt[USER_MISSED] = 1'b1;
          checked_nxt                = 1'b1;
        end
        nibble_nxt = '0;
        pack_nxt   = '0;
        user_nxt   = '0;
      end else if (i_start) begin
        // FRAME START
        // A pending gap is dropped only with the first payload bit, because a stream break right
        // after the marker ends the frame before it opens and loses its status.
        user_nxt = i_start_user | (gap_pend_r ? one_hot(USER_GAP) : '0);
      end

      // PAYLOAD
      if (i_payload) begin
        unique case (i_rotation)
          2'd0: invert = 1'b0;
          2'd1: invert = 1'b1;
          2'd2: invert = nibble_r[0];
          default: invert = !nibble_r[0];
        endcase
        if (invert) begin
          soft_out = negate_sat(i_soft);
        end
        pack_nxt[SOFT_W*nibble_r+:SOFT_W] = soft_out;
        user_nxt = user_nxt | i_bit_user;
        open_nxt = 1'b1;
        gap_pend_nxt = 1'b0;
        nibble_nxt = nibble_r + NIBBLE_W'(1);
        if (i_payload_last) begin
          push           = 1'b1;
          push_hold      = 1'b1;
          push_beat.data = pack_nxt;
          push_beat.last = 1'b1;
          hold_started   = 1'b1;
          hold_nxt       = 1'b1;
          checked_nxt    = 1'b0;
          lag_nxt        = '0;
          hold_user_nxt  = user_nxt | rot_user(i_rotation);
          open_nxt       = 1'b0;
          pack_nxt       = '0;
          user_nxt       = '0;
        end else if (nibble_r == NIBBLE_W'(BITS_PER_BEAT - 1)) begin
          push           = 1'b1;
          push_beat.data = pack_nxt;
          pack_nxt       = '0;
        end
      end

      // MARKER CHECK
      // The marker bounds two frames, so its flags also start the status of the next one.
      if (i_check) begin
        user_nxt = i_check_user;
        if (hold_r && !checked_r) begin
          checked_nxt = 1'b1;
          if (i_check_hit && i_check_slip) begin
            hold_user_nxt[USER_SLIP] = 1'b1;
          end
          if (!i_check_hit) begin
            hold_user_nxt[USER_MISSED] = 1'b1;
          end
          // The frames up to the next marker found are never started, so the frame ended by a
          // miss that leaves the frame timing reports the loss with ABORT.
          if (!i_check_hit && i_check_leave) begin
            hold_user_nxt[USER_ABORT] = 1'b1;
          end
          // A frame started by a false marker gives its SKIP back to the search, which goes on
          // counting its bits, so the SKIP goes out once, on the next real frame.
          if (!i_check_hit && i_check_false && hold_user_r[USER_SKIP]) begin
            hold_user_nxt[USER_SKIP] = 1'b0;
          end
        end
      end

      // HELD FRAME WINDOW
      if (hold_r && hold_nxt && !hold_started) begin
        hold_user_nxt = hold_user_nxt | i_bit_user;
        lag_nxt       = lag_r + LAG_W'(1);
        if (lag_nxt == LAG_W'(FLAG_LAG) && checked_nxt) begin
          release_hold = 1'b1;
          release_user = hold_user_nxt;
          hold_nxt     = 1'b0;
        end
      end
    end

    // CLOSE STATUS
    closed_nxt = i_close_req && !open_r && !hold_r && queue_empty && !push;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r        <= 1'b0;
      nibble_r      <= '0;
      hold_r        <= 1'b0;
      checked_r     <= 1'b0;
      lag_r         <= '0;
      closed_r      <= 1'b0;
      raw_waiting_r <= '0;
      gap_pend_r    <= 1'b0;
      hold_user_r   <= '0;
    end else begin
      open_r        <= open_nxt;
      nibble_r      <= nibble_nxt;
      hold_r        <= hold_nxt;
      checked_r     <= checked_nxt;
      lag_r         <= lag_nxt;
      closed_r      <= closed_nxt;
      raw_waiting_r <= raw_waiting_nxt;
      gap_pend_r    <= gap_pend_nxt;
      hold_user_r   <= hold_user_nxt;
    end
  end

  // The pack register is cleared with the nibble count, so an aborted beat is padded with zeros.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pack_r <= '0;
      user_r <= '0;
    end else begin
      pack_r <= pack_nxt;
      user_r <= user_nxt;
    end
  end

  // BEAT QUEUE
  bgm_framesync_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_push         (push),
      .i_push_beat    (push_beat),
      .i_push_hold    (push_hold),
      .i_release      (release_hold),
      .i_release_user (release_user),
      .i_push_raw     (push_raw),
      .i_raw_release  (raw_release),
      .i_raw_flush    (raw_flush),
      .i_raw_flags    (raw_flags),
      .o_empty        (queue_empty),
      .o_beat_valid   (o_beat_valid),
      .o_beat         (o_beat),
      .o_frame_good   (o_frame_good),
      .o_frame_flagged(o_frame_flagged)
  );

  assign o_open      = open_r;
  assign o_held_skip = hold_r && !checked_r && hold_user_r[USER_SKIP];
  assign o_closed    = closed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_last_beat_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    push_hold |-> nibble_r == NIBBLE_W'(BITS_PER_BEAT - 1));
  a_lag_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hold_r |-> lag_r < LAG_W'(FLAG_LAG));
  a_raw_waiting_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    raw_waiting_r <= RAW_W'(RAW_WAIT_BEATS));
  a_raw_waiting_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (raw_waiting_r != '0) |-> i_raw_active);
  a_closed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_closed |-> !open_r && !hold_r);
  a_gap_pend_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    gap_pend_r && !i_raw_active |-> !open_r);
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_bit_valid |-> $onehot0(
      {i_start, i_payload || i_check, i_raw}
  ));
`endif

  if (RAW_WAIT_BEATS > QUEUE_DEPTH) begin : g_raw_wait_fits
    $error("raw beats waiting for FLAG_LAG do not fit the queue");
  end

endmodule
