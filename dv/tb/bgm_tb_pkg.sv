// Classes of the top-level testbench: case files, drivers, monitors and scoreboard.
package bgm_tb_pkg;
  import bgm_pkg::*;

  // Class members are read through handles, which the unused-signal check does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */
  // Sleeps are computed at run time and are always longer than a few clocks.
  /* verilator lint_off ZERODLY */

  localparam int MAX_ERRORS = 10;
  localparam longint CLOCK_PS = 2778;  // bench time unit is 1 ps
  localparam real EST_TOLERANCE_HZ = 500.0;
  localparam real NCO_TOLERANCE_HZ = 1000.0;  // plus a share of the bit rate for loop noise
  localparam real NCO_TOLERANCE_RATE = 0.002;
  localparam int MATCH_WINDOW = 64;  // frames searched ahead when matching a received frame

  // REPORTING
  int error_count = 0;

  function automatic void tb_error(string msg);
    error_count++;
    $display("ERROR: %s", msg);
    if (error_count >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic string state_name(logic [31:0] status);
    bgm_state_e state = bgm_state_e'(status[STATUS_STATE_LSB+:3]);
    return state.name();
  endfunction

  // CASE FILES
  class bgm_frame;
    longint       start;
    longint       stop;
    int           bits;
    bit           complete;
    byte unsigned payload  [];

    function bit hard_bit(int k);
      return payload[k/8][7-(k%8)];
    endfunction
  endclass

  class bgm_action;
    longint at;
    string  kind;
    int     arg0;
    int     arg1;
  endclass

  class bgm_check;
    string  key;
    longint arg0;
    longint arg1;
    longint arg2;
  endclass

  class bgm_case;
    string     dir;
    longint    samples;
    int        ready;
    int        seed;
    int        drain;
    int        poll;
    longint    onset        = -1;
    bgm_frame  frames  [$];
    bgm_action writes  [$];
    bgm_action actions [$];
    bgm_check  checks  [$];

    function int open_file(string name, string mode);
      int fd = $fopen({dir, "/", name}, mode);
      if (fd == 0) $fatal(1, "cannot open %s/%s", dir, name);
      return fd;
    endfunction

    function void load(string folder);
      int fd;
      int pd;
      string key;
      longint at;
      int a;
      int b;
      int c;
      int d;
      dir = folder;

      // Bench settings
      fd  = open_file("bench.txt", "r");
      while ($fscanf(
          fd, "%s %d", key, at
      ) == 2) begin
        case (key)
          "samples": samples = at;
          "ready":   ready = int'(at);
          "seed":    seed = int'(at);
          "drain":   drain = int'(at);
          "poll":    poll = int'(at);
          default:   $fatal(1, "bench.txt: unknown key %s", key);
        endcase
      end
      $fclose(fd);

      // Frames and payload
      fd = open_file("frames.txt", "r");
      pd = open_file("payload.bin", "rb");
      while ($fscanf(
          fd, "%d %d %d %d %d", a, at, c, b, d
      ) == 5) begin
        bgm_frame f = new;
        if (a != frames.size()) $fatal(1, "frames.txt: frame %0d out of order", a);
        f.start = at;
        f.stop = longint'(c);
        f.bits = b;
        f.complete = d != 0;
        f.payload = new[b / 8];
        foreach (f.payload[i]) f.payload[i] = 8'($fgetc(pd));
        frames.push_back(f);
      end
      $fclose(fd);
      $fclose(pd);

      // Startup writes
      fd = open_file("writes.txt", "r");
      while ($fscanf(
          fd, "%h %h", a, b
      ) == 2) begin
        bgm_action w = new;
        w.kind = "apb";
        w.arg0 = a;
        w.arg1 = b;
        writes.push_back(w);
      end
      $fclose(fd);

      // Timed actions
      fd = open_file("actions.txt", "r");
      while ($fscanf(
          fd, "%d %s", at, key
      ) == 2) begin
        bgm_action act = new;
        act.at   = at;
        act.kind = key;
        case (key)
          "apb", "refused": void'($fscanf(fd, "%h %h", act.arg0, act.arg1));
          "ready", "stall", "hw_reset": void'($fscanf(fd, "%d", act.arg0));
          "soft_reset", "disable": ;
          default: $fatal(1, "actions.txt: unknown action %s", key);
        endcase
        actions.push_back(act);
      end
      $fclose(fd);

      // Events, of which the bench needs the onset
      fd = open_file("events.txt", "r");
      while ($fscanf(
          fd, "%d %s", at, key
      ) == 2) begin
        if (key == "onset") onset = at;
        else void'($fscanf(fd, "%d", a));
      end
      $fclose(fd);

      // Checks
      fd = open_file("expect.txt", "r");
      while ($fscanf(
          fd, "%s", key
      ) == 1) begin
        bgm_check chk = new;
        chk.key = key;
        case (key)
          "counter": void'($fscanf(fd, "%h %d %d", chk.arg0, chk.arg1, chk.arg2));
          "relock", "good_after": void'($fscanf(fd, "%d %d", chk.arg0, chk.arg1));
          "status_final": void'($fscanf(fd, "%h %h", chk.arg0, chk.arg1));
          "carrier", "recovery", "no_state":
          void'($fscanf(fd, "%d %d %d", chk.arg0, chk.arg1, chk.arg2));
          default: void'($fscanf(fd, "%d", chk.arg0));
        endcase
        checks.push_back(chk);
      end
      $fclose(fd);

      $display("case %s: %0d samples, %0d frames, %0d writes, %0d actions, %0d checks", dir,
               samples, frames.size(), writes.size(), actions.size(), checks.size());
    endfunction

    function bit has_check(string key, output bgm_check found);
      foreach (checks[i]) begin
        if (checks[i].key == key) begin
          found = checks[i];
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // APB DRIVER
  class bgm_apb_driver;
    virtual bgm_tb_if vif;
    semaphore         lock;

    function new(virtual bgm_tb_if apb_vif);
      vif  = apb_vif;
      lock = new(1);
    endfunction

    task idle();
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= 1'b0;
      vif.cb.paddr <= '0;
      vif.cb.pwdata <= '0;
      vif.cb.pstrb <= '0;
      vif.cb.pprot <= '0;
    endtask

    // One transfer. With release_reset the setup phase goes out on the clock edge that also
    // releases i_rst_n, so the DUT sees it in its first cycle out of reset. With back_to_back it
    // goes out on the edge that ends the previous access, so it falls in the cycle right after it.
    task transfer(bit write, logic [APB_AW-1:0] addr, logic [APB_DW-1:0] wdata,
                  output logic [APB_DW-1:0] rdata, output bit err, input bit release_reset = 0,
                  input bit back_to_back = 0);
      int waits = 0;
      if (!release_reset && !back_to_back) @(vif.cb);
      if (release_reset) vif.rst_n <= 1'b1;
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= write;
      vif.cb.paddr <= addr;
      vif.cb.pwdata <= wdata;
      vif.cb.pstrb <= 4'hF;
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      do begin
        @(vif.cb);
        waits++;
        if (waits > 16) $fatal(1, "APB transfer to %03h got no PREADY", addr);
      end while (!vif.cb.pready);
      rdata = vif.cb.prdata;
      err   = vif.cb.pslverr;
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
    endtask

    task write(logic [APB_AW-1:0] addr, logic [APB_DW-1:0] data);
      logic [APB_DW-1:0] rdata;
      bit err;
      lock.get();
      transfer(1, addr, data, rdata, err);
      lock.put();
      if (err) tb_error($sformatf("APB write %03h = %08h answered PSLVERR", addr, data));
    endtask

    task read(logic [APB_AW-1:0] addr, output logic [APB_DW-1:0] data);
      bit err;
      lock.get();
      transfer(0, addr, '0, data, err);
      lock.put();
      if (err) tb_error($sformatf("APB read %03h answered PSLVERR", addr));
    endtask

    task write_refused(logic [APB_AW-1:0] addr, logic [APB_DW-1:0] data);
      logic [APB_DW-1:0] rdata;
      bit err;
      lock.get();
      transfer(1, addr, data, rdata, err);
      lock.put();
      if (!err) tb_error($sformatf("APB write %03h = %08h was not refused with PSLVERR", addr, data));
      else $display("APB write %03h = %08h refused with PSLVERR", addr, data);
    endtask
  endclass

  // SAMPLE DRIVER
  class bgm_smp_driver;
    virtual bgm_tb_if vif;
    longint           index;
    longint           total;
    int               fd;

    function new(virtual bgm_tb_if tb_vif);
      vif   = tb_vif;
      index = 0;
    endfunction

    function void open(bgm_case tc);
      fd = tc.open_file("stim.bin", "rb");
      total = tc.samples;
    endfunction

    task idle();
      vif.cb.smp_valid <= 1'b0;
      vif.cb.smp_i <= '0;
      vif.cb.smp_q <= '0;
      vif.cb.smp_ovr <= 1'b0;
    endtask

    // Called once per clock edge; returns 0 once the stimulus is used up
    task step(output bit more);
      logic [31:0] word;  // ovr at 24, I at 23:12, Q at 11:0
      more = index < total;
      if (!more) begin
        if (index == total) begin
          idle();
          $fclose(fd);
          index++;
        end
        return;
      end
      if ($fread(word, fd) != 4) $fatal(1, "stim.bin ends at sample %0d", index);
      vif.cb.smp_valid <= 1'b1;
      vif.cb.smp_i <= word[23:12];
      vif.cb.smp_q <= word[11:0];
      vif.cb.smp_ovr <= word[24];
      index++;
    endtask
  endclass

  // AXI4-STREAM SINK AND MONITOR
  class bgm_rx_frame;
    logic   [AXIS_DW-1:0] beats[$];
    logic   [AXIS_UW-1:0] user;
    longint               at;

    function bit flagged();
      return |user[USER_FAULT_W-1:0];
    endfunction

    function int bits();
      return beats.size() * BITS_PER_BEAT;
    endfunction

    function bit hard_bit(int k);
      return beats[k/BITS_PER_BEAT][SOFT_W*(k%BITS_PER_BEAT)+SOFT_W-1];
    endfunction
  endclass

  typedef class bgm_scoreboard;

  class bgm_axis_sink;
    virtual bgm_tb_if vif;
    bgm_scoreboard    sb;
    bgm_smp_driver    clock;
    int               ready_percent;
    longint           stall_left;
    bit               ready_now;
    bgm_rx_frame      open_frame;
    longint           beats;

    function new(virtual bgm_tb_if axis_vif, bgm_scoreboard board, bgm_smp_driver timebase,
                 int percent);
      vif = axis_vif;
      sb = board;
      clock = timebase;
      ready_percent = percent;
      stall_left = 0;
      ready_now = 0;
      beats = 0;
    endfunction

    // A hardware reset drops the pending beat, so the partial frame is thrown away.
    function void drop_open();
      if (open_frame != null) sb.cut_by_reset(open_frame);
      open_frame = null;
    endfunction

    // Called once per clock edge
    task step();
      if (ready_now && vif.cb.tvalid === 1'b1) begin
        if (open_frame == null) open_frame = new;
        open_frame.beats.push_back(vif.cb.tdata);
        beats++;
        if (!vif.cb.tlast && vif.cb.tuser != '0)
          tb_error($sformatf("TUSER %04h on a beat that is not last", vif.cb.tuser));
        if (vif.cb.tlast) begin
          open_frame.user = vif.cb.tuser;
          open_frame.at   = clock.index;
          sb.received(open_frame);
          open_frame = null;
        end
      end
      if (stall_left > 0) begin
        stall_left--;
        ready_now = 0;
      end else begin
        ready_now = ($urandom % 100) < ready_percent;
      end
      vif.cb.tready <= ready_now;
    endtask
  endclass

  // STATUS POLLER
  class bgm_status_poll;
    longint at[$];
    logic [31:0] status[$];
    longint est_at = -1;  // first PULLIN, with the estimate that led to it and the NCO word
    logic [31:0] est_freq;
    logic [31:0] pull_freq;
    longint nco_at = -1;  // first TRACK, with the NCO frequency word
    logic [31:0] nco_freq;

    function void add(longint sample, logic [31:0] value);
      at.push_back(sample);
      status.push_back(value);
    endfunction

    function bgm_state_e state(int n);
      return bgm_state_e'(status[n][STATUS_STATE_LSB+:3]);
    endfunction

    function longint first_track();
      foreach (at[n]) if (state(n) == ST_TRACK) return at[n];
      return -1;
    endfunction

    function bit all_locks(int n);
      return state(n) == ST_TRACK && status[n][STATUS_CAR_LOCK] && status[n][STATUS_TIM_LOCK] &&
          status[n][STATUS_FRAME_LOCK];
    endfunction

    // First poll at or after a sample from which every later poll shows TRACK with all locks
    function longint steady_lock_from(longint from);
      longint found = -1;
      foreach (at[n]) begin
        if (at[n] < from) continue;
        if (!all_locks(n)) found = -1;
        else if (found < 0) found = at[n];
      end
      return found;
    endfunction

    function int last_before(longint upto);
      int found = -1;
      foreach (at[n]) if (at[n] < upto) found = n;
      return found;
    endfunction

    function bit locked_between(longint from, longint upto);
      foreach (at[n]) begin
        if (at[n] >= from && at[n] <= upto && state(n) == ST_TRACK && status[n][STATUS_FRAME_LOCK])
          return 1;
      end
      return 0;
    endfunction
  endclass

  // SCOREBOARD
  class bgm_scoreboard;
    bgm_case tc;
    int      expected;  // index of the next transmitted frame
    bit      gap_allowed;  // a flagged frame or reset since the last good frame
    bit      seen_any;
    int      good;
    int      flagged;
    int      aborted;
    int      cut;
    int      good_since_reset;
    int      flagged_since_reset;
    longint  bits_checked;
    longint  bit_errors;
    int      first_index;
    int      matched_good[int];
    bit      exact;
    bit      align_onset;  // bits from the onset on must all arrive (replay in use)
    logic    [AXIS_UW-1:0] user_seen = '0;  // OR of the status of every frame

    function new(bgm_case test_case);
      bgm_check chk;
      tc = test_case;
      exact = tc.has_check("exact_bits", chk) ? chk.arg0 != 0 : 1;
      align_onset = tc.has_check("align_onset", chk) ? chk.arg0 != 0 : 0;
      expected = 0;
      foreach (tc.frames[i]) begin
        if (tc.onset >= 0 && tc.frames[i].start < tc.onset) expected = i + 1;
      end
      first_index = -1;
      gap_allowed = 0;
    endfunction

    function int distance(bgm_rx_frame rx, bgm_frame tx);
      int n = 0;
      for (int k = 0; k < tx.bits; k++) n += int'(rx.hard_bit(k) != tx.hard_bit(k));
      return n;
    endfunction

    // Best transmitted frame for a received one: the expected frame when it is close, else the
    // nearest of a few frames back and MATCH_WINDOW ahead
    function int match(bgm_rx_frame rx, output int errs);
      int best = -1;
      int lo = (expected > 8) ? expected - 8 : 0;
      int hi = expected + MATCH_WINDOW;
      if (expected < tc.frames.size() && tc.frames[expected].bits == rx.bits()) begin
        errs = distance(rx, tc.frames[expected]);
        if (errs <= tc.frames[expected].bits / 20) return expected;
      end
      errs = 1 << 30;
      if (hi > tc.frames.size()) hi = tc.frames.size();
      for (int j = lo; j < hi; j++) begin
        int d;
        if (tc.frames[j].bits != rx.bits()) continue;
        d = distance(rx, tc.frames[j]);
        if (d < errs) begin
          errs = d;
          best = j;
        end
        if (d == 0) break;
      end
      if (best >= 0 && errs > tc.frames[best].bits / 5) best = -1;
      return best;
    endfunction

    function void cut_by_reset(bgm_rx_frame rx);
      cut++;
      gap_allowed = 1;
      $display("[%0d] partial frame of %0d beats dropped by hardware reset", rx.at,
               rx.beats.size());
    endfunction

    function void hw_reset();
      good_since_reset = 0;
      flagged_since_reset = 0;
      gap_allowed = 1;
    endfunction

    function void received(bgm_rx_frame rx);
      int errs;
      int j;
      user_seen |= rx.user;
      if (rx.flagged()) begin
        flagged++;
        flagged_since_reset++;
        if (rx.user[USER_ABORT]) aborted++;
        gap_allowed = 1;
        j = match(rx, errs);
        if (j >= 0 && j >= expected) begin
          if (!seen_any) first_index = j;
          expected = j + 1;
          if (!exact) begin
            bits_checked += longint'(tc.frames[j].bits);
            bit_errors += longint'(errs);
          end
        end
        $display("[%0d] flagged frame, %0d beats, status %04h, matches %0d", rx.at,
                 rx.beats.size(), rx.user, j);
        seen_any = 1;
        return;
      end

      good++;
      good_since_reset++;
      j = match(rx, errs);
      if (j < 0) begin
        tb_error($sformatf(
                 "[%0d] good frame of %0d beats matches no transmitted frame near %0d (expected frame %0d)",
                 rx.at,
                 rx.beats.size(),
                 expected,
                 expected
                 ));
        seen_any = 1;
        return;
      end
      if (!seen_any) begin
        first_index = j;
        if (!align_onset) expected = j;
      end
      seen_any = 1;
      if (exact && errs != 0)
        tb_error($sformatf("[%0d] good frame matches frame %0d with %0d bit errors", rx.at, j, errs
                 ));
      if (j < expected)
        tb_error($sformatf(
                 "[%0d] good frame repeats transmitted frame %0d (expected %0d)", rx.at, j, expected
                 ));
      for (int k = expected; k < j; k++) begin
        if (tc.frames[k].complete && !gap_allowed)
          tb_error(
              $sformatf(
              "[%0d] frame %0d lost without a flagged frame (next good frame is %0d)", rx.at, k, j
              ));
      end
      matched_good[j] = 1;
      bits_checked += longint'(tc.frames[j].bits);
      bit_errors += longint'(errs);
      expected = j + 1;
      gap_allowed = 0;
    endfunction

    function void report();
      $display(
          "scoreboard: %0d good, %0d flagged (%0d aborted), %0d cut by reset, %0d bits checked, %0d errors",
          good, flagged, aborted, cut, bits_checked, bit_errors);
      if (bits_checked > 0)
        $display(
            "scoreboard: BER %e over %0d bits",
            real'(bit_errors) / real'(bits_checked),
            bits_checked
        );
    endfunction
  endclass

  // ENVIRONMENT
  class bgm_env;
    bgm_case                 tc;
    bgm_apb_driver           apb;
    bgm_smp_driver           smp;
    bgm_axis_sink            sink;
    bgm_scoreboard           sb;
    bgm_status_poll          poll;
    virtual bgm_tb_if        apb_vif;
    logic             [31:0] irq_seen;
    bit                      streaming;
    bit                      finished;
    bit                      irq_enabled;  // IRQ_ENABLE written since the last hardware reset

    function new(string dir, virtual bgm_tb_if tb_vif);
      tc = new;
      tc.load(dir);
      apb_vif = tb_vif;
      apb = new(tb_vif);
      smp = new(tb_vif);
      sb = new(tc);
      sink = new(tb_vif, sb, smp, tc.ready);
      poll = new;
      irq_seen = '0;
      void'($urandom(tc.seed));
    endfunction

    // Reset, then read ID in the first cycle after reset and check it
    task hw_reset(int cycles);
      logic [31:0] id;
      bit err;
      apb.lock.get();
      irq_enabled = 0;
      @(apb_vif.cb);
      apb_vif.rst_n <= 1'b0;
      apb.idle();
      sink.drop_open();
      sb.hw_reset();
      repeat (cycles) @(apb_vif.cb);
      apb.transfer(0, REG_ID, '0, id, err, 1);
      apb.lock.put();
      if (id !== BLOCK_ID || err)
        tb_error($sformatf("ID read in the first cycle after reset gave %08h", id));
    endtask

    task program_startup();
      foreach (tc.writes[i]) begin
        apb.write(12'(tc.writes[i].arg0), tc.writes[i].arg1);
        if (12'(tc.writes[i].arg0) == REG_IRQ_ENABLE)
          irq_enabled = tc.writes[i].arg1[NUM_IRQ-1:0] == '1;
      end
    endtask

    task soft_reset();
      logic [31:0] status;
      logic [31:0] id;
      int polls = 0;
      apb.write(REG_CTRL, (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_SOFT_RESET));
      do begin
        apb.read(REG_STATUS, status);
        polls++;
      end while (status[STATUS_BUSY] && polls < 100000);
      if (status[STATUS_BUSY]) tb_error("STATUS.BUSY stayed set after soft reset");
      apb.read(REG_ID, id);
      if (id !== BLOCK_ID) tb_error($sformatf("ID read right after soft reset gave %08h", id));
    endtask

    // Clear ENABLE and read CTRL back in the cycle right after the write, then wait for the close
    task disable_close();
      logic [31:0] ctrl;
      logic [31:0] status;
      logic [31:0] id;
      bit write_err;
      bit read_err;
      int polls = 0;
      apb.lock.get();
      apb.transfer(1, REG_CTRL, '0, ctrl, write_err);
      apb.transfer(0, REG_CTRL, '0, ctrl, read_err, 0, 1);
      apb.lock.put();
      if (write_err || read_err) tb_error("CTRL write or read around the disable answered PSLVERR");
      if (ctrl[CTRL_ENABLE] || !ctrl[CTRL_SOFT_RESET])
        tb_error($sformatf("CTRL read right after the disable gave %08h", ctrl));
      do begin
        apb.read(REG_STATUS, status);
        polls++;
      end while (status[STATUS_BUSY] && polls < 100000);
      if (status[STATUS_BUSY]) tb_error("STATUS.BUSY stayed set after the disable");
      if (status[STATUS_STATE_LSB+:3] != ST_IDLE)
        tb_error($sformatf("controller in %s after the disable closed", state_name(status)));
      apb.read(REG_ID, id);
      if (id !== BLOCK_ID) tb_error($sformatf("ID read right after the disable gave %08h", id));
    endtask

    // Sleep until the sample driver reaches a sample, without waking every clock
    task wait_sample(longint at);
      while (smp.index < at) begin
        if (at - smp.index > 4) #((at - smp.index - 2) * CLOCK_PS);
        else @(apb_vif.cb);
      end
    endtask

    task run_actions();
      foreach (tc.actions[i]) begin
        bgm_action act = tc.actions[i];
        wait_sample(act.at);
        $display("[%0d] action %s %0h %0h", smp.index, act.kind, act.arg0, act.arg1);
        case (act.kind)
          "apb":        apb.write(12'(act.arg0), act.arg1);
          "refused":    apb.write_refused(12'(act.arg0), act.arg1);
          "disable":    disable_close();
          "ready":      sink.ready_percent = act.arg0;
          "stall":      sink.stall_left = longint'(act.arg0);
          "soft_reset": soft_reset();
          "hw_reset": begin
            hw_reset(act.arg0);
            program_startup();
          end
          default:      ;
        endcase
      end
    endtask

    task run_poll();
      logic [31:0] status;
      logic [31:0] irq;
      forever begin
        #(longint'(tc.poll) * CLOCK_PS);
        if (finished) break;
        apb.read(REG_STATUS, status);
        if (poll.status.size() == 0 || {poll.status[$][6], poll.status[$][3:0]} != {status[6], status[3:0]})
          $display(
              "[%0d] STATUS %s presence %0d carrier %0d timing %0d frame %0d",
              smp.index,
              state_name(
                  status
              ),
              status[STATUS_PRESENCE],
              status[STATUS_CAR_LOCK],
              status[STATUS_TIM_LOCK],
              status[STATUS_FRAME_LOCK]
          );
        poll.add(smp.index, status);
        if (poll.est_at < 0 && status[STATUS_STATE_LSB+:3] == ST_PULLIN) begin
          poll.est_at = smp.index;
          apb.read(REG_EST_FREQ, poll.est_freq);
          apb.read(REG_FREQ, poll.pull_freq);
        end
        if (poll.nco_at < 0 && status[STATUS_STATE_LSB+:3] == ST_TRACK) begin
          poll.nco_at = smp.index;
          apb.read(REG_FREQ, poll.nco_freq);
        end
        apb.read(REG_IRQ_STATUS, irq);
        irq_seen |= irq;

        // Status bits are never cleared here and every bit is enabled, so o_irq must be high
        if (irq != 0 && irq_enabled) begin
          repeat (2) @(apb_vif.cb);
          if (irq_enabled && apb_vif.rst_n && !apb_vif.cb.irq)
            tb_error($sformatf(
                     "[%0d] o_irq low with IRQ_STATUS %08h and every bit enabled", smp.index, irq));
        end
      end
    endtask

    // Frequency read back at a sample against the channel's offset and ramp at that time
    function void check_frequency(string what, longint at, real seen_hz, bgm_check chk,
                                  real tolerance);
      real expected;
      if (at < 0) return;
      expected = (real'(chk.arg0) + real'(chk.arg1) * real'(at) / 360.0e6) / 1000.0;
      $display("%s at sample %0d: %.1f Hz, channel %.1f Hz", what, at, seen_hz, expected);
      if (seen_hz - expected > tolerance || expected - seen_hz > tolerance)
        tb_error($sformatf(
                 "%s %.1f Hz, channel offset %.1f Hz at sample %0d", what, seen_hz, expected, at));
    endfunction

    task final_checks();
      bgm_check chk;
      logic [31:0] value;
      longint lock_at = poll.first_track();
      if (lock_at >= 0) $display("first TRACK seen at sample %0d (onset %0d)", lock_at, tc.onset);
      else $display("TRACK never seen");
      sb.report();

      foreach (tc.checks[i]) begin
        chk = tc.checks[i];
        case (chk.key)
          "exact_bits", "align_onset": ;
          "first_frame": begin
            if (longint'(sb.first_index) != chk.arg0)
              tb_error($sformatf(
                       "first delivered frame is %0d, expected %0d (first frame after onset)",
                       sb.first_index,
                       chk.arg0
                       ));
          end
          "first_good": begin
            if (!sb.matched_good.exists(int'(chk.arg0)))
              tb_error($sformatf("first frame after the onset (%0d) was not delivered good", chk.arg0));
          end
          "lock_by": begin
            if (lock_at < 0 || lock_at > chk.arg0)
              tb_error($sformatf("TRACK at sample %0d, required by %0d", lock_at, chk.arg0));
          end
          "no_lock": begin
            if (lock_at >= 0 || irq_seen[IRQ_LOCK])
              tb_error($sformatf(
                       "lock declared on noise (TRACK at %0d, IRQ_STATUS %08h)", lock_at, irq_seen
                       ));
          end
          "good_after": begin
            int count = 0;
            foreach (sb.matched_good[j]) if (tc.frames[j].start >= chk.arg0) count++;
            if (longint'(count) < chk.arg1)
              tb_error($sformatf(
                       "%0d good frames sent after sample %0d, expected at least %0d",
                       count,
                       chk.arg0,
                       chk.arg1
                       ));
          end
          "min_good_frames": begin
            if (longint'(sb.good) < chk.arg0)
              tb_error($sformatf("%0d good frames, expected at least %0d", sb.good, chk.arg0));
          end
          "abort": begin
            if (sb.aborted == 0) tb_error("no frame was closed with ABORT");
          end
          "flagged": begin
            if (sb.matched_good.exists(int'(chk.arg0)))
              tb_error($sformatf("frame %0d spans a fault but was delivered as good", chk.arg0));
          end
          "relock": begin
            if (!poll.locked_between(chk.arg0, chk.arg1))
              tb_error($sformatf(
                       "no TRACK with frame lock between samples %0d and %0d", chk.arg0, chk.arg1));
          end
          "counter": begin
            apb.read(12'(chk.arg0), value);
            if (longint'(value) < chk.arg1 || longint'(value) > chk.arg2)
              tb_error(
                  $sformatf(
                  "counter %03h = %0d, expected %0d to %0d", chk.arg0, value, chk.arg1, chk.arg2));
          end
          "carrier": begin
            check_frequency("estimate", poll.est_at, real'($signed(poll.est_freq
                            )) * 300.0e3 / 2.0 ** 31, chk, EST_TOLERANCE_HZ);
            if (poll.est_at >= 0)
              $display(
                  "NCO at PULLIN: %.1f Hz",
                  real'($signed(
                      poll.pull_freq
                  )) * 4.0 * real'(chk.arg2) / 2.0 ** 32
              );
            check_frequency("NCO in TRACK", poll.nco_at, real'($signed(poll.nco_freq
                            )) * 4.0 * real'(chk.arg2) / 2.0 ** 32, chk,
                            NCO_TOLERANCE_HZ + NCO_TOLERANCE_RATE * real'(chk.arg2));
          end
          "recovery": begin
            int prior = poll.last_before(chk.arg0);
            longint back = poll.steady_lock_from(chk.arg1);
            if (prior < 0 || !poll.all_locks(prior))
              tb_error($sformatf("no TRACK with all locks before the fault at sample %0d", chk.arg0));
            if (back < 0) tb_error($sformatf("locks and frame sync never returned after sample %0d",
                                             chk.arg1));
            else begin
              $display("recovery: locks and frame sync back at sample %0d, %0d samples after %0d", back,
                       back - chk.arg1, chk.arg1);
              if (back > chk.arg2)
                tb_error($sformatf("locks and frame sync back at sample %0d, required by %0d", back,
                                   chk.arg2));
            end
          end
          "no_state": begin
            foreach (poll.at[n]) begin
              if (poll.at[n] >= chk.arg1 && poll.at[n] <= chk.arg2 &&
                  poll.state(n) == bgm_state_e'(chk.arg0[2:0])) begin
                tb_error($sformatf("STATUS shows %s at sample %0d, not allowed from %0d to %0d",
                                   state_name(poll.status[n]), poll.at[n], chk.arg1, chk.arg2));
                break;
              end
            end
          end
          "status_final": begin
            apb.read(REG_STATUS, value);
            if ((value & chk.arg0[31:0]) != chk.arg1[31:0])
              tb_error($sformatf("STATUS at the end is %08h, expected %08h under mask %08h", value,
                                 chk.arg1, chk.arg0));
          end
          "user_seen": begin
            if (!sb.user_seen[chk.arg0[3:0]])
              tb_error($sformatf("no frame ended with TUSER bit %0d set", chk.arg0));
          end
          "irq_seen": begin
            if (!irq_seen[chk.arg0[4:0]])
              tb_error($sformatf("IRQ_STATUS bit %0d was never seen set", chk.arg0));
          end
          "max_ber_ppm": begin
            if (sb.bits_checked == 0 || sb.bit_errors * 1000000 > chk.arg0 * sb.bits_checked)
              tb_error($sformatf(
                       "BER %0d errors in %0d bits, limit %0d ppm",
                       sb.bit_errors,
                       sb.bits_checked,
                       chk.arg0
                       ));
          end
          default: tb_error($sformatf("unknown check %s", chk.key));
        endcase
      end

      // Counters, then against what came out of the port
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        apb.read(REG_CNT_SLIP + 12'(4 * n), value);
        $display("counter %03h = %0d", REG_CNT_SLIP + 12'(4 * n), value);
      end
      apb.read(REG_CNT_FRAME_GOOD, value);
      if (value != sb.good_since_reset)
        tb_error(
            $sformatf(
            "CNT_FRAME_GOOD = %0d, %0d good frames seen at the port", value, sb.good_since_reset));
      apb.read(REG_CNT_FRAME_FLAGGED, value);
      if (value != sb.flagged_since_reset)
        tb_error($sformatf(
                 "CNT_FRAME_FLAGGED = %0d, %0d flagged frames seen at the port",
                 value,
                 sb.flagged_since_reset
                 ));
    endtask

    task run();
      bit more;
      longint drain_left = longint'(tc.drain);
      apb.idle();
      smp.idle();
      apb_vif.cb.tready <= 1'b0;

      // The sink runs on its own until streaming starts, then in the main loop
      fork
        forever begin
          @(apb_vif.cb);
          if (streaming) break;
          sink.step();
        end
      join_none
      hw_reset(8);
      program_startup();
      smp.open(tc);
      streaming = 1;
      fork
        run_poll();
        run_actions();
      join_none

      // One wake-up per clock drives the samples and serves the sink
      do begin
        @(apb_vif.cb);
        sink.step();
        smp.step(more);
        if (!more) drain_left--;
      end while (drain_left > 0);
      apb_vif.cb.tready <= 1'b0;
      finished = 1;
      final_checks();
      if (error_count > 0) $fatal(1, "%0d errors", error_count);
    endtask
  endclass

  /* verilator lint_on ZERODLY */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
endpackage
