// Event injector placed by controller state, and the ring trace, included in bgm_tb_pkg.

// RING TRACE
// Both ring indices every few clocks, so that the clock at which the loops first see an input
// sample can be found for any event once the run is over.
class bgm_ring_trace;
  localparam longint STEP = 16;

  longint at[$];
  longint wr[$];
  longint rd[$];

  function void step(longint index, longint write_index, longint read_index);
    if (index % STEP != 0) return;
    at.push_back(index);
    wr.push_back(write_index);
    rd.push_back(read_index);
  endfunction

  // Clock at which the read index passes the write index seen when `sample` was driven, -1 when it
  // never does. Before the first record the sample itself is returned.
  function longint reach(longint sample);
    int first = -1;
    int low = 0;
    int high = at.size() - 1;
    if (at.size() == 0 || sample > at[high]) return (at.size() == 0) ? sample : -1;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (at[middle] >= sample) high = middle;
      else low = middle + 1;
    end
    first = low;
    for (int n = first; n < at.size(); n++) if (rd[n] >= wr[first]) return at[n];
    return -1;
  endfunction
endclass

class bgm_trigger;
  string  kind;
  int     state;  // -1 to count the delay from where this trigger is armed
  bit     from_start;  // armed at the first sample of the trigger before, not after its last
  int     occurrence;
  longint after;
  longint poll;
  longint length;
  real    arg;  // degrees or Hz
  bit     stay;
  bit     flag;
  longint loss_bound;  // -1 where the case sets no bound
  longint hold_bound;
  longint relock_bound;
  int     good_after;
  longint good_from;  // after the end of the range, where the good frames start to count
  int     within_state[$];
  longint within_bound[$];
  bit     within_must [$];

  // Filled in as the run goes
  longint start = -1;  // first touched sample
  longint stop = -1;  // first sample after the touched range
  int     state_at_start = -1;

  function string name();
    if (state < 0) return kind;
    return $sformatf("%s in %s", kind, bgm_state_e'(state[2:0]));
  endfunction
endclass

// INJECTOR
// The model renders the clean stream and, beside it, the noise alone and the noise at the input
// level. A dropout or noise replacement switches to one of them, a blank drives zeros, and a phase
// or carrier step rotates every sample from the trigger on.
class bgm_injector;
  localparam real TWO_PI = 6.283185307179586;
  localparam real SAMPLE_RATE = 360.0e6;

  bgm_case       tc;
  bgm_ring_trace trace;
  bgm_trigger    trig   [$];
  longint        marker;  // marker length in samples, the reach of a trailing marker's flags
  longint        tail;  // samples after a phase or carrier step that count as touched
  int            noise_fd;
  int            level_fd;
  real           phase;
  real           step;
  bit            done;
  bit            force_missed;  // self-check: every placed frame read as MISSED by the relock rule

  function new(bgm_case test_case, bgm_ring_trace ring_trace);
    int fd;
    string key;
    tc = test_case;
    trace = ring_trace;
    force_missed = $test$plusargs("relock_missed");
    fd = tc.open_file("triggers.txt", "r");
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "marker": void'($fscanf(fd, "%d", marker));
        "tail": void'($fscanf(fd, "%d", tail));
        "trigger": begin
          bgm_trigger t = new;
          int stay;
          int flag;
          int anchor;
          longint arg;
          if ($fscanf(
                  fd,
                  "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                  t.kind,
                  t.state,
                  anchor,
                  t.occurrence,
                  t.after,
                  t.poll,
                  t.length,
                  arg,
                  stay,
                  flag,
                  t.loss_bound,
                  t.hold_bound,
                  t.relock_bound,
                  t.good_after,
                  t.good_from
              ) != 15)
            $fatal(1, "triggers.txt: short trigger line");
          t.from_start = anchor != 0;
          t.arg  = real'(arg) / 1000.0;
          t.stay = stay != 0;
          t.flag = flag != 0;
          trig.push_back(t);
        end
        "within": begin
          int k;
          int state;
          longint bound;
          int must;
          void'($fscanf(fd, "%d %d %d %d", k, state, bound, must));
          trig[k].within_state.push_back(state);
          trig[k].within_bound.push_back(bound);
          trig[k].within_must.push_back(must != 0);
        end
        default: $fatal(1, "triggers.txt: unknown key %s", key);
      endcase
    end
    $fclose(fd);
    foreach (trig[k]) begin
      if (trig[k].kind inside {"dropout", "noise"} && noise_fd == 0) begin
        noise_fd = tc.open_file("noise.bin", "rb");
        level_fd = tc.open_file("level.bin", "rb");
      end
    end
    if (trig.size() > 0) $display("injector: %0d triggers", trig.size());
  endfunction

  // SAMPLES
  function int nearest(real x);
    return int'($rtoi(x + ((x < 0.0) ? -0.5 : 0.5)));
  endfunction

  function logic [31:0] rotate(logic [31:0] word);
    real i = real'($signed(word[23:12]));
    real q = real'($signed(word[11:0]));
    real c = $cos(phase);
    real s = $sin(phase);
    int  ri = nearest(i * c - q * s);
    int  rq = nearest(i * s + q * c);
    bit  ovr = word[24];
    if (ri > 2047 || ri < -2048 || rq > 2047 || rq < -2048) ovr = 1;
    ri = (ri > 2047) ? 2047 : (ri < -2048) ? -2048 : ri;
    rq = (rq > 2047) ? 2047 : (rq < -2048) ? -2048 : rq;
    return {7'd0, ovr, 12'(ri), 12'(rq)};
  endfunction

  // Called for every sample in order, so that the noise streams stay in step
  function logic [31:0] apply(longint index, logic [31:0] word);
    logic [31:0] alone = '0;
    logic [31:0] level = '0;
    if (noise_fd != 0) begin
      if ($fread(alone, noise_fd) != 4 || $fread(level, level_fd) != 4)
        $fatal(1, "noise.bin or level.bin ends at sample %0d", index);
    end
    foreach (trig[k]) begin
      bgm_trigger t = trig[k];
      if (t.start < 0 || index < t.start) continue;
      case (t.kind)
        "dropout": if (index < t.stop) word = alone;
        "noise": if (index < t.stop) word = level;
        "blank": if (index < t.stop) word = '0;
        "phase_jump": if (index == t.start) phase += t.arg * TWO_PI / 360.0;
        "freq_step": if (index == t.start) step += t.arg * TWO_PI / SAMPLE_RATE;
        default: ;
      endcase
    end
    if (phase != 0.0 || step != 0.0) begin
      word  = rotate(word);
      phase = phase + step;
      if (phase > TWO_PI / 2.0) phase -= TWO_PI;
      if (phase < -TWO_PI / 2.0) phase += TWO_PI;
    end
    return word;
  endfunction

  // TRIGGER POLL
  // Each trigger is armed when the one before it has ended, or has started where the trigger asks
  // for it, and reads STATUS at its own interval
  task run(bgm_apb_driver apb, bgm_smp_driver smp, bgm_status_poll poll);
    longint armed = 0;
    foreach (trig[k]) begin
      bgm_trigger t = trig[k];
      logic [31:0] status;
      longint fire;
      if (t.state < 0) begin
        fire = armed + t.after;
      end else begin
        int entries = 0;
        bit in_state = 0;
        bit first = 1;
        while (entries < t.occurrence) begin
          bit now_in;
          #(t.poll * CLOCK_PS);
          if (done || smp.index >= tc.samples) return;
          apb.read(REG_STATUS, status);
          poll.add(smp.index, status);
          now_in = status[STATUS_STATE_LSB+:3] == 3'(t.state);
          if (now_in && (!in_state || first)) entries++;
          in_state = now_in;
          first  = 0;
        end
        fire   = smp.index + t.after;
      end
      if (fire < smp.index + 2) fire = smp.index + 2;
      t.start = fire;
      t.stop  = fire + ((t.length > 0) ? t.length : 1);
      $display("[%0d] trigger %0d (%s) placed at sample %0d", smp.index, k, t.name(), t.start);
      while (smp.index < t.start) #((t.start - smp.index) * CLOCK_PS);
      if (t.state >= 0) begin
        apb.read(REG_STATUS, status);
        poll.add(smp.index, status);
        t.state_at_start = int'(status[STATUS_STATE_LSB+:3]);
      end
      if (k + 1 < trig.size() && trig[k+1].from_start) begin
        armed = t.start;
      end else begin
        while (smp.index < t.stop) #((t.stop - smp.index) * CLOCK_PS);
        armed = t.stop;
      end
    end
  endtask

  // RELOCK
  // First poll from which the block tracks on a marker found after the signal returned at `back`.
  // In framed mode one of these must come first:
  // - frame lock fell once the fault reached the loops and rose again after the return reached them
  // - a good frame whose leading marker was sent after the return was read by the ring
  // - a frame whose trailing marker was sent after the return was read by the ring and later
  //   delivered, in TRACK with all locks, with MISSED, SLIP and ABORT clear and the rotation of the
  //   last frame before the fault
  // A flywheel that held frame lock through the fault satisfies none of them, because a flywheel
  // that finds no marker sets MISSED. Raw mode has no frame synchronizer, so carrier and timing lock
  // stand in for it, and a lock that never fell counts from the return.
  function bit tracking(bgm_status_poll poll, int n);
    return poll.state(n) == ST_TRACK && poll.status[n][STATUS_CAR_LOCK] &&
        poll.status[n][STATUS_TIM_LOCK] && (tc.raw || poll.status[n][STATUS_FRAME_LOCK]);
  endfunction

  function longint first_tracking(bgm_status_poll poll, longint from, longint upto);
    foreach (poll.at[n]) if (poll.at[n] >= from && poll.at[n] < upto && tracking(poll, n)) return poll.at[n];
    return -1;
  endfunction

  // Rotation of the last frame placed that ended before `from`, -1 where there is none
  function int rotation_before(bgm_scoreboard sb, longint from);
    int found = -1;
    foreach (sb.placed_user[j])
      if (tc.frames[j].stop + marker <= from) found = int'(sb.placed_user[j][USER_ROT_LSB+:2]);
    return found;
  endfunction

  function bit trailing_found(bgm_status_poll poll, bgm_scoreboard sb, int j, int rotation);
    logic [AXIS_UW-1:0] user = sb.placed_user[j];
    int n = poll.last_before(sb.placed_at[j] + 1);
    if (force_missed) user[USER_MISSED] = 1'b1;
    if (user[USER_MISSED] || user[USER_SLIP] || user[USER_ABORT]) return 0;
    if (int'(user[USER_ROT_LSB+:2]) != rotation) return 0;
    return n >= 0 && tracking(poll, n);
  endfunction

  function longint relock_at(bgm_status_poll poll, bgm_scoreboard sb, longint from, longint back,
                             longint upto);
    longint hit = trace.reach(from);
    longint back_seen = trace.reach(back);
    longint fell = -1;
    longint by_lock = -1;
    longint by_frame = -1;
    longint by_trailing = -1;
    longint found = -1;
    int trailing = -1;
    int rotation;
    if (hit < 0 || back_seen < 0) return -1;
    foreach (poll.at[n]) begin
      bit low = tc.raw ? !(poll.status[n][STATUS_CAR_LOCK] && poll.status[n][STATUS_TIM_LOCK]) :
          !poll.status[n][STATUS_FRAME_LOCK];
      if (poll.at[n] >= hit && poll.at[n] < upto && low) begin
        fell = poll.at[n];
        break;
      end
    end
    if (fell >= 0) by_lock = first_tracking(poll, (fell > back_seen) ? fell : back_seen, upto);
    else if (tc.raw) by_lock = first_tracking(poll, back_seen, upto);
    if (!tc.raw) begin
      foreach (tc.frames[j]) begin
        longint read;
        if (tc.frames[j].start < back || tc.frames[j].start >= upto) continue;
        if (!sb.matched_good.exists(j)) continue;
        read = trace.reach(tc.frames[j].start + marker);
        if (read >= 0) by_frame = first_tracking(poll, (read > back) ? read : back, upto);
        break;
      end

      // Trailing marker found after the return while the flywheel held
      rotation = rotation_before(sb, from);
      foreach (sb.placed_user[j]) begin
        longint read;
        if (tc.frames[j].stop < back || tc.frames[j].stop + marker > upto) continue;
        if (!trailing_found(poll, sb, j, rotation)) continue;
        read = trace.reach(tc.frames[j].stop + marker);
        if (read >= 0) by_trailing = first_tracking(poll, (read > back) ? read : back, upto);
        trailing = j;
        break;
      end
    end
    found = by_lock;
    if (by_frame >= 0 && (found < 0 || by_frame < found)) found = by_frame;
    if (by_trailing >= 0 && (found < 0 || by_trailing < found)) begin
      found = by_trailing;
      $display("relock after sample %0d: trailing marker of frame %0d found, status %04h", back,
               trailing, sb.placed_user[trailing]);
    end
    return found;
  endfunction

  // VERDICTS
  function void check_flags(int k, bgm_scoreboard sb, bgm_event_board events);
    bgm_trigger t = trig[k];
    longint upto = (t.kind inside {"phase_jump", "freq_step"}) ? t.start + tail : t.stop;
    int count = 0;
    if (!tc.raw) begin
      foreach (tc.frames[j]) begin
        if (tc.frames[j].start >= upto || tc.frames[j].stop + marker <= t.start) continue;
        count++;
        if (sb.matched_good.exists(j))
          tb_error($sformatf("trigger %0d (%s): frame %0d meets samples %0d to %0d but came out good",
                             k, t.name(), j, t.start, upto));
      end
      $display("trigger %0d (%s): %0d frames meet samples %0d to %0d", k, t.name(), count, t.start,
               upto);
    end else begin
      real period = events.bit_period();
      longint first;
      longint last;
      int late = 0;
      if (!events.raw_strict || period <= 0.0) begin
        tb_error($sformatf("trigger %0d (%s): raw beats not placed, so their flags cannot be checked",
                           k, t.name()));
        return;
      end
      first = events.bit_sent_at(t.start, period);
      last  = events.bit_sent_at(upto, period);
      foreach (events.rb_at[b]) begin
        if (events.rb_flagged[b] || events.rb_pos[b] < 0) continue;
        if (events.rb_pos[b] + longint'(BITS_PER_BEAT) > first && events.rb_pos[b] < last) late++;
      end
      $display("trigger %0d (%s): stream bits %0d to %0d must be flagged", k, t.name(), first,
               last - 1);
      if (late > 0)
        tb_error($sformatf("trigger %0d (%s): %0d unflagged beats hold bits sent in samples %0d to %0d",
                           k, t.name(), late, t.start, upto));
    end
  endfunction

  function void final_checks(bgm_status_poll poll, bgm_scoreboard sb, bgm_event_board events);
    foreach (trig[k]) begin
      bgm_trigger t = trig[k];
      longint stretch = tc.samples;
      longint hit;
      longint lost = -1;
      longint hold = -1;
      longint back;
      int good = 0;
      if (t.start < 0) begin
        tb_error($sformatf("trigger %0d (%s) never fired", k, t.name()));
        continue;
      end
      // A later loss of signal ends the stretch, a phase or carrier step does not
      for (int m = k + 1; m < trig.size(); m++)
        if (trig[m].kind inside {"dropout", "noise", "blank"} && trig[m].start >= t.stop &&
            trig[m].start < stretch)
          stretch = trig[m].start;
      hit = trace.reach(t.start);
      $display("trigger %0d (%s): samples %0d to %0d, read by the ring at %0d", k, t.name(),
               t.start, t.stop, hit);
      if (t.state >= 0 && t.stay && t.state_at_start != t.state)
        tb_error($sformatf("trigger %0d (%s): STATUS shows %s at the first touched sample %0d", k,
                           t.name(), bgm_state_e'(t.state_at_start[2:0]), t.start));
      if (t.flag) check_flags(k, sb, events);

      // Lock loss and HOLD, from the clock at which the loops first see the fault. A lock read low
      // before that clock belongs to something else.
      foreach (poll.at[n]) begin
        if (hit < 0 || poll.at[n] < hit || poll.at[n] >= stretch) continue;
        if (lost < 0 && !(poll.status[n][STATUS_CAR_LOCK] && poll.status[n][STATUS_TIM_LOCK]))
          lost = poll.at[n];
        if (hold < 0 && poll.state(n) == ST_HOLD) hold = poll.at[n];
      end
      if (t.loss_bound >= 0 || t.hold_bound >= 0) begin
        if (hit < 0) tb_error($sformatf("trigger %0d (%s): the ring never read its first sample", k,
                                        t.name()));
        else
          $display("trigger %0d (%s): lock loss %s, HOLD %s after the ring read it", k, t.name(),
                   (lost < 0) ? "not seen" : $sformatf("%.1f us", real'(lost - hit) / 360.0),
                   (hold < 0) ? "not seen" : $sformatf("%.1f us", real'(hold - hit) / 360.0));
      end
      if (t.loss_bound >= 0 && (hit < 0 || lost < 0 || lost - hit > t.loss_bound))
        tb_error($sformatf("trigger %0d (%s): lock loss not seen within %.1f us of the ring read",
                           k, t.name(), real'(t.loss_bound) / 360.0));
      if (t.hold_bound >= 0 && (hit < 0 || hold < 0 || hold - hit > t.hold_bound))
        tb_error($sformatf("trigger %0d (%s): HOLD not seen within %.1f us of the ring read", k,
                           t.name(), real'(t.hold_bound) / 360.0));

      // Relock on a marker found after the return, and good frames after it
      if (t.relock_bound >= 0) begin
        back = relock_at(poll, sb, t.start, t.stop, stretch);
        if (back < 0)
          tb_error($sformatf("trigger %0d (%s): no TRACK with all locks on a marker found after sample %0d",
                             k, t.name(), t.stop));
        else begin
          $display("trigger %0d (%s): relocked on a new marker %.1f us after the return", k,
                   t.name(), real'(back - t.stop) / 360.0);
          if (back - t.stop > t.relock_bound)
            tb_error($sformatf("trigger %0d (%s): relock %.1f us after the return, bound %.1f us",
                               k, t.name(), real'(back - t.stop) / 360.0,
                               real'(t.relock_bound) / 360.0));
        end
      end
      foreach (sb.matched_good[j]) if (tc.frames[j].start >= t.stop + t.good_from) good++;
      if (good < t.good_after)
        tb_error($sformatf("trigger %0d (%s): %0d good frames sent after sample %0d, expected %0d",
                           k, t.name(), good, t.stop + t.good_from, t.good_after));

      // States around the event
      foreach (t.within_state[w]) begin
        bgm_state_e wanted = bgm_state_e'(t.within_state[w][2:0]);
        longint upto = t.stop + t.within_bound[w];
        longint seen = -1;
        foreach (poll.at[n])
          if (seen < 0 && poll.at[n] >= t.start && poll.at[n] <= upto && poll.state(n) == wanted)
            seen = poll.at[n];
        if (t.within_must[w] && seen < 0)
          tb_error($sformatf("trigger %0d (%s): %s not seen from sample %0d to %0d", k, t.name(),
                             wanted.name(), t.start, upto));
        if (!t.within_must[w] && seen >= 0)
          tb_error($sformatf("trigger %0d (%s): %s seen at sample %0d, not allowed up to %0d", k,
                             t.name(), wanted.name(), seen, upto));
      end
    end
  endfunction
endclass
