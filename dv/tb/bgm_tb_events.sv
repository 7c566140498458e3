// Event bench: frame accounting, detection times and the strict raw check, included in bgm_tb_pkg.

class bgm_event_board;
  localparam int ALIGN_BEATS = 12;  // unflagged beats that anchor a raw run with no history
  localparam int SHORT_RUN = 6;  // shorter runs keep the previous bit position
  localparam int SLIP_BITS = 16;  // bit slip searched across a flagged stretch
  localparam int SHOWN = 8;  // detail lines per check

  bgm_case      tc;
  bgm_injector  inject;

  // Checks from event_checks.txt
  int           must_flag  [$];
  int           must_good  [$];
  int           skip_from                                                       = -1;
  int           skip_to                                                         = -1;
  bit           raw_strict;
  string        detect_name[$];
  longint       detect_at  [$];
  longint       detect_lock[$];  // bounds in samples
  longint       detect_hold[$];
  longint       detect_flag[$];  // on the send time of the first flagged bit
  longint       back_lost  [$];  // start of the dropout, signal return, end of the stretch, bound
  longint       back_from  [$];
  longint       back_until [$];
  longint       back_bound [$];
  longint       read_at    [$];
  int           read_addr  [$];
  int           read_value [$];

  // Packets in framed mode
  longint       pk_at      [$];
  bit           pk_flagged [$];
  int           pk_match   [$];  // transmitted frame, or -1
  int           pk_errs    [$];

  // Beats in raw mode
  longint       rb_at      [$];
  byte unsigned rb_bits    [$];  // hard bits, earliest in bit 0
  bit           rb_flagged [$];
  bit           rb_last    [$];
  longint       rb_pos     [$];  // stream bit found by the strict check, or -1
  bit           rb_wrong   [$];

  function new(bgm_case test_case);
    int fd;
    string key;
    tc = test_case;
    fd = $fopen({tc.dir, "/event_checks.txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      longint a;
      longint b;
      longint c;
      longint d;
      string  name;
      case (key)
        "must_flag": begin
          void'($fscanf(fd, "%d", a));
          must_flag.push_back(int'(a));
        end
        "must_good": begin
          void'($fscanf(fd, "%d", a));
          must_good.push_back(int'(a));
        end
        "no_skip": void'($fscanf(fd, "%d %d", skip_from, skip_to));
        "raw_strict": begin
          void'($fscanf(fd, "%d", a));
          raw_strict = a != 0;
        end
        "detect": begin
          void'($fscanf(fd, "%s %d %d %d %d", name, a, b, c, d));
          detect_name.push_back(name);
          detect_at.push_back(a);
          detect_lock.push_back(b);
          detect_hold.push_back(c);
          detect_flag.push_back(d);
        end
        "recover": begin
          void'($fscanf(fd, "%d %d %d %d", d, a, b, c));
          back_lost.push_back(d);
          back_from.push_back(a);
          back_until.push_back(b);
          back_bound.push_back(c);
        end
        "readback": begin
          int addr;
          int value;
          void'($fscanf(fd, "%d %h %h", a, addr, value));
          read_at.push_back(a);
          read_addr.push_back(addr);
          read_value.push_back(value);
        end
        default:   $fatal(1, "event_checks.txt: unknown check %s", key);
      endcase
    end
    $fclose(fd);
    $display(
        "event checks: %0d to flag, %0d good, skip check %0d to %0d, raw %0d, %0d detections, %0d reads",
        must_flag.size(), must_good.size(), skip_from, skip_to, raw_strict, detect_name.size(),
        read_at.size());
  endfunction

  // RECORDING
  function void packet(bgm_rx_frame rx);
    int best = -1;
    int errs = 1 << 30;
    foreach (tc.frames[j]) begin
      int n = 0;
      if (tc.frames[j].bits != rx.bits()) continue;
      for (int k = 0; k < tc.frames[j].bits && n < errs; k++)
      n += int'(rx.hard_bit(k) != tc.frames[j].hard_bit(k));
      if (n < errs) begin
        errs = n;
        best = j;
      end
    end
    if (best >= 0 && errs > tc.frames[best].bits / 5) best = -1;
    pk_at.push_back(rx.at);
    pk_flagged.push_back(rx.flagged());
    pk_match.push_back(best);
    pk_errs.push_back(errs);
  endfunction

  function void raw_beat(logic [AXIS_DW-1:0] data, logic last, logic [AXIS_UW-1:0] user,
                         longint at);
    byte unsigned bits = '0;
    for (int k = 0; k < BITS_PER_BEAT; k++) bits[k] = data[SOFT_W*k+SOFT_W-1];
    rb_at.push_back(at);
    rb_bits.push_back(bits);
    rb_flagged.push_back(|(user & USER_FLAGS) || last);
    rb_last.push_back(last);
    rb_pos.push_back(-1);
    rb_wrong.push_back(0);
  endfunction

  // TIMED READS
  task run(bgm_apb_driver apb, bgm_smp_driver smp);
    foreach (read_at[i]) begin
      logic [31:0] value;
      while (smp.index < read_at[i]) #((read_at[i] - smp.index + 1) * CLOCK_PS);
      apb.read(12'(read_addr[i]), value);
      if (value !== 32'(read_value[i]))
        tb_error(
            $sformatf(
            "[%0d] read %03h = %08h, expected %08h", smp.index, read_addr[i], value, read_value[i]
            ));
      else $display("[%0d] read %03h = %08h as expected", smp.index, read_addr[i], value);
    end
  endtask

  // STRICT RAW CHECK
  // Each run of unflagged beats is placed on the transmitted bits in one rotation, and every
  // beat of the run that does not fit is a wrong beat without a flag. The position carries
  // across flagged beats, with a small slip allowed, and restarts after a close.
  function bit beat_fits(int b, longint pos, int form);
    if (pos < 0 || pos + BITS_PER_BEAT > longint'(tc.stream_bits.size())) return 0;
    for (int k = 0; k < BITS_PER_BEAT; k++)
    if (rb_bits[b][k] != tc.stream_bit(pos + k, form)) return 0;
    return 1;
  endfunction

  // First bit and form at which ALIGN_BEATS beats from beat `first` all fit, searched over the stream
  function bit anchor(int first, output longint pos, output int form);
    longint last = longint'(tc.stream_bits.size()) - ALIGN_BEATS * BITS_PER_BEAT;
    for (longint p = 0; p <= last; p++) begin
      for (int f = 0; f < 4; f++) begin
        int n = 0;
        while (n < ALIGN_BEATS && beat_fits(first + n, p + n * BITS_PER_BEAT, f)) n++;
        if (n == ALIGN_BEATS) begin
          pos  = p;
          form = f;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  function int fitting(int first, int last, longint pos, int form);
    int n = 0;
    for (int b = first; b <= last; b++)
    n += int'(beat_fits(b, pos + (b - first) * BITS_PER_BEAT, form));
    return n;
  endfunction

  function void check_raw_run(int first, int last, ref bit known, ref longint pos, ref int form,
                              ref int unchecked);
    int length = last - first + 1;
    longint best_pos = -1;
    int best_form = 0;
    int best = -1;
    if (known) begin
      int reach = (length >= SHORT_RUN) ? SLIP_BITS : 0;
      for (int step = 0; step <= 2 * reach; step++) begin
        longint shift = (step % 2 == 0) ? longint'(step / 2) : -longint'((step + 1) / 2);
        for (int k = 0; k < 4; k++) begin
          int f = (form + k) % 4;
          int n = fitting(first, last, pos + shift, f);
          if (n > best) begin
            best = n;
            best_pos = pos + shift;
            best_form = f;
          end
        end
      end
    end
    // Without history, or when less than half the run fits, anchor afresh
    if (!known || (2 * best < length && length >= ALIGN_BEATS)) begin
      bit found = 0;
      for (int start = first; start + ALIGN_BEATS - 1 <= last && !found; start += ALIGN_BEATS) begin
        longint p;
        int f;
        if (anchor(start, p, f)) begin
          found = 1;
          best_pos = p - longint'(start - first) * BITS_PER_BEAT;
          best_form = f;
          best = fitting(first, last, best_pos, best_form);
        end
      end
      if (!found && !known) begin
        if (length >= ALIGN_BEATS) begin
          for (int b = first; b <= last; b++) rb_wrong[b] = 1;
          $display(
              "raw strict: run of %0d unflagged beats from sample %0d fits no transmitted bits",
              length, rb_at[first]);
        end else unchecked += length;
        return;
      end
    end
    for (int b = first; b <= last; b++) begin
      longint p = best_pos + longint'(b - first) * BITS_PER_BEAT;
      rb_pos[b] = p;
      if (p + BITS_PER_BEAT > longint'(tc.stream_bits.size())) unchecked++;
      else if (!beat_fits(b, p, best_form)) rb_wrong[b] = 1;
    end
    known = 1;
    pos   = best_pos + longint'(length) * BITS_PER_BEAT;
    form  = best_form;
  endfunction

  function void check_raw();
    bit known = 0;
    longint pos = 0;
    int form = 0;
    int unchecked = 0;
    int wrong = 0;
    int shown = 0;
    int b = 0;
    while (b < rb_at.size()) begin
      if (rb_last[b]) begin
        known = 0;
        b++;
      end else if (rb_flagged[b]) begin
        if (known) pos += BITS_PER_BEAT;
        b++;
      end else begin
        int last = b;
        while (last + 1 < rb_at.size() && !rb_flagged[last+1]) last++;
        check_raw_run(b, last, known, pos, form, unchecked);
        b = last + 1;
      end
    end
    foreach (rb_wrong[i]) begin
      if (!rb_wrong[i]) continue;
      wrong++;
      if (shown++ < SHOWN)
        $display(
            "raw strict: beat at sample %0d (stream bit %0d) has wrong bits and no flag",
            rb_at[i],
            rb_pos[i]
        );
    end
    $display("raw strict: %0d beats, %0d flagged, %0d wrong without a flag, %0d not checked",
             rb_at.size(), count_flagged(), wrong, unchecked);
    if (wrong > 0)
      tb_error($sformatf(
               "%0d raw beats hold wrong bits under the rotation in force without a flag", wrong));
  endfunction

  function int count_flagged();
    int n = 0;
    foreach (rb_flagged[i]) n += int'(rb_flagged[i]);
    return n;
  endfunction

  // FRAME ACCOUNTING
  function int good_match(int frame);
    foreach (pk_match[i]) if (pk_match[i] == frame && !pk_flagged[i]) return i;
    return -1;
  endfunction

  function int flagged_match(int frame);
    foreach (pk_match[i]) if (pk_match[i] == frame && pk_flagged[i]) return i;
    return -1;
  endfunction

  // Every frame from skip_from to skip_to must come out as a packet. Between two packets matched
  // to frames m1 < m2 there must be at least m2 - m1 - 1 unmatched packets.
  function void check_no_skip();
    int prev = -1;  // packet
    int missing = 0;
    int low = -1;
    int high = -1;
    foreach (pk_match[i]) begin
      if (pk_match[i] < 0) continue;
      if (low < 0) low = i;
      high = i;
    end
    if (low < 0 || pk_match[low] > skip_from || pk_match[high] < skip_to) begin
      tb_error($sformatf(
               "frames %0d to %0d not all identified at the port (first matched %0d, last %0d)",
               skip_from,
               skip_to,
               (low < 0) ? -1 : pk_match[low],
               (high < 0) ? -1 : pk_match[high]
               ));
      return;
    end
    foreach (pk_match[i]) begin
      if (pk_match[i] < 0) continue;
      if (prev >= 0 && pk_match[i] > pk_match[prev] + 1) begin
        int between = 0;
        int gap_lo = pk_match[prev] + 1;
        int gap_hi = pk_match[i] - 1;
        for (int k = prev + 1; k < i; k++) if (pk_match[k] < 0) between++;
        if (gap_hi >= skip_from && gap_lo <= skip_to && between < gap_hi - gap_lo + 1) begin
          missing += gap_hi - gap_lo + 1 - between;
          $display("frames %0d to %0d came out as %0d unmatched packets", gap_lo, gap_hi, between);
        end
      end
      prev = i;
    end
    if (missing > 0)
      tb_error(
          $sformatf(
          "%0d frames between %0d and %0d skipped without a packet", missing, skip_from, skip_to));
    else $display("frames %0d to %0d each came out as a packet", skip_from, skip_to);
  endfunction

  // RECOVERY
  // First poll after the block relocks on a marker found after the return from which TRACK and all
  // three locks hold up to the end of the stretch, which is the next event or the end of the run
  function void check_recover(int i, bgm_status_poll poll, bgm_scoreboard sb);
    longint found = -1;
    longint fresh = inject.relock_at(poll, sb, back_lost[i], back_from[i], back_until[i]);
    if (fresh < 0) begin
      tb_error($sformatf("no TRACK with all locks on a marker found after sample %0d", back_from[i]));
      return;
    end
    foreach (poll.at[n]) begin
      if (poll.at[n] < fresh || poll.at[n] >= back_until[i]) continue;
      if (!poll.all_locks(n)) found = -1;
      else if (found < 0) found = poll.at[n];
    end
    if (found < 0) begin
      tb_error(
          $sformatf(
          "locks and frame sync not back between samples %0d and %0d", back_from[i], back_until[i]
          ));
      return;
    end
    $display("recovery: locks and frame sync back at sample %0d, %.1f us after %0d", found,
             real'(found - back_from[i]) / 360.0, back_from[i]);
    if (found - back_from[i] > back_bound[i])
      tb_error($sformatf(
               "locks and frame sync back %.1f us after sample %0d, bound %.1f us",
               real'(found - back_from[i]) / 360.0,
               back_from[i],
               real'(back_bound[i]) / 360.0
               ));
  endfunction

  // DETECTION TIMES
  // Lock loss and HOLD count from the clock at which the ring reads the event's first sample, since
  // during a drain the loops see it up to the replay lag after it was written. The flag bound
  // counts from the send time.
  function void check_detect(int i, bgm_status_poll poll);
    longint at = detect_at[i];
    longint hit = inject.trace.reach(at);
    longint lost = -1;
    longint hold = -1;
    longint flag = -1;
    int wrong_before = 0;
    foreach (poll.at[n]) begin
      if (hit < 0 || poll.at[n] < hit) continue;
      if (lost < 0 && !(poll.status[n][STATUS_CAR_LOCK] && poll.status[n][STATUS_TIM_LOCK]))
        lost = poll.at[n];
      if (hold < 0 && poll.state(n) == ST_HOLD) hold = poll.at[n];
    end
    foreach (rb_at[b]) if (flag < 0 && rb_at[b] >= at && rb_flagged[b]) flag = rb_at[b];
    foreach (pk_at[b])
    if (pk_at[b] >= at && pk_flagged[b] && (flag < 0 || pk_at[b] < flag)) flag = pk_at[b];
    foreach (rb_at[b])
    if (rb_wrong[b] && rb_at[b] >= at && (flag < 0 || rb_at[b] < flag)) wrong_before++;
    $display("detect %s at sample %0d, read by the ring %.1f us later: lock loss %s, HOLD %s, first flagged beat delivered %s",
             detect_name[i], at, real'(hit - at) / 360.0, delay_text(lost, hit, detect_lock[i]),
             delay_text(hold, hit, detect_hold[i]),
             (flag < 0) ? "never" : $sformatf("after %.1f us", real'(flag - at) / 360.0));
    if (hit < 0) tb_error($sformatf("%s: the ring never read sample %0d", detect_name[i], at));
    if (hit < 0 || lost < 0 || lost - hit > detect_lock[i])
      tb_error($sformatf("%s: lock loss not seen within %0d samples", detect_name[i], detect_lock[i]
               ));
    if (hit < 0 || hold < 0 || hold - hit > detect_hold[i])
      tb_error($sformatf("%s: HOLD not seen within %0d samples", detect_name[i], detect_hold[i]));
    check_first_flag(i, flag);
    if (wrong_before > 0)
      tb_error($sformatf(
               "%s: %0d beats with wrong bits delivered unflagged before the first flag",
               detect_name[i],
               wrong_before
               ));
  endfunction

  // Bit period in samples, from the frame starts. The frame length is found from the stream table,
  // which only gives the period to within one bit over the run.
  function real bit_period();
    int  last = tc.frames.size() - 1;
    real stride;
    real rough;
    if (last < 1 || tc.stream_count.size() != 1 || tc.stream_count[0] == 0) return 0.0;
    stride = real'(tc.frames[last].start - tc.frames[0].start) / real'(last);
    rough  = real'(tc.samples - tc.stream_start[0]) / real'(tc.stream_count[0]);
    return stride / $floor(stride / rough + 0.5);
  endfunction

  // First stream bit whose centre is sent at or after a sample
  function longint bit_sent_at(longint sample, real period);
    return tc.stream_offset[0] + longint'($ceil(real'(sample - tc.stream_start[0]) / period));
  endfunction

  // The first flagged bit must be sent no later than the bound, so every unflagged beat delivered
  // before the first flag must hold only bits sent before it. Flags are per beat in raw mode, so
  // this needs the strict raw check to have placed those beats.
  function void check_first_flag(int i, longint flag);
    longint limit;
    longint next = -1;
    int late = 0;
    int unplaced = 0;
    real period = bit_period();
    if (!raw_strict || rb_at.size() == 0 || period <= 0.0) begin
      tb_error($sformatf(
               "%s: no placed raw beats, so the first flagged bit cannot be checked", detect_name[i]
               ));
      return;
    end
    limit = bit_sent_at(detect_at[i] + detect_flag[i], period);
    foreach (rb_at[b]) begin
      if (rb_at[b] < detect_at[i] || rb_flagged[b]) continue;
      if (flag >= 0 && rb_at[b] >= flag) break;
      if (rb_pos[b] < 0) unplaced++;
      else begin
        next = rb_pos[b] + longint'(BITS_PER_BEAT);
        if (next > limit) late++;
      end
    end
    $display("%s: first flagged bit at or before stream bit %0d, %0d bits from the bound (bit %0d)",
             detect_name[i], (next < 0) ? bit_sent_at(detect_at[i], period) : next,
             ((next < 0) ? bit_sent_at(detect_at[i], period) : next) - limit, limit);
    if (flag < 0)
      tb_error($sformatf("%s: no flagged beat delivered after the loss", detect_name[i]));
    if (late > 0)
      tb_error($sformatf(
               "%s: %0d unflagged beats hold bits sent after the flag bound (bit %0d)",
               detect_name[i],
               late,
               limit
               ));
    if (unplaced > 0)
      tb_error($sformatf(
               "%s: %0d unflagged beats before the first flag could not be placed",
               detect_name[i],
               unplaced
               ));
  endfunction

  function string delay_text(longint seen, longint at, longint bound);
    if (seen < 0) return "not seen";
    return $sformatf(
        "after %.1f us (bound %.1f us)", real'(seen - at) / 360.0, real'(bound) / 360.0
    );
  endfunction

  // VERDICTS
  function void final_checks(bgm_status_poll poll, bgm_scoreboard sb);
    foreach (poll.at[n]) begin
      if (poll.status[n][STATUS_TIM_LOCK]) begin
        $display("timing lock first seen at sample %0d", poll.at[n]);
        break;
      end
    end
    foreach (pk_at[i])
    if (!pk_flagged[i] && pk_match[i] >= 0 && pk_errs[i] > 0)
      $display(
          "good packet at %0d matches frame %0d with %0d bit errors",
          pk_at[i],
          pk_match[i],
          pk_errs[i]
      );
    foreach (pk_at[i])
    if (pk_flagged[i] && pk_match[i] >= 0)
      $display(
          "flagged packet at %0d matches frame %0d with %0d bit errors",
          pk_at[i],
          pk_match[i],
          pk_errs[i]
      );
    if (raw_strict) check_raw();
    foreach (must_flag[i]) begin
      int good = good_match(must_flag[i]);
      if (good >= 0)
        tb_error($sformatf(
                 "frame %0d has a marker bit or payload bit in a fault but came out good at %0d",
                 must_flag[i],
                 pk_at[good]
                 ));
      else if (flagged_match(must_flag[i]) >= 0)
        $display("frame %0d flagged at %0d", must_flag[i], pk_at[flagged_match(must_flag[i])]);
      else $display("frame %0d not identified at the port", must_flag[i]);
    end
    foreach (must_good[i]) begin
      if (good_match(must_good[i]) < 0)
        tb_error($sformatf(
                 "frame %0d over a shallow fade did not come out good%s",
                 must_good[i],
                 (flagged_match(
                     must_good[i]
                 ) >= 0) ? " (flagged)" : ""
                 ));
    end
    if (skip_from >= 0) check_no_skip();
    foreach (back_from[i]) check_recover(i, poll, sb);
    foreach (detect_name[i]) check_detect(i, poll);
  endfunction
endclass
