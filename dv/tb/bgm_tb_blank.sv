// Blanked-input checks, included in bgm_tb_pkg.

class bgm_blank_board;
  localparam longint PLACE_BITS = longint'(FLAG_LAG) + 64;  // lag over which a beat must be placed

  bgm_case     tc;
  bgm_injector inject;
  longint  start     [$];
  longint  stop      [$];
  longint  loss_bound[$];  // -1 when the blank is shorter than the loss-of-signal bound
  bit      timeout   [$];  // the blank outlasts the bound plus TO_HOLD
  longint  back_bound[$];
  longint  latency   [$];  // input to ring read, at most
  longint  marker    [$];  // marker length in samples, the reach of a trailing marker's flags

  function new(bgm_case test_case);
    int fd;
    string key;
    tc = test_case;
    fd = tc.open_file("blank_checks.txt", "r");
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      longint from;
      longint upto;
      longint loss;
      longint hold_out;
      longint back;
      longint read;
      longint mark;
      if (key != "blank") $fatal(1, "blank_checks.txt: unknown check %s", key);
      if ($fscanf(
              fd, "%d %d %d %d %d %d %d", from, upto, loss, hold_out, back, read, mark
          ) != 7)
        $fatal(1, "blank_checks.txt: short blank line");
      start.push_back(from);
      stop.push_back(upto);
      loss_bound.push_back(loss);
      timeout.push_back(hold_out != 0);
      back_bound.push_back(back);
      latency.push_back(read);
      marker.push_back(mark);
    end
    $fclose(fd);
    if (start.size() > 0) $display("blank checks: %0d blanks", start.size());
  endfunction

  // End of the stretch the next blank or the run leaves for the return
  function longint stretch_end(int i);
    return (i + 1 < start.size()) ? start[i+1] : tc.samples;
  endfunction

  function bit tracking(bgm_status_poll poll, int n);
    return poll.state(n) == ST_TRACK && poll.status[n][STATUS_CAR_LOCK] &&
        poll.status[n][STATUS_TIM_LOCK];
  endfunction

  // Raw mode has no frame synchronizer, so there the locks alone count
  function bit settled(bgm_status_poll poll, int n);
    return tracking(poll, n) && (tc.raw || poll.status[n][STATUS_FRAME_LOCK]);
  endfunction

  // LOCK LOSS
  // Counted from the clock at which the ring reads the first blanked sample
  function void check_loss(int i, bgm_status_poll poll);
    int prior = poll.last_before(start[i]);
    longint hit = inject.trace.reach(start[i]);
    longint lost = -1;
    longint hold = -1;
    if (prior < 0 || !settled(poll, prior))
      tb_error($sformatf("blank at sample %0d: no TRACK with all locks at the poll before it",
                         start[i]));
    foreach (poll.at[n]) begin
      if (hit < 0 || poll.at[n] < hit || poll.at[n] >= stretch_end(i)) continue;
      if (lost < 0 && !(poll.status[n][STATUS_CAR_LOCK] && poll.status[n][STATUS_TIM_LOCK]))
        lost = poll.at[n];
      if (hold < 0 && poll.state(n) == ST_HOLD) hold = poll.at[n];
    end
    $display("blank at sample %0d for %.1f us, read by the ring %.1f us later: lock loss %s, HOLD %s",
             start[i], real'(stop[i] - start[i]) / 360.0, real'(hit - start[i]) / 360.0,
             seen_text(lost, hit), seen_text(hold, hit));
    if (loss_bound[i] < 0) return;
    if (hit < 0) tb_error($sformatf("blank at sample %0d: the ring never read it", start[i]));
    if (hit < 0 || lost < 0 || lost - hit > loss_bound[i])
      tb_error($sformatf("blank at sample %0d: lock loss not seen within %.1f us", start[i],
                         real'(loss_bound[i]) / 360.0));
    if (hit < 0 || hold < 0 || hold - hit > loss_bound[i])
      tb_error($sformatf("blank at sample %0d: HOLD not seen within %.1f us", start[i],
                         real'(loss_bound[i]) / 360.0));
  endfunction

  // RETURN
  // First poll after the block relocks on a marker found after the return from which TRACK and all
  // three locks hold up to the end of the stretch
  function void check_return(int i, bgm_status_poll poll, bgm_scoreboard sb);
    longint found = -1;
    longint fresh = inject.relock_at(poll, sb, start[i], stop[i], stretch_end(i));
    if (fresh < 0) begin
      tb_error($sformatf("blank ending at sample %0d: no TRACK with all locks on a marker found after it",
                         stop[i]));
      return;
    end
    foreach (poll.at[n]) begin
      if (poll.at[n] < fresh || poll.at[n] >= stretch_end(i)) continue;
      if (!settled(poll, n)) found = -1;
      else if (found < 0) found = poll.at[n];
    end
    if (found < 0) begin
      tb_error($sformatf("blank ending at sample %0d: locks and frame sync not back by sample %0d",
                         stop[i], stretch_end(i)));
      return;
    end
    $display("blank ending at sample %0d: locks and frame sync back after %.1f us (bound %.1f us)",
             stop[i], real'(found - stop[i]) / 360.0, real'(back_bound[i]) / 360.0);
    if (found - stop[i] > back_bound[i])
      tb_error($sformatf("blank ending at sample %0d: locks and frame sync back after %.1f us",
                         stop[i], real'(found - stop[i]) / 360.0));
  endfunction

  // FLAGGED STRETCH
  // Bits sent from the start of the blank until lock returns must be flagged. Lock returns at the
  // first poll after the blank that shows TRACK with carrier and timing lock, so every bit the
  // ring read up to the poll before it was read without lock. A rewind replays the bits after the
  // blank under lock, so when one is seen only the blank itself counts.
  function longint flag_end(int i, bgm_status_poll poll);
    longint back = -1;
    longint unlocked = -1;
    bit rewind = 0;
    foreach (poll.at[n]) begin
      if (poll.at[n] < start[i] || poll.at[n] >= stretch_end(i)) continue;
      if (poll.status[n][STATUS_REWIND]) rewind = 1;
      if (back < 0 && poll.at[n] >= stop[i] && tracking(poll, n)) back = poll.at[n];
      if (back < 0) unlocked = poll.at[n];
    end
    if (back < 0) return stretch_end(i);
    if (rewind) return stop[i];
    return (unlocked - latency[i] > stop[i]) ? unlocked - latency[i] : stop[i];
  endfunction

  function void check_frames(int i, longint upto, bgm_scoreboard sb);
    int count = 0;
    foreach (tc.frames[k]) begin
      if (tc.frames[k].start >= upto || tc.frames[k].stop + marker[i] <= start[i]) continue;
      count++;
      if (sb.matched_good.exists(k))
        tb_error($sformatf("frame %0d holds bits sent from the blank at sample %0d until lock returned but came out good",
                           k, start[i]));
    end
    $display("blank at sample %0d: %0d frames hold bits sent up to sample %0d", start[i], count,
             upto);
  endfunction

  function void check_beats(int i, longint upto, bgm_event_board events);
    real period = events.bit_period();
    longint first;
    longint last;
    longint place_until;
    int late = 0;
    int unplaced = 0;
    if (!events.raw_strict || period <= 0.0) begin
      tb_error($sformatf("blank at sample %0d: raw beats not placed, so their flags cannot be checked",
                         start[i]));
      return;
    end
    first = events.bit_sent_at(start[i], period);
    last = events.bit_sent_at(upto, period);
    place_until = upto + longint'(real'(PLACE_BITS) * period);
    foreach (events.rb_at[b]) begin
      if (events.rb_flagged[b] || events.rb_at[b] < start[i]) continue;
      if (events.rb_pos[b] >= 0) begin
        if (events.rb_pos[b] + longint'(BITS_PER_BEAT) > first && events.rb_pos[b] < last) late++;
      end else if (events.rb_at[b] < place_until) unplaced++;
    end
    $display("blank at sample %0d: stream bits %0d to %0d must be flagged", start[i], first,
             last - 1);
    if (late > 0)
      tb_error($sformatf("blank at sample %0d: %0d unflagged beats hold bits sent before lock returned",
                         start[i], late));
    if (unplaced > 0)
      tb_error($sformatf("blank at sample %0d: %0d unflagged beats after it could not be placed",
                         start[i], unplaced));
  endfunction

  function string seen_text(longint seen, longint at);
    if (seen < 0) return "not seen";
    return $sformatf("after %.1f us", real'(seen - at) / 360.0);
  endfunction

  // VERDICTS
  function void final_checks(bgm_status_poll poll, bgm_event_board events, bgm_scoreboard sb);
    foreach (start[i]) begin
      longint upto;
      check_loss(i, poll);
      check_return(i, poll, sb);
      upto = flag_end(i, poll);
      if (tc.raw) check_beats(i, upto, events);
      else check_frames(i, upto, sb);
    end
  endfunction

  // Every HOLD seen began with a lock loss, and each blank that outlasts the bound adds one, with
  // a HOLD timeout when it also outlasts TO_HOLD
  task check_counters(bgm_apb_driver apb, bgm_status_poll poll, logic [31:0] irq_seen);
    logic [31:0] losses;
    logic [31:0] timeouts;
    int holds = 0;
    int need_loss = 0;
    int need_timeout = 0;
    if (start.size() == 0) return;
    foreach (poll.at[n])
      if (poll.state(n) == ST_HOLD && (n == 0 || poll.state(n - 1) != ST_HOLD)) holds++;
    foreach (start[i]) begin
      need_loss += int'(loss_bound[i] >= 0);
      need_timeout += int'(timeout[i]);
    end
    if (holds > need_loss) need_loss = holds;
    apb.read(REG_CNT_LOCK_LOSS, losses);
    apb.read(REG_CNT_TIMEOUT, timeouts);
    $display("blank counters: CNT_LOCK_LOSS %0d (at least %0d), CNT_TIMEOUT %0d (at least %0d)",
             losses, need_loss, timeouts, need_timeout);
    if (longint'(losses) < longint'(need_loss))
      tb_error($sformatf("CNT_LOCK_LOSS = %0d, at least %0d lock losses expected", losses,
                         need_loss));
    if (longint'(timeouts) < longint'(need_timeout))
      tb_error($sformatf("CNT_TIMEOUT = %0d, at least %0d HOLD timeouts expected", timeouts,
                         need_timeout));
    if (need_loss > 0 && !irq_seen[IRQ_LOCK_LOSS])
      tb_error("IRQ_STATUS.LOCK_LOSS never seen set after a lock loss");
    if (need_timeout > 0 && !irq_seen[IRQ_TIMEOUT])
      tb_error("IRQ_STATUS.TIMEOUT never seen set after a HOLD timeout");
  endtask
endclass
