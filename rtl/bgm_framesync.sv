// Frame synchronizer: marker search, lock, flywheel and recovery, and the search length.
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

  localparam int POS_W = 16;
  localparam int FILL_W = 7;  // saturates at 64 bits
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
  sync_state_e               state_r;
  logic        [        1:0] rotation_r;
  logic        [  POS_W-1:0] pos_r;  // bits since the last marker end
  logic        [        3:0] hits_r;
  logic        [        3:0] misses_r;
  logic        [ FILL_W-1:0] fill_r;  // bits since the last stream break
  logic                      epoch_pend_r;
  logic                      late_r;  // next bit is the late end of a recovery window
  logic                      wide_r;  // next marker is also looked for one bit either side
  logic                      stopped_r;  // the last bit taken was not delivered
  logic        [  POS_W-1:0] resume_pos_r;  // position before the first bit a rewind delivers
  logic                      replayed_r;  // a settle pass has run since the stop

  sync_state_e               state_nxt;
  logic        [        1:0] rotation_nxt;
  logic        [  POS_W-1:0] pos_nxt;
  logic        [        3:0] hits_nxt;
  logic        [        3:0] misses_nxt;
  logic        [ FILL_W-1:0] fill_nxt;
  logic                      epoch_pend_nxt;
  logic                      late_nxt;
  logic                      wide_nxt;
  logic                      stopped_nxt;
  logic        [  POS_W-1:0] resume_pos_nxt;
  logic                      replayed_nxt;

  // EVENTS
  logic                      boundary_nxt;
  logic                      fcfg_done_nxt;
  logic                      slip_nxt;
  logic                      lock_event_nxt;
  logic                      loss_event_nxt;
  logic                      skip_event_nxt;

  // FRAME COMMANDS
  logic                      frame_switch;
  logic                      frame_bit;
  logic                      raw_bit;  // taken before a boundary switch can change the mode
  logic                      frame_start;
  logic        [AXIS_UW-1:0] start_user;
  logic                      check_hit;
  logic                      check_slip;
  logic        [AXIS_UW-1:0] check_user;
  logic                      check_leave;
  logic                      check_false;
  logic                      held_skip;  // held frame unchecked, with SKIP
  logic                      frame_open;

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
  logic [    AXIS_UW-1:0]            bit_user;
  logic [    AXIS_UW-1:0]            marker_user;  // flags on the marker that ends with this bit
  logic                              recovering;
  logic                              marker_whole;  // every marker bit arrived since the break
  logic                              in_window;
  logic                              moved;  // recovered off the flywheel position or rotation
  logic                              notrack_bit;
  logic                              wide;  // the marker window is three bits wide
  logic                              early_hit;
  logic                              on_time;
  logic                              defer;  // wide miss on time, the late end follows
  logic                              shifted;  // marker found one bit off its position
  logic                              late_payload;  // late end missed, first payload bit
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
    late_nxt         = late_r;
    wide_nxt         = wide_r;
    stopped_nxt      = stopped_r;
    resume_pos_nxt   = resume_pos_r;
    replayed_nxt     = replayed_r;
    skip_pend_nxt    = skip_pend_r;

    boundary_nxt     = 1'b0;
    fcfg_done_nxt    = 1'b0;
    slip_nxt         = 1'b0;
    lock_event_nxt   = 1'b0;
    loss_event_nxt   = 1'b0;
    skip_event_nxt   = 1'b0;
    search_restart   = 1'b0;
    lead_end         = 1'b0;

    frame_switch     = 1'b0;
    frame_start      = 1'b0;
    start_user       = '0;
    check_hit        = 1'b0;
    check_slip       = 1'b0;
    check_user       = '0;
    check_leave      = 1'b0;
    check_false      = 1'b0;

    locked           = (state_r == SYNC_LOCK) || (state_r == SYNC_FLYWHEEL);
    take             = corr_valid && !i_close_req;
    bit_user         = flag_user(corr_bit.flags);
    payload          = 1'b0;
    check            = 1'b0;
    pos_next         = (pos_r == check_pos_r) ? '0 : pos_r + POS_W'(1);
    recovering       = 1'b0;
    marker_whole     = 1'b0;
    in_window        = 1'b0;
    moved            = 1'b0;
    notrack_bit      = 1'b0;
    wide             = 1'b0;
    early_hit        = 1'b0;
    on_time          = 1'b0;
    defer            = 1'b0;
    shifted          = 1'b0;
    late_payload     = 1'b0;

    // STREAM STOP
    // A close request, or a bit that may not be delivered, ends the stream. The frame side
    // closes anything open at once and lets the held frame go with what is known.
    stop             = i_close_req || (take && !corr_bit.flags.dlv);
    if (stop) begin
      if (locked && !i_close_req) begin
        loss_event_nxt = 1'b1;
      end

      // Bits still arrive while delivery is stopped, so the flywheel position is counted on
      // through the stop and tried once delivery resumes. A settle pass puts the position back
      // to the first undelivered bit, and the bits that the delivery pass replays without
      // delivery ahead of that bit (the rewind lead) keep it there. The target can lie later,
      // at a mark set after the stop, and the window then misses.
      if ((locked || (state_r == SYNC_RECOVER && !late_r)) && !i_close_req) begin
        state_nxt = SYNC_RECOVER;
        if (corr_bit.flags.settle || replayed_r) begin
          pos_nxt = stopped_r ? resume_pos_r : pos_r;
          replayed_nxt = 1'b1;
        end else begin
          pos_nxt = pos_next;
          if (!stopped_r) begin
            resume_pos_nxt = pos_r;
          end
        end
      end else begin
        state_nxt = SYNC_SEARCH;
      end
      late_nxt    = 1'b0;
      fill_nxt    = '0;
      stopped_nxt = 1'b1;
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
        frame_switch = 1'b1;
        state_nxt    = SYNC_SEARCH;
        fill_nxt     = '0;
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
    raw_bit     = take && corr_bit.flags.dlv && cfg_nxt.raw_mode;

    // MARKER FLAGS
    marker_user = bit_user;
    for (int f = 0; f < FAULT_FLAGS; f++) begin
      flag_age_nxt[f] = flag_age_r[f];
      if (flag_age_r[f] < AGE_W'(cfg_r.marker_len) - AGE_W'(1)) begin
        marker_user[USER_OVR+f] = 1'b1;
      end
    end

    // DELIVERED BIT
    frame_bit   = take && corr_bit.flags.dlv;
    late_switch = 1'b0;
    if (frame_bit) begin
      // Raw bits are packed by the frame side, with no marker processing.
      if (framed_bit && corr_bit.flags.gap) begin
        // GAP
        if ((state_nxt == SYNC_LOCK) || (state_nxt == SYNC_FLYWHEEL)) begin
          loss_event_nxt = 1'b1;
        end
        search_restart = 1'b1;
        state_nxt = SYNC_SEARCH;
        fill_nxt = '0;
      end else if (framed_bit && ((state_nxt == SYNC_SEARCH) || (state_nxt == SYNC_RECOVER))) begin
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
          // A pending SKIP is dropped only with the first payload bit, because a stream break
          // right after the marker ends the frame before it opens and loses its status.
          frame_start = 1'b1;
          start_user = marker_user | ((skip_pend_r || over_limit) ? one_hot(USER_SKIP) : '0) |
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
      end else if (framed_bit) begin
        // FRAME TIMING
        // After a hold indication the next marker is also looked for one bit either side of its
        // position, the earliest match first. A miss on time waits for the late end, whose bit
        // is the first payload bit when it misses as well.
        wide         = locked && wide_r;
        on_time      = pos_r == check_pos_r;
        early_hit    = wide && (pos_r == early_pos_r) && corr_match;
        defer        = wide && on_time && !corr_match;
        shifted      = early_hit || (late_r && corr_match);
        check        = early_hit || (on_time && !defer) || late_r;
        payload      = (pos_r <= last_payload_r) && !(late_r && corr_match);
        late_payload = late_r && !corr_match;
        late_nxt     = defer;
        pos_nxt      = pos_r + POS_W'(1);
        if (defer) begin
          pos_nxt = '0;
        end

        if (check) begin
          pos_nxt        = late_payload ? POS_W'(1) : '0;
          boundary_nxt   = locked;
          // A marker found in SEARCH counts as the start of a frame only once its trailing
          // marker is found, so the bits of a CHECK that fails at once stay in the count.
          search_restart = corr_match || (state_r != SYNC_CHECK) || (hits_r != '0);
          lead_end       = search_restart;
          check_hit      = corr_match;
          check_slip     = shifted || (corr_form != rotation_r);
          check_false    = !search_restart;
          moved          = wide && corr_match && check_slip;
          if (corr_match) begin
            rotation_nxt = corr_form;
            slip_nxt     = check_slip;
            misses_nxt   = '0;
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
            if (state_r == SYNC_CHECK) begin
              state_nxt = SYNC_SEARCH;
            end else if (misses_r + 4'd1 >= cfg_r.flywheel) begin
              state_nxt      = SYNC_RECOVER;
              loss_event_nxt = 1'b1;
            end else begin
              state_nxt  = SYNC_FLYWHEEL;
              misses_nxt = misses_r + 4'd1;
            end
            check_leave = (state_nxt == SYNC_SEARCH) || (state_nxt == SYNC_RECOVER);

            // A frame started by a false marker gives its SKIP back to the search, which goes on
            // counting its bits, so the SKIP goes out once, on the next real frame.
            if (check_false && held_skip) begin
              skip_pend_nxt = 1'b1;
            end
          end
        end
      end

      // HOLD INDICATION
      // A marker found or checked takes only its own last bit, and a wide miss keeps the window.
      notrack_bit = framed_bit && !corr_bit.flags.gap && bit_user[USER_NOTRACK];
      if (check_hit || frame_start) begin
        wide_nxt = notrack_bit;
      end else begin
        wide_nxt = wide_r || notrack_bit;
      end
      check_user = marker_user | (moved ? one_hot(USER_SLIP) : '0);
      stopped_nxt = 1'b0;
      replayed_nxt = 1'b0;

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

      // A late end that misses opens the next frame only while the frame timing runs on
      if (late_payload && (state_nxt != SYNC_LOCK) && (state_nxt != SYNC_FLYWHEEL)) begin
        payload = 1'b0;
      end
      if (payload) begin
        skip_pend_nxt = 1'b0;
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
    if ((state_nxt == SYNC_SEARCH) || (state_nxt == SYNC_CHECK)) begin
      late_nxt = 1'b0;
    end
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
      late_r         <= 1'b0;
      wide_r         <= 1'b0;
      stopped_r      <= 1'b0;
      resume_pos_r   <= '0;
      replayed_r     <= 1'b0;
      lead_r         <= 1'b0;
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
      late_r         <= late_nxt;
      wide_r         <= wide_nxt;
      stopped_r      <= stopped_nxt;
      resume_pos_r   <= resume_pos_nxt;
      replayed_r     <= replayed_nxt;
      lead_r         <= lead_nxt;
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

  // FRAME SIDE
  bgm_framesync_frame u_frame (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_close_req    (i_close_req),
      .i_raw_active   (cfg_r.raw_mode),
      .i_rotation     (rotation_r),
      .i_stop         (stop),
      .i_switch       (frame_switch),
      .i_switch_raw   (i_fcfg.raw_mode),
      .i_bit_valid    (frame_bit),
      .i_raw          (raw_bit),
      .i_soft         (corr_bit.soft_value),
      .i_bit_user     (bit_user),
      .i_start        (frame_start),
      .i_start_user   (start_user),
      .i_payload      (payload),
      .i_payload_last (pos_r == last_payload_r),
      .i_check        (check),
      .i_check_user   (check_user),
      .i_check_hit    (check_hit),
      .i_check_slip   (check_slip),
      .i_check_leave  (check_leave),
      .i_check_false  (check_false),
      .o_held_skip    (held_skip),
      .o_open         (frame_open),
      .o_closed       (o_closed),
      .o_beat_valid   (o_beat_valid),
      .o_beat         (o_beat),
      .o_frame_good   (o_frame_good),
      .o_frame_flagged(o_frame_flagged)
  );

  // STATUS OUTPUTS
  assign o_locked   = (state_r == SYNC_LOCK) || (state_r == SYNC_FLYWHEEL);
  assign o_rotation = rotation_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_locked_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_lock_event |-> o_locked);
  a_frame_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (state_r == SYNC_SEARCH && state_nxt != SYNC_SEARCH)
    |-> (cfg_r.frame_len - POS_W'(cfg_r.marker_len)) >= POS_W'(MIN_PAYLOAD_BITS));
  a_skip_pend_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    skip_pend_r && !cfg_r.raw_mode |-> !frame_open);
  a_skip_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_skip_event |-> skip_done_r || (search_count_r == '0));
  a_skip_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    skip_event_nxt |-> framed_bit);
  a_late_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    late_r |-> (state_r == SYNC_RECOVER) || (o_locked && wide_r && (pos_r == '0)));
  a_pos_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    (state_r != SYNC_SEARCH) |-> pos_r <= check_pos_r);
  a_recover_not_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    state_r == SYNC_RECOVER |-> !cfg_r.raw_mode);
  a_replayed_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) replayed_r |-> stopped_r);
`endif

endmodule
