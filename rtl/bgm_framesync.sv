// Frame synchronizer: marker search and tracking, rotation correction and frame packing.
module bgm_framesync
  import bgm_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  bgm_fcfg_t        i_fcfg,
    input  logic             i_cfg_load,
    input  logic             i_valid,
    input  bgm_bit_t         i_bit,
    input  logic             i_close_req,
    input  logic      [15:0] i_search_margin,
    output logic             o_closed,
    output logic             o_beat_valid,
    output bgm_beat_t        o_beat,
    output logic             o_locked,
    output logic             o_boundary,
    output logic             o_fcfg_done,
    output logic      [ 1:0] o_rotation,
    output logic             o_slip,
    output logic             o_frame_good,
    output logic             o_frame_flagged,
    output logic             o_lock_event,
    output logic             o_loss_event,
    output logic             o_skip_event
);

  localparam int QUEUE_DEPTH = 32;
  localparam int RAW_WAIT_BEATS = FLAG_LAG / BITS_PER_BEAT;
  localparam int RAW_W = $clog2(RAW_WAIT_BEATS + 1);
  localparam int POS_W = 16;
  localparam int FILL_W = 7;  // saturates at 64 bits
  localparam int LAG_W = $clog2(FLAG_LAG + 1);
  localparam int NIBBLE_W = $clog2(BITS_PER_BEAT);
  localparam int AGE_W = 7;  // saturates at 64 bits, the longest marker
  localparam int FAULT_FLAGS = USER_NOTRACK - USER_OVR + 1;
  localparam int SEARCH_W = 18;

  typedef enum logic [2:0] {
    SYNC_SEARCH   = 3'd0,
    SYNC_CHECK    = 3'd1,
    SYNC_LOCK     = 3'd2,
    SYNC_FLYWHEEL = 3'd3,
    SYNC_RECOVER  = 3'd4
  } sync_state_e;

  // ACTIVE CONFIGURATION
  bgm_fcfg_t             cfg_r;
  logic      [      7:0] byte_en_r;
  logic      [POS_W-1:0] last_payload_r;  // frame_len - marker_len - 1
  logic      [POS_W-1:0] check_pos_r;  // frame_len - 1
  logic      [POS_W-1:0] early_pos_r;  // frame_len - 2
  bgm_fcfg_t             cfg_nxt;
  logic      [      7:0] byte_en_nxt;
  logic      [POS_W-1:0] last_payload_nxt;
  logic      [POS_W-1:0] check_pos_nxt;
  logic      [POS_W-1:0] early_pos_nxt;

  // CORRELATOR
  logic                  corr_valid;
  bgm_bit_t              corr_bit;
  logic                  corr_match;
  logic      [      1:0] corr_form;

  bgm_framesync_corr u_corr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_marker    (cfg_r.marker),
      .i_byte_en   (byte_en_r),
      .i_marker_len(cfg_r.marker_len),
      .i_tolerance (cfg_r.tolerance),
      .i_valid     (i_valid),
      .i_bit       (i_bit),
      .o_valid     (corr_valid),
      .o_bit       (corr_bit),
      .o_match     (corr_match),
      .o_form      (corr_form)
  );

  // FRAME STATE
  sync_state_e                state_r;
  logic        [         1:0] rotation_r;
  logic        [   POS_W-1:0] pos_r;  // bits since the last marker end
  logic        [         3:0] hits_r;
  logic        [         3:0] misses_r;
  logic        [  FILL_W-1:0] fill_r;  // bits since the last stream break
  logic                       epoch_pend_r;
  logic                       open_r;
  logic        [NIBBLE_W-1:0] nibble_r;
  logic        [ AXIS_DW-1:0] pack_r;
  logic        [ AXIS_UW-1:0] user_r;  // flags of the open frame, or of the raw beat
  logic                       hold_r;
  logic                       checked_r;
  logic        [   LAG_W-1:0] lag_r;
  logic        [ AXIS_UW-1:0] hold_user_r;
  logic                       closed_r;
  logic        [   RAW_W-1:0] raw_waiting_r;  // raw beats queued for their late flags
  logic                       late_r;  // next bit is the late end of a recovery window

  sync_state_e                state_nxt;
  logic        [         1:0] rotation_nxt;
  logic        [   POS_W-1:0] pos_nxt;
  logic        [         3:0] hits_nxt;
  logic        [         3:0] misses_nxt;
  logic        [  FILL_W-1:0] fill_nxt;
  logic                       epoch_pend_nxt;
  logic                       open_nxt;
  logic        [NIBBLE_W-1:0] nibble_nxt;
  logic        [ AXIS_DW-1:0] pack_nxt;
  logic        [ AXIS_UW-1:0] user_nxt;
  logic                       hold_nxt;
  logic                       checked_nxt;
  logic        [   LAG_W-1:0] lag_nxt;
  logic        [ AXIS_UW-1:0] hold_user_nxt;
  logic                       closed_nxt;
  logic        [   RAW_W-1:0] raw_waiting_nxt;
  logic                       late_nxt;

  // EVENTS
  logic                       boundary_nxt;
  logic                       fcfg_done_nxt;
  logic                       slip_nxt;
  logic                       lock_event_nxt;
  logic                       loss_event_nxt;
  logic                       skip_event_nxt;

  // QUEUE REQUESTS
  logic                       push;
  bgm_beat_t                  push_beat;
  logic                       push_hold;
  logic                       release_hold;
  logic        [ AXIS_UW-1:0] release_user;
  logic                       queue_empty;
  logic                       push_raw;
  logic                       raw_release;
  logic                       raw_flush;
  logic        [ AXIS_UW-1:0] raw_flags;

  // HELPERS
  // Only the fault flags reach the frame status, so the other flag bits go unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXIS_UW-1:0] flag_user(input bgm_flags_t flags);
    logic [AXIS_UW-1:0] user;
    user                 = '0;
    user[USER_OVR]       = flags.ovr;
    user[USER_GAP]       = flags.gap;
    user[USER_LOWQ]      = flags.lowq;
    user[USER_PARITY]    = flags.parity;
    user[USER_EXCURSION] = flags.excursion;
    user[USER_NOTRACK]   = flags.notrack;
    return user;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // CONFIGURATION DERIVED FIELDS
  // The subtraction runs on the pending input so the values are ready in the cycle of the switch.
  logic [      7:0] pend_byte_en;
  logic [POS_W-1:0] pend_last_payload;
  logic [POS_W-1:0] pend_check_pos;
  logic [POS_W-1:0] pend_early_pos;
  logic             pend_restart;  // marker or lengths differ from the active ones
  logic             pend_raw_keep;  // raw to raw needs no close

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      pend_byte_en[b] = 32'(b) < 32'(i_fcfg.marker_len[6:3]);
    end
    pend_last_payload = i_fcfg.frame_len - POS_W'(i_fcfg.marker_len) - POS_W'(1);
    pend_check_pos = i_fcfg.frame_len - POS_W'(1);
    pend_early_pos = i_fcfg.frame_len - POS_W'(2);
    pend_restart      = (i_fcfg.marker != cfg_r.marker) || (i_fcfg.marker_len != cfg_r.marker_len)
                      || (i_fcfg.frame_len != cfg_r.frame_len) || (i_fcfg.raw_mode != cfg_r.raw_mode);
    pend_raw_keep = i_fcfg.raw_mode && cfg_r.raw_mode;
  end

  // FLAG AGES
  // Delivered bits since each fault flag was last seen
  logic [FAULT_FLAGS-1:0][AGE_W-1:0] flag_age_r;
  logic [FAULT_FLAGS-1:0][AGE_W-1:0] flag_age_nxt;

  // BIT PROCESSING
  logic                              locked;
  logic                              take;
  logic                              stop;
  logic                              early_switch;
  logic                              late_switch;
  logic                              payload;
  logic                              check;
  logic                              invert;
  logic [     SOFT_W-1:0]            soft_in;
  logic [     SOFT_W-1:0]            soft_out;
  logic [    AXIS_UW-1:0]            bit_user;
  logic [    AXIS_UW-1:0]            marker_user;  // flags on the marker that ends with this bit
  logic                              hold_started;
  logic                              gap_pend_r;  // gap outside any frame, for the next frame
  logic                              gap_pend_nxt;
  logic                              recovering;
  logic                              marker_whole;  // every marker bit arrived since the break
  logic                              in_window;
  logic                              moved;  // recovered off the flywheel position or rotation
  logic [      POS_W-1:0]            pos_next;

  // SEARCH LENGTH
  logic [   SEARCH_W-1:0]            search_count_r;  // delivered bits since the last restart
  logic                              skip_done_r;  // this search has passed the limit
  logic                              skip_pend_r;  // SKIP waits for the next frame found
  logic [   SEARCH_W-1:0]            skip_limit_r;
  logic                              lead_r;  // first search after a replay mark
  logic                              lead_nxt;
  logic                              lead_end;
  logic [   SEARCH_W-1:0]            search_count_nxt;
  logic                              skip_done_nxt;
  logic                              skip_pend_nxt;
  logic [   SEARCH_W-1:0]            search_base;
  logic                              skip_done_base;
  logic [   SEARCH_W-1:0]            search_inc;
  logic                              over_limit;
  logic                              framed_bit;
  logic                              search_restart;  // after this bit
  logic                              skip_pend_now;  // pending before any new SKIP of this bit

  always_comb begin
    cfg_nxt          = cfg_r;
    byte_en_nxt      = byte_en_r;
    last_payload_nxt = last_payload_r;
    check_pos_nxt    = check_pos_r;
    early_pos_nxt    = early_pos_r;
    state_nxt        = state_r;
    rotation_nxt     = rotation_r;
    pos_nxt          = pos_r;
    hits_nxt         = hits_r;
    misses_nxt       = misses_r;
    fill_nxt         = fill_r;
    epoch_pend_nxt   = epoch_pend_r;
    open_nxt         = open_r;
    nibble_nxt       = nibble_r;
    pack_nxt         = pack_r;
    user_nxt         = user_r;
    hold_nxt         = hold_r;
    checked_nxt      = checked_r;
    lag_nxt          = lag_r;
    hold_user_nxt    = hold_user_r;
    raw_waiting_nxt  = raw_waiting_r;
    late_nxt         = late_r;
    gap_pend_nxt     = gap_pend_r;
    skip_pend_nxt    = skip_pend_r;

    boundary_nxt     = 1'b0;
    fcfg_done_nxt    = 1'b0;
    slip_nxt         = 1'b0;
    lock_event_nxt   = 1'b0;
    loss_event_nxt   = 1'b0;
    skip_event_nxt   = 1'b0;
    search_restart   = 1'b0;
    lead_end         = 1'b0;

    push             = 1'b0;
    push_beat        = '0;
    push_hold        = 1'b0;
    release_hold     = 1'b0;
    release_user     = '0;
    push_raw         = 1'b0;
    raw_release      = 1'b0;
    raw_flush        = 1'b0;
    raw_flags        = '0;
    hold_started     = 1'b0;

    locked           = (state_r == SYNC_LOCK) || (state_r == SYNC_FLYWHEEL);
    take             = corr_valid && !i_close_req;
    bit_user         = flag_user(corr_bit.flags);
    payload          = 1'b0;
    check            = 1'b0;
    invert           = 1'b0;
    soft_in          = corr_bit.soft_value;
    soft_out         = soft_in;
    pos_next         = (pos_r == check_pos_r) ? '0 : pos_r + POS_W'(1);
    recovering       = 1'b0;
    marker_whole     = 1'b0;
    in_window        = 1'b0;
    moved            = 1'b0;

    // STREAM STOP
    // A close request, or a bit that may not be delivered, ends the stream. Anything open is
    // closed at once and the held frame goes out with what is known.
    stop             = i_close_req || (take && !corr_bit.flags.dlv);
    if (stop) begin
      if (open_r) begin
        push = 1'b1;
        push_beat.data = pack_r;
        push_beat.last = 1'b1;
        push_beat.user = user_r | one_hot(USER_ABORT) |
            (cfg_r.raw_mode ? one_hot(USER_RAW) : rot_user(rotation_r));
        open_nxt = 1'b0;
      end
      if (hold_r) begin
        release_hold = 1'b1;
        release_user = hold_user_r | one_hot(USER_ABORT);
        hold_nxt     = 1'b0;
      end
      raw_flush       = raw_waiting_r != '0;
      raw_waiting_nxt = '0;
      if (locked && !i_close_req) begin
        loss_event_nxt = 1'b1;
      end

      // Bits still arrive while delivery is stopped, so the flywheel position is counted on
      // through the stop and tried once delivery resumes. A settle pass means that the ring
      // reader has jumped back by an unknown number of bits, which voids the position.
      if ((locked || (state_r == SYNC_RECOVER && !late_r)) && !i_close_req
          && !corr_bit.flags.settle) begin
        state_nxt = SYNC_RECOVER;
        pos_nxt   = pos_next;
      end else begin
        state_nxt = SYNC_SEARCH;
      end
      late_nxt   = 1'b0;
      fill_nxt   = '0;
      nibble_nxt = '0;
      pack_nxt   = '0;
      user_nxt   = '0;
    end

    // IMMEDIATE CONFIGURATION SWITCH
    early_switch = i_cfg_load || (take && corr_bit.flags.epoch && (!locked || stop))
                 || (epoch_pend_r && stop);
    if (early_switch) begin
      cfg_nxt          = i_fcfg;
      byte_en_nxt      = pend_byte_en;
      last_payload_nxt = pend_last_payload;
      check_pos_nxt    = pend_check_pos;
      early_pos_nxt    = pend_early_pos;
      fcfg_done_nxt    = 1'b1;
      epoch_pend_nxt   = 1'b0;
      if (!pend_raw_keep) begin
        if (open_nxt) begin
          push = 1'b1;
          push_beat.data = pack_r;
          push_beat.last = 1'b1;
          push_beat.user = user_r | one_hot(USER_ABORT) |
              (cfg_r.raw_mode ? one_hot(USER_RAW) : rot_user(rotation_r));
          open_nxt = 1'b0;
        end
        if (hold_nxt && !checked_r) begin
          hold_user_nxt[USER_MISSED] = 1'b1;
          checked_nxt                = 1'b1;
        end
        // Raw beats queue behind a held frame. Release it now so that a full lag window of
        // raw beats cannot overfill the queue.
        if (hold_nxt && i_fcfg.raw_mode) begin
          release_hold = 1'b1;
          release_user = hold_user_nxt | one_hot(USER_ABORT);
          hold_nxt     = 1'b0;
        end
        state_nxt       = SYNC_SEARCH;
        fill_nxt        = '0;
        nibble_nxt      = '0;
        pack_nxt        = '0;
        user_nxt        = '0;

        raw_flush       = raw_waiting_r != '0;
        raw_waiting_nxt = '0;
      end
    end

    // SEARCH LENGTH BEFORE THIS BIT
    // A stream break starts the count again, and this bit is the first one counted.
    search_base    = search_count_r;
    skip_done_base = skip_done_r;
    if (stop || (early_switch && !pend_raw_keep)) begin
      search_base    = '0;
      skip_done_base = 1'b0;
    end
    search_inc  = (search_base == '1) ? search_base : search_base + SEARCH_W'(1);
    over_limit  = !skip_done_base && (search_base >= skip_limit_r);  // this bit passes the limit
    framed_bit  = take && corr_bit.flags.dlv && !cfg_nxt.raw_mode;

    // MARKER FLAGS
    marker_user = bit_user;
    for (int f = 0; f < FAULT_FLAGS; f++) begin
      flag_age_nxt[f] = flag_age_r[f];
      if (flag_age_r[f] < AGE_W'(cfg_r.marker_len) - AGE_W'(1)) begin
        marker_user[USER_OVR+f] = 1'b1;
      end
    end

    // DELIVERED BIT
    late_switch = 1'b0;
    if (take && corr_bit.flags.dlv) begin
      if (cfg_nxt.raw_mode) begin
        // RAW MODE
        // A full beat waits in the queue for the flags of the next FLAG_LAG bits. The bit that
        // ends a beat is the last of the window of the beat RAW_WAIT_BEATS before it.
        pack_nxt[SOFT_W*nibble_nxt+:SOFT_W] = soft_in;
        user_nxt = user_nxt | bit_user;
        open_nxt = 1'b1;
        raw_flags = bit_user;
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
      end else if (corr_bit.flags.gap) begin
        // GAP ABORT
        if (open_nxt) begin
          push           = 1'b1;
          push_beat.data = pack_nxt;
          push_beat.last = 1'b1;
          push_beat.user = user_nxt | bit_user | one_hot(USER_ABORT) | rot_user(rotation_r);
          open_nxt       = 1'b0;
        end else begin
          // Samples lost before any frame (a lost replay head) are reported on the next frame.
          gap_pend_nxt = 1'b1;
        end
        if (hold_nxt && !checked_r) begin
          hold_user_nxt[USER_MISSED] = 1'b1;
          checked_nxt                = 1'b1;
        end
        if ((state_nxt == SYNC_LOCK) || (state_nxt == SYNC_FLYWHEEL)) begin
          loss_event_nxt = 1'b1;
        end
        search_restart = 1'b1;
        state_nxt = SYNC_SEARCH;
        fill_nxt = '0;
        nibble_nxt = '0;
        pack_nxt = '0;
        user_nxt = '0;
      end else if ((state_nxt == SYNC_SEARCH) || (state_nxt == SYNC_RECOVER)) begin
        // SEARCH AND RECOVERY
        // After a loss of lock the marker is looked for only one bit either side of the flywheel
        // position, the earliest match first.
        recovering   = state_nxt == SYNC_RECOVER;
        marker_whole = fill_nxt >= FILL_W'(cfg_nxt.marker_len) - FILL_W'(1);
        in_window    = !recovering || (pos_r == early_pos_r) || (pos_r == check_pos_r) || late_r;
        moved        = recovering && ((pos_r != check_pos_r) || (corr_form != rotation_r));
        late_nxt     = 1'b0;
        if (recovering) begin
          pos_nxt = pos_next;
        end
        if (corr_match && marker_whole && in_window) begin
          rotation_nxt = corr_form;
          pos_nxt = '0;
          hits_nxt = '0;
          misses_nxt = '0;
          slip_nxt = moved;
          // A pending gap or SKIP is dropped only with the first payload bit, because a stream
          // break right after the marker ends the frame before it opens and loses its status.
          user_nxt = marker_user | (gap_pend_r ? one_hot(USER_GAP) : '0) |
              ((skip_pend_r || over_limit) ? one_hot(USER_SKIP) : '0) |
              (moved ? one_hot(USER_SLIP) : '0);
          if (over_limit) begin
            skip_event_nxt = !skip_pend_r;
            skip_done_base = 1'b1;
            skip_pend_nxt  = 1'b1;
          end
          if (recovering || (cfg_nxt.check_count == '0)) begin
            state_nxt      = SYNC_LOCK;
            lock_event_nxt = 1'b1;
          end else begin
            state_nxt = SYNC_CHECK;
          end
        end else if (recovering && late_r) begin
          state_nxt = SYNC_SEARCH;
        end else if (recovering && (pos_r == check_pos_r) && marker_whole) begin
          late_nxt = 1'b1;
        end
      end else begin
        // FRAME TIMING
        payload = pos_r <= last_payload_r;
        check   = pos_r == check_pos_r;
        pos_nxt = pos_r + POS_W'(1);

        if (payload) begin
          unique case (rotation_r)
            2'd0: invert = 1'b0;
            2'd1: invert = 1'b1;
            2'd2: invert = nibble_r[0];
            default: invert = !nibble_r[0];
          endcase
          if (invert) begin
            soft_out = negate_sat(soft_in);
          end
          pack_nxt[SOFT_W*nibble_r+:SOFT_W] = soft_out;
          user_nxt = user_nxt | bit_user;
          open_nxt = 1'b1;
          gap_pend_nxt = 1'b0;
          skip_pend_nxt = 1'b0;
          nibble_nxt = nibble_r + NIBBLE_W'(1);
          if (pos_r == last_payload_r) begin
            push           = 1'b1;
            push_hold      = 1'b1;
            push_beat.data = pack_nxt;
            push_beat.last = 1'b1;
            hold_started   = 1'b1;
            hold_nxt       = 1'b1;
            checked_nxt    = 1'b0;
            lag_nxt        = '0;
            hold_user_nxt  = user_nxt | rot_user(rotation_r);
            open_nxt       = 1'b0;
            pack_nxt       = '0;
            user_nxt       = '0;
          end else if (nibble_r == NIBBLE_W'(BITS_PER_BEAT - 1)) begin
            push           = 1'b1;
            push_beat.data = pack_nxt;
            pack_nxt       = '0;
          end
        end

        // The marker bounds two frames, so its flags also start the status of the next one.
        if (check) begin
          pos_nxt        = '0;
          boundary_nxt   = locked;
          // A marker found in SEARCH counts as the start of a frame only once its trailing
          // marker is found, so the bits of a CHECK that fails at once stay in the count.
          search_restart = corr_match || (state_r != SYNC_CHECK) || (hits_r != '0);
          lead_end       = search_restart;
          user_nxt       = marker_user;
          if (hold_r && !checked_r) begin
            checked_nxt = 1'b1;
          end
          if (corr_match) begin
            rotation_nxt = corr_form;
            if (corr_form != rotation_r) begin
              slip_nxt = 1'b1;
              if (hold_r && !checked_r) begin
                hold_user_nxt[USER_SLIP] = 1'b1;
              end
            end
            misses_nxt = '0;
            if (state_r == SYNC_CHECK) begin
              if (hits_r + 4'd1 >= cfg_r.check_count) begin
                state_nxt      = SYNC_LOCK;
                lock_event_nxt = 1'b1;
              end else begin
                hits_nxt = hits_r + 4'd1;
              end
            end else begin
              state_nxt = SYNC_LOCK;
            end
          end else begin
            if (hold_r && !checked_r) begin
              hold_user_nxt[USER_MISSED] = 1'b1;
            end
            if (state_r == SYNC_CHECK) begin
              state_nxt = SYNC_SEARCH;
            end else if (misses_r + 4'd1 >= cfg_r.flywheel) begin
              state_nxt      = SYNC_RECOVER;
              loss_event_nxt = 1'b1;
            end else begin
              state_nxt  = SYNC_FLYWHEEL;
              misses_nxt = misses_r + 4'd1;
            end

            // The frames up to the next marker found are never started, so the frame ended by
            // this miss reports the loss with ABORT.
            if ((state_nxt == SYNC_SEARCH || state_nxt == SYNC_RECOVER) && hold_r && !checked_r) begin
              hold_user_nxt[USER_ABORT] = 1'b1;
            end

            // A frame started by a false marker gives its SKIP back to the search, which goes on
            // counting its bits, so the SKIP goes out once, on the next real frame.
            if (!search_restart && hold_r && !checked_r && hold_user_r[USER_SKIP]) begin
              hold_user_nxt[USER_SKIP] = 1'b0;
              skip_pend_nxt            = 1'b1;
            end
          end
        end
      end

      fill_nxt = (fill_nxt == FILL_W'(64)) ? fill_nxt : fill_nxt + FILL_W'(!corr_bit.flags.gap);

      // FLAG AGES
      for (int f = 0; f < FAULT_FLAGS; f++) begin
        if (bit_user[USER_OVR+f]) begin
          flag_age_nxt[f] = '0;
        end else if (flag_age_r[f] != AGE_W'(64)) begin
          flag_age_nxt[f] = flag_age_r[f] + AGE_W'(1);
        end
      end

      // EPOCH WHILE LOCKED
      // A pending switch also happens when lock is lost before the next boundary.
      if (corr_bit.flags.epoch && !early_switch) begin
        epoch_pend_nxt = 1'b1;
      end
      late_switch = epoch_pend_nxt && (check || (state_nxt == SYNC_SEARCH)
                  || (state_nxt == SYNC_RECOVER));

      // FRAME BOUNDARY SWITCH
      // The boundary bit itself was checked against the old marker. The new fields apply from
      // the next bit, and a changed marker or length starts a new search.
      if (late_switch) begin
        cfg_nxt          = i_fcfg;
        byte_en_nxt      = pend_byte_en;
        last_payload_nxt = pend_last_payload;
        check_pos_nxt    = pend_check_pos;
        early_pos_nxt    = pend_early_pos;
        fcfg_done_nxt    = 1'b1;
        epoch_pend_nxt   = 1'b0;
        if (pend_restart) begin
          state_nxt      = SYNC_SEARCH;
          fill_nxt       = '0;
          search_restart = 1'b1;
        end
      end

      // HELD FRAME WINDOW
      if (hold_r && hold_nxt && !hold_started) begin
        hold_user_nxt = hold_user_nxt | bit_user;
        lag_nxt       = lag_r + LAG_W'(1);
        if (lag_nxt == LAG_W'(FLAG_LAG) && checked_nxt) begin
          release_hold = 1'b1;
          release_user = hold_user_nxt;
          hold_nxt     = 1'b0;
        end
      end
    end

    // SEARCH LENGTH AFTER THIS BIT
    skip_pend_now    = skip_pend_r || skip_pend_nxt;
    search_count_nxt = framed_bit ? search_inc : search_base;
    skip_done_nxt    = skip_done_base;
    if (search_restart || cfg_nxt.raw_mode) begin
      search_count_nxt = '0;
      skip_done_nxt    = 1'b0;
    end else if (framed_bit && over_limit
                 && ((state_nxt == SYNC_SEARCH) || (state_nxt == SYNC_RECOVER))) begin
      // A SKIP still pending from an earlier search also covers this one, so the count stays
      // at most one ahead of the frames delivered with SKIP.
      skip_event_nxt = !skip_pend_now;
      skip_done_nxt  = 1'b1;
      skip_pend_nxt  = 1'b1;
    end

    // REPLAY LEAD
    // The bits of a settle pass come just before delivery from a replay mark, so the search that
    // follows them may pass over the noise ahead of the onset as well.
    if (take && corr_bit.flags.settle) begin
      lead_nxt = 1'b1;
    end else begin
      lead_nxt = lead_r && !stop && !lead_end;
    end
    if (state_nxt != SYNC_RECOVER) begin
      late_nxt = 1'b0;
    end

    // CLOSE STATUS
    closed_nxt = i_close_req && !open_r && !hold_r && queue_empty && !push;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r          <= i_fcfg;
      byte_en_r      <= pend_byte_en;
      last_payload_r <= pend_last_payload;
      check_pos_r    <= pend_check_pos;
      early_pos_r    <= pend_early_pos;
    end else begin
      cfg_r          <= cfg_nxt;
      byte_en_r      <= byte_en_nxt;
      last_payload_r <= last_payload_nxt;
      check_pos_r    <= check_pos_nxt;
      early_pos_r    <= early_pos_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r        <= SYNC_SEARCH;
      rotation_r     <= '0;
      pos_r          <= '0;
      hits_r         <= '0;
      misses_r       <= '0;
      fill_r         <= '0;
      epoch_pend_r   <= 1'b0;
      open_r         <= 1'b0;
      nibble_r       <= '0;
      hold_r         <= 1'b0;
      checked_r      <= 1'b0;
      lag_r          <= '0;
      closed_r       <= 1'b0;
      raw_waiting_r  <= '0;
      late_r         <= 1'b0;
      lead_r         <= 1'b0;
      gap_pend_r     <= 1'b0;
      search_count_r <= '0;
      skip_done_r    <= 1'b0;
      skip_pend_r    <= 1'b0;
      o_skip_event   <= 1'b0;
      o_boundary     <= 1'b0;
      o_fcfg_done    <= 1'b0;
      o_slip         <= 1'b0;
      o_lock_event   <= 1'b0;
      o_loss_event   <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      rotation_r     <= rotation_nxt;
      pos_r          <= pos_nxt;
      hits_r         <= hits_nxt;
      misses_r       <= misses_nxt;
      fill_r         <= fill_nxt;
      epoch_pend_r   <= epoch_pend_nxt;
      open_r         <= open_nxt;
      nibble_r       <= nibble_nxt;
      hold_r         <= hold_nxt;
      checked_r      <= checked_nxt;
      lag_r          <= lag_nxt;
      closed_r       <= closed_nxt;
      raw_waiting_r  <= raw_waiting_nxt;
      late_r         <= late_nxt;
      lead_r         <= lead_nxt;
      gap_pend_r     <= gap_pend_nxt;
      search_count_r <= search_count_nxt;
      skip_done_r    <= skip_done_nxt;
      skip_pend_r    <= skip_pend_nxt;
      o_skip_event   <= skip_event_nxt;
      o_boundary     <= boundary_nxt;
      o_fcfg_done    <= fcfg_done_nxt;
      o_slip         <= slip_nxt;
      o_lock_event   <= lock_event_nxt;
      o_loss_event   <= loss_event_nxt;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_user_r <= '0;
    end else begin
      hold_user_r <= hold_user_nxt;
    end
  end

  // The limit follows the active lengths and the margin one clock late. The count restarts at
  // every switch of the lengths, so it is far below either limit in that clock. The lead flag
  // is taken before its register for the same reason, and the reset value passes no count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_limit_r <= '1;
    end else begin
      skip_limit_r <= SEARCH_W'(cfg_r.frame_len) + SEARCH_W'(cfg_r.marker_len)
                    + (lead_nxt ? SEARCH_W'(i_search_margin) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FAULT_FLAGS; f++) begin
      if (!i_rst_n || i_clear) begin
        flag_age_r[f] <= AGE_W'(64);
      end else begin
        flag_age_r[f] <= flag_age_nxt[f];
      end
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

  // STATUS OUTPUTS
  assign o_locked   = (state_r == SYNC_LOCK) || (state_r == SYNC_FLYWHEEL);
  assign o_rotation = rotation_r;
  assign o_closed   = closed_r;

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
    (raw_waiting_r != '0) |-> cfg_r.raw_mode);
  a_locked_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_lock_event |-> o_locked);
  a_closed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_closed |-> !open_r && !hold_r);
  a_frame_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (state_r == SYNC_SEARCH && state_nxt != SYNC_SEARCH)
    |-> (cfg_r.frame_len - POS_W'(cfg_r.marker_len)) >= POS_W'(MIN_PAYLOAD_BITS));
  a_gap_pend_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    gap_pend_r && !cfg_r.raw_mode |-> !open_r);
  a_skip_pend_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    skip_pend_r && !cfg_r.raw_mode |-> !open_r);
  a_skip_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_skip_event |-> skip_done_r || (search_count_r == '0));
  a_skip_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    skip_event_nxt |-> framed_bit);
`endif

  if (RAW_WAIT_BEATS > QUEUE_DEPTH) begin : g_raw_wait_fits
    $error("raw beats waiting for FLAG_LAG do not fit the queue");
  end

endmodule
