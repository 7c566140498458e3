// Classes of the top-level testbench: case files, drivers, monitors and scoreboard.
package bgm_tb_pkg;
  import bgm_pkg::*;
  import bgm_regs_pkg::WORD_ADDR;
  import bgm_regs_pkg::WORD_MASK;
  import bgm_regs_pkg::WORD_RESET;
  import bgm_regs_pkg::C0_RESET;
  import bgm_regs_pkg::NUM_WORDS;
  import bgm_regs_pkg::W_C0_ADDR;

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
  localparam int SEQ_BITS = 32;  // frame number and its CRC at the head of every payload
  localparam int MATCH_AHEAD = 64;  // frames tried after the expected one for an unread number
  localparam int MATCH_BACK = 4;  // and before it
  localparam logic [31:0] SEQ_WHITEN = 32'h5A3C_96E1;
  localparam logic [15:0] SEQ_POLY = 16'h1021;
  localparam longint COMMIT_LIMIT = 1_080_000;  // 3 ms

  // Frame skip report. The register package may not name it yet, so the bench holds its own copy.
  localparam int USER_SKIP_BIT = 12;
  localparam logic [AXIS_UW-1:0] USER_FLAGS = 16'h11FF;  // bits 8:0 and SKIP mark a flagged frame
  localparam logic [APB_AW-1:0] CNT_FRAME_SKIP_ADDR = 12'h0A8;
  localparam int IRQ_FRAME_SKIP_BIT = 14;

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
    int           limit;  // most wrong bits the channel explains in a good copy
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
    int     arg2;
  endclass

  class bgm_event;
    longint at;
    string  kind;
    longint arg;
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
    int        lock_poll    = 0;  // STATUS read interval of the lock-bit check, 0 for none
    longint    onset        = -1;
    bit        random_mode  = 0;
    bit        raw          = 0;
    longint    quiet        = -1;  // sample from which the bench stops drawing backpressure
    int        window       = MATCH_WINDOW;
    longint    rate         = 0;  // bit rate and decimation before any reconfiguration
    int        dlog2        = 0;
    bgm_frame  frames  [$];
    bgm_action writes  [$];
    bgm_action actions [$];
    bgm_check  checks  [$];
    bgm_event  events  [$];
    longint    stream_offset[$];  // first stream bit of each transmitted segment
    longint    stream_start [$];  // sample of its first bit
    longint    stream_count [$];  // bits it sends
    bit        stream_bits  [];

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
      int e;
      dir = folder;

      // Bench settings
      fd  = open_file("bench.txt", "r");
      while ($fscanf(
          fd, "%s %d", key, at
      ) == 2) begin
        case (key)
          "samples":   samples = at;
          "ready":     ready = int'(at);
          "seed":      seed = int'(at);
          "drain":     drain = int'(at);
          "poll":      poll = int'(at);
          "lock_poll": lock_poll = int'(at);
          "random":    random_mode = at != 0;
          "raw":       raw = at != 0;
          "quiet":     quiet = at;
          "window":    window = int'(at);
          "rate":      rate = at;
          "dlog2":     dlog2 = int'(at);
          default:     $fatal(1, "bench.txt: unknown key %s", key);
        endcase
      end
      $fclose(fd);

      // Frames and payload
      fd = open_file("frames.txt", "r");
      pd = open_file("payload.bin", "rb");
      while ($fscanf(
          fd, "%d %d %d %d %d %d", a, at, c, b, d, e
      ) == 6) begin
        bgm_frame f = new;
        if (a != frames.size()) $fatal(1, "frames.txt: frame %0d out of order", a);
        f.start = at;
        f.stop = longint'(c);
        f.bits = b;
        f.complete = d != 0;
        f.limit = e;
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
          "read": void'($fscanf(fd, "%h %h %h", act.arg0, act.arg1, act.arg2));
          "close": void'($fscanf(fd, "%h %d", act.arg0, act.arg1));
          "hw_reset": void'($fscanf(fd, "%d %d", act.arg0, act.arg1));
          "ready", "stall", "slot": void'($fscanf(fd, "%d", act.arg0));
          "backpressure": void'($fscanf(fd, "%d %d", act.arg0, act.arg1));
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
        bgm_event ev = new;
        ev.at   = at;
        ev.kind = key;
        if (key == "onset") onset = at;
        else void'($fscanf(fd, "%d", ev.arg));
        events.push_back(ev);
      end
      $fclose(fd);

      // Transmitted bit stream, which raw mode is checked against
      if (random_mode || raw) begin
        longint total = 0;
        fd = open_file("stream.txt", "r");
        while ($fscanf(
            fd, "%d %d %d", at, a, b
        ) == 3) begin
          stream_offset.push_back(at);
          stream_start.push_back(longint'(a));
          stream_count.push_back(longint'(b));
          total = at + 8 * ((longint'(b) + 7) / 8);
        end
        $fclose(fd);
        stream_bits = new[int'(total)];
        pd = open_file("stream.bin", "rb");
        for (longint k = 0; k < total; k += 8) begin
          int c8 = $fgetc(pd);
          for (int j = 0; j < 8; j++) stream_bits[k+j] = c8[7-j];
        end
        $fclose(pd);
      end

      // Checks
      fd = open_file("expect.txt", "r");
      while ($fscanf(
          fd, "%s", key
      ) == 1) begin
        bgm_check chk = new;
        chk.key = key;
        case (key)
          "counter", "status_low": void'($fscanf(fd, "%h %d %d", chk.arg0, chk.arg1, chk.arg2));
          "good_after", "state_bound": void'($fscanf(fd, "%d %d", chk.arg0, chk.arg1));
          "status_final": void'($fscanf(fd, "%h %h", chk.arg0, chk.arg1));
          "carrier", "recovery", "relock", "no_state", "state_seen", "good_between", "raw_between":
          void'($fscanf(fd, "%d %d %d", chk.arg0, chk.arg1, chk.arg2));
          default: void'($fscanf(fd, "%d", chk.arg0));
        endcase
        checks.push_back(chk);
      end
      $fclose(fd);

      $display("case %s: %0d samples, %0d frames, %0d writes, %0d actions, %0d checks", dir,
               samples, frames.size(), writes.size(), actions.size(), checks.size());
    endfunction

    // Parity of a stream bit inside its own segment, which sets the arm it was sent on
    function bit stream_parity(longint k);
      longint first = 0;
      foreach (stream_offset[i]) if (stream_offset[i] <= k) first = stream_offset[i];
      return 1'((k - first) & 1);
    endfunction

    // Stream bit k as read in one form of the raw board
    function bit stream_bit(longint k, int form);
      bit inv = 0;
      case (form)
        1: inv = 1;
        2: inv = stream_parity(k);
        3: inv = !stream_parity(k);
        default: ;
      endcase
      return stream_bits[k] ^ inv;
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
                  input bit back_to_back = 0, input logic [APB_DW/8-1:0] strb = 4'hF);
      int waits = 0;
      if (!release_reset && !back_to_back) @(vif.cb);
      if (release_reset) vif.rst_n <= 1'b1;
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= write;
      vif.cb.paddr <= addr;
      vif.cb.pwdata <= wdata;
      vif.cb.pstrb <= strb;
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

    // Any transfer, with the error response left to the caller
    task access(bit is_write, logic [APB_AW-1:0] addr, logic [APB_DW-1:0] wdata,
                logic [APB_DW/8-1:0] strb, output logic [APB_DW-1:0] rdata, output bit err);
      lock.get();
      transfer(is_write, addr, wdata, rdata, err, 0, 0, strb);
      lock.put();
    endtask
  endclass

  typedef class bgm_injector;

  // SAMPLE DRIVER
  class bgm_smp_driver;
    virtual bgm_tb_if vif;
    longint           index;
    longint           total;
    int               fd;
    bgm_injector      inject;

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
      if (inject != null) word = inject.apply(index, word);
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
      return |(user & USER_FLAGS);
    endfunction

    function int bits();
      return beats.size() * BITS_PER_BEAT;
    endfunction

    function bit hard_bit(int k);
      return beats[k/BITS_PER_BEAT][SOFT_W*(k%BITS_PER_BEAT)+SOFT_W-1];
    endfunction
  endclass

  // RAW-MODE SCOREBOARD
  // Raw bits carry the carrier loop's phase ambiguity, so the stream is aligned to the transmitted
  // bits under all four forms and then followed beat by beat. A new alignment is only accepted
  // after a flagged beat, a close or a reset, and never behind the last bit checked. Unflagged beats
  // that went by before the new alignment are checked against it afterwards, so every unflagged
  // beat with a wrong bit is an error.
  class bgm_raw_board;
    localparam longint ALIGN_BITS = 96;  // longer than any marker, so a marker alone never aligns
    localparam longint BEAT_BITS = BITS_PER_BEAT;
    localparam int ALIGN_SLIDE = 48;  // beats dropped before giving up, one presence window of noise

    bgm_case tc;
    bit      aligned;
    bit      broken;  // flagged beat, close or reset since the last checked beat
    longint  pos;  // stream bit of the next beat
    int      form;  // 0 as sent, 1 inverted, 2 odd bits inverted, 3 even bits inverted
    longint  last_good;
    bit      pending[$];
    bit      held[$];  // unflagged bits slid out of the search window, checked once aligned
    int      slid;
    longint  unchecked;  // unflagged beats no alignment reached
    longint  beats;
    longint  flagged_beats;
    longint  closes;
    longint  checked_bits;
    longint  verified[$];  // stream bit of every checked beat

    function new(bgm_case test_case);
      tc = test_case;
      broken = 1;
    endfunction

    function void drop_held();
      unchecked += (longint'(held.size()) + longint'(pending.size())) / BEAT_BITS;
      held.delete();
      pending.delete();
    endfunction

    function void restart();
      aligned = 0;
      broken  = 1;
      drop_held();
      slid = 0;
    endfunction

    function longint segment_start(longint k);
      longint first = 0;
      foreach (tc.stream_offset[i]) if (tc.stream_offset[i] <= k) first = tc.stream_offset[i];
      return first;
    endfunction

    // Beats held before the window that aligned, read at the stream bits just before it
    function void check_held(longint window, longint at);
      longint base = window - longint'(held.size());
      for (longint b = 0; b < longint'(held.size()); b += BEAT_BITS) begin
        int errs = 0;
        if (base + b < segment_start(window) || base + b < last_good) begin
          unchecked++;
          continue;
        end
        for (longint k = 0; k < BEAT_BITS; k++)
          errs += int'(held[b+k] != tc.stream_bit(base + b + k, form));
        if (errs != 0)
          tb_error($sformatf(
                   "[%0d] raw beat at stream bit %0d has %0d wrong bits without a flag",
                   at,
                   base + b,
                   errs
                   ));
        else verified.push_back(base + b);
      end
      held.delete();
    endfunction

    function bit search();
      longint last = longint'(tc.stream_bits.size()) - ALIGN_BITS;
      for (longint k = last_good; k <= last; k++) begin
        for (int f = 0; f < 4; f++) begin
          longint n = 0;
          while (n < ALIGN_BITS && tc.stream_bit(k + n, f) == pending[n]) n++;
          if (n == ALIGN_BITS) begin
            pos = k + ALIGN_BITS;
            form = f;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function void beat(logic [AXIS_DW-1:0] data, logic last, logic [AXIS_UW-1:0] user,
                       longint at);
      bit flagged = |(user & USER_FLAGS);
      beats++;
      if (!user[USER_RAW]) tb_error($sformatf("[%0d] raw beat without RAW, TUSER %04h", at, user));
      if (last != user[USER_ABORT])
        tb_error($sformatf("[%0d] raw beat with TLAST %0d and TUSER %04h", at, last, user));
      if (last) begin
        closes++;
        restart();
        return;
      end
      if (flagged) begin
        flagged_beats++;
        broken = 1;
        if (aligned) pos += BEAT_BITS;
        drop_held();
        return;
      end

      if (aligned) begin
        int errs = 0;
        if (pos + BEAT_BITS <= longint'(tc.stream_bits.size()))
          for (longint k = 0; k < BEAT_BITS; k++)
            errs += int'(data[SOFT_W*k+SOFT_W-1] != tc.stream_bit(pos + k, form));
        else errs = BITS_PER_BEAT;
        if (errs == 0) begin
          verified.push_back(pos);
          pos += BEAT_BITS;
          last_good = pos;
          checked_bits += BEAT_BITS;
          broken = 0;
          return;
        end
        if (!broken)
          tb_error($sformatf(
                   "[%0d] raw beat at stream bit %0d has %0d wrong bits without a flag",
                   at,
                   pos,
                   errs
                   ));
        aligned = 0;
        broken  = 1;
        pending.delete();
        slid = 0;
      end

      for (longint k = 0; k < BEAT_BITS; k++) pending.push_back(data[SOFT_W*k+SOFT_W-1]);
      if (pending.size() < ALIGN_BITS) return;
      if (search()) begin
        $display("[%0d] raw stream aligned at stream bit %0d, form %0d", at, pos - ALIGN_BITS,
                 form);
        check_held(pos - ALIGN_BITS, at);
        for (longint k = pos - ALIGN_BITS; k < pos; k += BEAT_BITS) verified.push_back(k);
        checked_bits += ALIGN_BITS;
        last_good = pos;
        aligned = 1;
        broken = 0;
        pending.delete();
        return;
      end
      repeat (BEAT_BITS) held.push_back(pending.pop_front());
      slid++;
      if (slid == ALIGN_SLIDE)
        tb_error($sformatf(
                 "[%0d] %0d raw bits match no transmitted bits after stream bit %0d",
                 at,
                 ALIGN_BITS + ALIGN_SLIDE * BEAT_BITS,
                 last_good
                 ));
    endfunction

    function int verified_between(longint from, longint upto);
      int n = 0;
      foreach (verified[i]) if (verified[i] >= from && verified[i] < upto) n++;
      return n;
    endfunction

    function void report();
      $display("raw: %0d beats, %0d flagged, %0d closes, %0d bits checked, %0d unflagged beats unchecked",
               beats, flagged_beats, closes, checked_bits,
               unchecked + (longint'(held.size()) + longint'(pending.size())) / BEAT_BITS);
    endfunction
  endclass

  typedef class bgm_scoreboard;
  typedef class bgm_event_board;

  class bgm_axis_sink;
    virtual bgm_tb_if vif;
    bgm_scoreboard    sb;
    bgm_raw_board     raw;
    bgm_event_board   events;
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
      if (open_frame != null) begin
        open_frame.at = clock.index;
        sb.cut_by_reset(open_frame);
      end
      open_frame = null;
      if (raw != null) raw.restart();
    endfunction

    // Called once per clock edge
    task step();
      if (ready_now && vif.cb.tvalid === 1'b1) begin
        for (int k = 0; k < BITS_PER_BEAT; k++)
          if (vif.cb.tdata[SOFT_W*k+:SOFT_W] == 4'h8)
            tb_error($sformatf("[%0d] soft value -8 in beat %08h", clock.index, vif.cb.tdata));
      end
      if (ready_now && vif.cb.tvalid === 1'b1 && raw != null) begin
        raw.beat(vif.cb.tdata, vif.cb.tlast, vif.cb.tuser, clock.index);
        if (events != null) events.raw_beat(vif.cb.tdata, vif.cb.tlast, vif.cb.tuser, clock.index);
        beats++;
      end else if (ready_now && vif.cb.tvalid === 1'b1) begin
        if (open_frame == null) open_frame = new;
        open_frame.beats.push_back(vif.cb.tdata);
        beats++;
        if (!vif.cb.tlast && vif.cb.tuser != '0)
          tb_error($sformatf("TUSER %04h on a beat that is not last", vif.cb.tuser));
        if (vif.cb.tlast) begin
          open_frame.user = vif.cb.tuser;
          open_frame.at   = clock.index;
          if (events != null) events.packet(open_frame);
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
  endclass

  `include "bgm_tb_events.sv"
  `include "bgm_tb_inject.sv"
  `include "bgm_tb_blank.sv"

  // SCOREBOARD
  // Frames are identified by the number the model writes at the head of each payload. A frame whose
  // number fails its check is placed by the best match of its payload near the expected frame.
  class bgm_scoreboard;
    bgm_case tc;
    int      expected;  // index of the next transmitted frame
    int      last_numbered;  // highest frame identified by its number
    bit      licence;  // hardware reset, soft reset or disable since the last delivered frame
    bit      abort_since;  // ABORT on the last delivered frame
    bit      unplaced_abort[$];  // flagged frames since then that match no transmitted frame
    bit      unplaced_report[$];  // SKIP, GAP or a licence before them
    bit      streaming;
    bit      seen_any;
    int      good;
    int      flagged;
    int      aborted;
    int      cut;
    int      unnumbered;
    int      good_since_reset;
    int      flagged_since_reset;
    longint  bits_checked;
    longint  bit_errors;
    int      worst_margin;  // fewest spare errors left under a good frame's bound
    int      first_index;
    int      matched_good[int];
    logic    [AXIS_UW-1:0] placed_user[int];  // status and last beat of every frame placed
    longint  placed_at[int];
    bit      exact;
    bit      bound;  // a good frame over its error bound is an error, not only counted
    int      over_bound;
    bit      align_onset;  // every frame from the onset on must arrive, good or flagged
    logic    [AXIS_UW-1:0] user_seen = '0;  // OR of the status of every frame
    int      slip_since_reset;
    int      notrack_since_reset;
    int      gap_since_reset;
    int      skip_since_reset;
    longint  soft_sum;
    longint  soft_count;
    longint  soft_zero;

    function new(bgm_case test_case);
      bgm_check chk;
      tc = test_case;
      exact = tc.has_check("exact_bits", chk) ? chk.arg0 != 0 : 1;
      align_onset = tc.has_check("align_onset", chk) ? chk.arg0 != 0 : 0;
      bound = tc.has_check("frame_bound", chk) ? chk.arg0 != 0 : 1;
      expected = 0;
      foreach (tc.frames[i]) begin
        if (tc.onset >= 0 && tc.frames[i].start < tc.onset) expected = i + 1;
      end
      last_numbered = -1;
      first_index = -1;
      worst_margin = 1 << 30;
    endfunction

    // Frame number field: number and CRC-16, whitened
    function automatic logic [15:0] crc16(logic [15:0] value);
      logic [15:0] crc = 16'hFFFF;
      for (int k = 15; k >= 0; k--) begin
        logic top = crc[15] ^ value[k];
        crc = {crc[14:0], 1'b0} ^ (top ? SEQ_POLY : 16'h0000);
      end
      return crc;
    endfunction

    function int read_number(bgm_rx_frame rx);
      logic [SEQ_BITS-1:0] word;
      int n;
      if (rx.bits() < SEQ_BITS) return -1;
      for (int k = 0; k < SEQ_BITS; k++) word[SEQ_BITS-1-k] = rx.hard_bit(k);
      word ^= SEQ_WHITEN;
      if (crc16(word[31:16]) != word[15:0]) return -1;

      // The field holds 16 bits, so take the frame of that number nearest the expected one
      n = int'(word[31:16]);
      while (n + 32768 < expected) n += 65536;
      return (n < tc.frames.size()) ? n : -1;
    endfunction

    function int distance(bgm_rx_frame rx, bgm_frame tx);
      int n = 0;
      int len = (rx.bits() < tx.bits) ? rx.bits() : tx.bits;
      for (int k = 0; k < len; k++) n += int'(rx.hard_bit(k) != tx.hard_bit(k));
      return n;
    endfunction

    // Frame index of a received frame, by its number or else by the transmitted frame of its length
    // that it matches best near the expected one, -1 when neither fits. A frame with more wrong bits
    // than a fifth of its length matches nothing.
    function int identify(bgm_rx_frame rx, output bit numbered);
      int j = read_number(rx);
      int first = expected - MATCH_BACK;
      int last = expected + MATCH_AHEAD;
      int best = -1;
      int best_errs = rx.bits() / 5 + 1;
      numbered = j >= 0;
      if (numbered) return j;
      unnumbered++;
      if (first < 0) first = 0;
      if (last >= tc.frames.size()) last = tc.frames.size() - 1;

      // Expected frame and those after it first, so that a tie never picks an earlier frame
      for (int n = 0; n <= last - first; n++) begin
        int k = (expected + n <= last) ? expected + n : expected + n - (last - first + 1);
        int errs = 0;
        if (k < first || rx.bits() != tc.frames[k].bits) continue;
        for (int b = 0; b < rx.bits() && errs < best_errs; b++)
          errs += int'(rx.hard_bit(b) != tc.frames[k].hard_bit(b));
        if (errs < best_errs) begin
          best = k;
          best_errs = errs;
        end
      end
      return best;
    endfunction

    // Transmitted frames between the last delivered one and this one that never arrived. Apart
    // from a reset or close, only SKIP or GAP on the frame after a missing run or ABORT on the one
    // before it may report the run. Flagged frames that match nothing in between may stand for any
    // frames in order, so the check passes when some placement of them leaves every run reported.
    // From the onset at 4 Mbps or below this holds before the first delivered frame too.
    function void check_skip(bgm_rx_frame rx, int j);
      int nodes = unplaced_abort.size() + 2;
      int span = j - expected + 2;  // slots from the last delivered frame to this one
      bit reach[][];
      int prior[];  // complete frames in the slots before each slot
      int missing = 0;
      for (int k = expected; k < j; k++) missing += int'(tc.frames[k].complete);
      if (rx.user[USER_SKIP_BIT])
        $display("[%0d] frame %0d carries SKIP, %0d complete frames missing before it", rx.at, j,
                 missing);
      if (missing == 0 || span < 2) return;

      // Slot s holds frame expected - 1 + s
      prior = new[span];
      prior[0] = 0;
      for (int slot = 1; slot < span; slot++)
        prior[slot] = prior[slot-1] + ((slot > 1) ? int'(tc.frames[expected+slot-2].complete) : 0);
      reach = new[nodes];
      foreach (reach[n]) reach[n] = new[span];
      reach[0][0] = 1;
      for (int n = 1; n < nodes; n++) begin
        bit after_abort = (n == 1) ? abort_since : unplaced_abort[n-2];
        bit report = (n == nodes - 1) ?
            (rx.user[USER_SKIP_BIT] || rx.user[USER_GAP] || licence) : unplaced_report[n-1];
        int low = (n == nodes - 1) ? span - 1 : 0;
        for (int s = low; s < span; s++) begin
          for (int p = 0; p <= s && !reach[n][s]; p++) begin
            if (!reach[n-1][p]) continue;
            if (after_abort || report || s <= p + 1 || prior[s] == prior[p+1]) reach[n][s] = 1;
          end
        end
      end
      if (reach[nodes-1][span-1]) return;
      for (int k = expected; k < j; k++) begin
        if (tc.frames[k].complete) begin
          tb_error($sformatf(
                   "[%0d] frame %0d lost with no reset or close, no SKIP or GAP on frame %0d and no ABORT before it (%0d unmatched flagged frames between)",
                   rx.at, k, j, nodes - 2));
          break;
        end
      end
    endfunction

    function void cut_by_reset(bgm_rx_frame rx);
      cut++;
      licence = 1;
      $display("[%0d] partial frame of %0d beats dropped by hardware reset", rx.at,
               rx.beats.size());
    endfunction

    function void hw_reset();
      good_since_reset = 0;
      flagged_since_reset = 0;
      slip_since_reset = 0;
      notrack_since_reset = 0;
      gap_since_reset = 0;
      skip_since_reset = 0;
      if (streaming) licence = 1;
    endfunction

    // A soft reset or disable may lose the frames in flight
    function void allow_gap();
      licence = 1;
    endfunction

    function void soft_stats(bgm_rx_frame rx);
      foreach (rx.beats[b]) begin
        for (int k = 0; k < BITS_PER_BEAT; k++) begin
          logic signed [SOFT_W-1:0] v = rx.beats[b][SOFT_W*k+:SOFT_W];
          soft_sum += longint'((v < 0) ? -int'(v) : int'(v));
          soft_count++;
          if (v == 0) soft_zero++;
        end
      end
    endfunction

    function void delivered(bgm_rx_frame rx, int j, bit numbered);
      if (!seen_any) begin
        first_index = j;
        if (!align_onset) expected = j;
        $display("[%0d] first delivered frame %0d, status %04h", rx.at, j, rx.user);
      end
      seen_any = 1;
      check_skip(rx, j);
      if (!placed_user.exists(j)) begin
        placed_user[j] = rx.user;
        placed_at[j] = rx.at;
      end
      if (numbered && j > last_numbered) last_numbered = j;
      if (j >= expected) expected = j + 1;
      licence = 0;
      abort_since = 0;
      unplaced_abort.delete();
      unplaced_report.delete();
    endfunction

    function void unplaced(bgm_rx_frame rx);
      unplaced_abort.push_back(rx.user[USER_ABORT]);
      unplaced_report.push_back(rx.user[USER_SKIP_BIT] || rx.user[USER_GAP] || licence);
      licence = 0;
    endfunction

    function void received(bgm_rx_frame rx);
      int errs;
      int j;
      int limit;
      bit numbered;
      string how;
      user_seen |= rx.user;
      if (rx.user[USER_SLIP]) slip_since_reset++;
      // A delivery pass after a rewind is judged by lock levels measured where it was read, so
      // its first frames can carry NOTRACK with no loss of lock. After a good frame it needs one.
      if (rx.user[USER_NOTRACK] && good_since_reset > 0) notrack_since_reset++;
      if (rx.user[USER_GAP]) gap_since_reset++;
      if (rx.user[USER_SKIP_BIT]) skip_since_reset++;
      j = identify(rx, numbered);
      if (numbered) how = "by number";
      else how = "by content";

      if (rx.flagged()) begin
        flagged++;
        flagged_since_reset++;
        if (rx.user[USER_ABORT]) aborted++;
        $display("[%0d] flagged frame, %0d beats, status %04h, frame %0d %s", rx.at,
                 rx.beats.size(), rx.user, j, how);
        if (j >= 0) begin
          if (!exact && numbered) begin
            bits_checked += longint'(tc.frames[j].bits);
            bit_errors += longint'(distance(rx, tc.frames[j]));
          end
          delivered(rx, j, numbered);
          if (rx.user[USER_ABORT]) abort_since = 1;
        end else begin
          unplaced(rx);
        end
        return;
      end

      good++;
      good_since_reset++;
      soft_stats(rx);
      if (j < 0) begin
        tb_error($sformatf("[%0d] good frame of %0d beats has no readable number and matches no frame",
                           rx.at, rx.beats.size()));
        seen_any = 1;
        return;
      end
      if (rx.bits() != tc.frames[j].bits)
        tb_error($sformatf("[%0d] good frame of %0d bits is frame %0d, which has %0d bits", rx.at,
                           rx.bits(), j, tc.frames[j].bits));
      errs = distance(rx, tc.frames[j]);
      limit = exact ? 0 : tc.frames[j].limit;
      if (limit - errs < worst_margin) worst_margin = limit - errs;
      if (errs > limit) begin
        string msg = $sformatf("[%0d] good frame %0d (%s) has %0d bit errors, the channel explains %0d",
                               rx.at, j, how, errs, limit);
        over_bound++;
        if (bound) tb_error(msg);
        else $display("%s", msg);
      end
      if (matched_good.exists(j) || (numbered && j <= last_numbered))
        tb_error($sformatf("[%0d] good frame %0d repeats or comes after frame %0d", rx.at, j,
                           last_numbered));
      delivered(rx, j, numbered);
      matched_good[j] = 1;
      bits_checked += longint'(tc.frames[j].bits);
      bit_errors += longint'(errs);
    endfunction

    function void report();
      $display(
          "scoreboard: %0d good, %0d flagged (%0d aborted), %0d cut by reset, %0d bits checked, %0d errors",
          good, flagged, aborted, cut, bits_checked, bit_errors);
      $display("scoreboard: %0d good frames over their error bound, %0d frames without a readable number, fewest spare errors %0d",
               over_bound, unnumbered, worst_margin);
      if (bits_checked > 0)
        $display(
            "scoreboard: BER %e over %0d bits",
            real'(bit_errors) / real'(bits_checked),
            bits_checked
        );
      if (soft_count > 0)
        $display(
            "scoreboard: soft magnitude %.2f on average over %0d bits of good frames, %0d zeros",
            real'(soft_sum) / real'(soft_count),
            soft_count,
            soft_zero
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
    bgm_event_board          events;
    bgm_blank_board          blanks;
    bgm_ring_trace           trace;
    bgm_injector             inject;
    virtual bgm_tb_if        apb_vif;
    logic             [31:0] irq_seen;
    bit                      streaming;
    bit                      finished;
    bit                      irq_enabled;  // IRQ_ENABLE written since the last hardware reset

    // Random mode: register model, counter history and the bench's own disruptions
    bgm_raw_board            raw;
    logic             [31:0] shadow            [NUM_WORDS];
    bit                      enabled;
    longint                  last_count        [NUM_COUNTERS];
    bit                      count_written     [NUM_COUNTERS];
    longint                  reset_at;  // sample of the last hardware reset
    longint                  off_from          [$];  // datapath disabled or held clear
    longint                  off_upto          [$];
    int                      random_ops;
    int                      actions_done;
    int                      refused_ops;

    // Lock-bit check on noise
    int                      lock_reads;
    int                      lock_seen;
    longint                  lock_first = -1;

    function new(string dir, virtual bgm_tb_if tb_vif);
      tc = new;
      tc.load(dir);
      apb_vif = tb_vif;
      apb = new(tb_vif);
      smp = new(tb_vif);
      sb = new(tc);
      sink = new(tb_vif, sb, smp, tc.ready);
      if (tc.raw) begin
        raw = new(tc);
        sink.raw = raw;
      end
      poll = new;
      events = new(tc);
      sink.events = events;
      trace = new;
      inject = new(tc, trace);
      smp.inject = inject;
      events.inject = inject;
      blanks = new(tc);
      blanks.inject = inject;
      irq_seen = '0;
      void'($urandom(tc.seed));
    endfunction

    // REGISTER MODEL
    function int word_index(logic [APB_AW-1:0] addr);
      for (int w = 0; w < NUM_WORDS; w++) if (WORD_ADDR[w] == addr) return w;
      return -1;
    endfunction

    function void model_reset();
      for (int w = 0; w < NUM_WORDS; w++) shadow[w] = WORD_RESET[w] & WORD_MASK[w];
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        last_count[n] = 0;
        count_written[n] = 0;
      end
      enabled = 0;
    endfunction

    function void note_write(logic [APB_AW-1:0] addr, logic [31:0] data);
      int w = word_index(addr);
      if (w >= 0) shadow[w] = data & WORD_MASK[w];
      if (addr == REG_CTRL) enabled = data[CTRL_ENABLE];
    endfunction

    task write_reg(logic [APB_AW-1:0] addr, logic [31:0] data);
      apb.write(addr, data);
      note_write(addr, data);
    endtask

    // Later hardware resets program the configuration in force, not the first one
    function void keep_latest(logic [APB_AW-1:0] addr, logic [31:0] data);
      int ctrl_at = -1;
      if (addr == REG_CTRL) return;
      foreach (tc.writes[i]) begin
        if (12'(tc.writes[i].arg0) == addr) begin
          tc.writes[i].arg1 = data;
          return;
        end
        if (ctrl_at < 0 && 12'(tc.writes[i].arg0) == REG_CTRL) ctrl_at = i;
      end
      begin
        bgm_action w = new;
        w.kind = "apb";
        w.arg0 = int'(addr);
        w.arg1 = data;
        if (ctrl_at < 0) tc.writes.push_back(w);
        else tc.writes.insert(ctrl_at, w);
      end
    endfunction

    // Reset, then read ID in the first cycle after reset and check it
    task hw_reset(int cycles);
      logic [31:0] id;
      logic [31:0] ctrl;
      logic [31:0] irq;
      bit err;
      apb.lock.get();
      irq_enabled = 0;
      @(apb_vif.cb);
      apb_vif.rst_n <= 1'b0;
      apb.idle();
      sink.drop_open();
      sb.hw_reset();
      model_reset();
      reset_at = smp.index;
      repeat (cycles) @(apb_vif.cb);
      apb.transfer(0, REG_ID, '0, id, err, 1);
      if (id !== BLOCK_ID || err)
        tb_error($sformatf("ID read in the first cycle after reset gave %08h", id));

      // Registers back at their reset values, read in the cycles right after
      apb.transfer(0, REG_CTRL, '0, ctrl, err, 0, 1);
      if (ctrl !== '0 || err)
        tb_error($sformatf("CTRL read right after a reset of %0d cycles gave %08h", cycles, ctrl));
      apb.transfer(0, REG_IRQ_STATUS, '0, irq, err, 0, 1);
      if (irq !== '0 || err)
        tb_error($sformatf("IRQ_STATUS read right after a reset of %0d cycles gave %08h", cycles,
                           irq));
      apb.lock.put();
    endtask

    task program_startup();
      foreach (tc.writes[i]) begin
        write_reg(12'(tc.writes[i].arg0), tc.writes[i].arg1);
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

    // CTRL write that starts a close while the datapath is held clear. Nothing is open then, so the
    // clear step ends `bound` cycles after the write's access cycle, and the STATUS read is set up
    // in the first cycle after it.
    task close_clear(logic [31:0] value, int bound);
      logic [31:0] ctrl;
      logic [31:0] status;
      logic [31:0] irq;
      bit err;
      bit any_err = 0;
      longint at;
      if (bound < 3) $fatal(1, "close: clear_cycles %0d, the read after the write ends at 2", bound);

      apb.read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_CLOSE_DONE])
        tb_error($sformatf("[%0d] CLOSE_DONE set before the close, so the close cannot be checked",
                           smp.index));
      apb.read(REG_STATUS, status);
      if (status[STATUS_BUSY])
        tb_error($sformatf("[%0d] STATUS %08h shows BUSY before the close", smp.index, status));

      // Write, CTRL in the next cycle, STATUS in the first cycle after the clear step
      apb.lock.get();
      at = smp.index;
      apb.transfer(1, REG_CTRL, value, ctrl, err);
      any_err |= err;
      apb.transfer(0, REG_CTRL, '0, ctrl, err, 0, 1);
      any_err |= err;
      if (bound > 3) repeat (bound - 4) @(apb_vif.cb);
      apb.transfer(0, REG_STATUS, '0, status, err, 0, bound == 3);
      any_err |= err;
      apb.transfer(0, REG_IRQ_STATUS, '0, irq, err, 0, 1);
      any_err |= err;
      apb.lock.put();
      note_write(REG_CTRL, value);
      $display("[%0d] close by CTRL = %08h: CTRL %08h in the next cycle, STATUS %08h and IRQ_STATUS %08h %0d cycles after",
               at, value, ctrl, status, irq, bound);
      if (any_err) tb_error("CTRL write or read around the close answered PSLVERR");
      if (!ctrl[CTRL_SOFT_RESET] || ctrl[CTRL_ENABLE] !== value[CTRL_ENABLE])
        tb_error($sformatf("[%0d] CTRL read in the cycle after the write gave %08h", at, ctrl));
      if (status[STATUS_BUSY])
        tb_error($sformatf("[%0d] STATUS %08h shows BUSY %0d cycles after the CTRL write", at, status,
                           bound));
      if (!value[CTRL_ENABLE] && status[STATUS_STATE_LSB+:3] != ST_IDLE)
        tb_error($sformatf("[%0d] state %s after a close while disabled", at, state_name(status)));
      if (!irq[IRQ_CLOSE_DONE])
        tb_error($sformatf("[%0d] CLOSE_DONE clear %0d cycles after the CTRL write", at, bound + 2));

      // A close that overruns the bound is followed for 20 us, to show whether it ends at all
      while (status[STATUS_BUSY] && smp.index < at + 7200) apb.read(REG_STATUS, status);
      apb.read(REG_CTRL, ctrl);
      if (status[STATUS_BUSY])
        tb_error($sformatf("[%0d] BUSY still set %0d samples after the CTRL write: STATUS %08h, CTRL %08h",
                           smp.index, smp.index - at, status, ctrl));
      else if (ctrl[CTRL_SOFT_RESET] || ctrl[CTRL_ENABLE] !== value[CTRL_ENABLE])
        tb_error($sformatf("[%0d] CTRL %08h after the close", smp.index, ctrl));
      off_from.push_back(at);
      off_upto.push_back(smp.index);
      sb.allow_gap();
      if (raw != null) raw.restart();
    endtask

    task read_check(logic [APB_AW-1:0] addr, logic [31:0] value, logic [31:0] mask);
      logic [31:0] seen;
      apb.read(addr, seen);
      if ((seen & mask) !== (value & mask))
        tb_error($sformatf("[%0d] read %03h = %08h, expected %08h under mask %08h", smp.index, addr,
                           seen, value, mask));
      else $display("[%0d] read %03h = %08h as expected", smp.index, addr, seen);
    endtask

    // A reset aimed at traffic must find TRACK with every lock and good frames since the last reset
    task check_in_lock();
      logic [31:0] status;
      apb.read(REG_STATUS, status);
      $display("[%0d] before the reset: STATUS %08h, %0d good frames since the last reset, %s",
               smp.index, status, sb.good_since_reset,
               (sink.open_frame == null) ? "no frame open" : $sformatf(
               "a frame of %0d beats open", sink.open_frame.beats.size()));
      if (!(bgm_state_e'(status[STATUS_STATE_LSB+:3]) == ST_TRACK && status[STATUS_CAR_LOCK] &&
            status[STATUS_TIM_LOCK] && status[STATUS_FRAME_LOCK]))
        tb_error($sformatf("[%0d] reset placed in %s without every lock (STATUS %08h)", smp.index,
                           state_name(status), status));
      if (sb.good_since_reset == 0)
        tb_error($sformatf("[%0d] reset placed before any good frame", smp.index));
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
        actions_done++;
        case (act.kind)
          "apb": begin
            if (tc.random_mode) begin
              if (12'(act.arg0) == REG_CTRL && act.arg1[CTRL_COMMIT]) begin
                wait_commit_done(COMMIT_LIMIT);
                if (raw != null) raw.restart();
              end
              keep_latest(12'(act.arg0), act.arg1);
            end
            write_reg(12'(act.arg0), act.arg1);
          end
          "slot":       run_slot(longint'(act.arg0));
          "backpressure": run_stall(longint'(act.arg0), longint'(act.arg1));
          "refused":    apb.write_refused(12'(act.arg0), act.arg1);
          "disable":    disable_close();
          "ready":      sink.ready_percent = act.arg0;
          "stall":      sink.stall_left = longint'(act.arg0);
          "soft_reset": soft_reset();
          "close":      close_clear(act.arg0, act.arg1);
          "read":       read_check(12'(act.arg0), act.arg1, act.arg2);
          "hw_reset": begin
            if (act.arg1 != 0) check_in_lock();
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
        // Print on a change of any field of the line, the lock bits included, because the delivered
        // band judge takes the lock levels at each bit from the last line before it.
        if (poll.status.size() == 0 ||
            poll.status[$][STATUS_FRAME_LOCK:STATUS_STATE_LSB] != status[STATUS_FRAME_LOCK:STATUS_STATE_LSB])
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
        if (tc.lock_poll > 0) check_lock_bits(status);
        if (poll.est_at < 0 && status[STATUS_STATE_LSB+:3] == ST_PULLIN) begin
          poll.est_at = smp.index;
          apb.read(REG_EST_FREQ, poll.est_freq);
          apb.read(REG_FREQ, poll.pull_freq);
        end
        if (poll.nco_at < 0 && status[STATUS_STATE_LSB+:3] == ST_TRACK) begin
          poll.nco_at = smp.index;
          apb.read(REG_FREQ, poll.nco_freq);
        end
        // Every bit is enabled, so o_irq must be high two cycles after a status bit is seen.
        // The bus stays locked meanwhile, so that no W1C of the bench falls in between.
        begin
          bit err;
          apb.lock.get();
          apb.transfer(0, REG_IRQ_STATUS, '0, irq, err);
          if (err) tb_error("APB read of IRQ_STATUS answered PSLVERR");
          if (irq != 0 && irq_enabled) begin
            repeat (2) @(apb_vif.cb);
            if (irq_enabled && apb_vif.rst_n && !apb_vif.cb.irq)
              tb_error($sformatf(
                       "[%0d] o_irq low with IRQ_STATUS %08h and every bit enabled", smp.index, irq));
          end
          apb.lock.put();
        end
        irq_seen |= irq;
        if (tc.random_mode && smp.index < tc.quiet && ($urandom % 2) == 0) random_access();
      end
    endtask

    // LOCK BITS ON NOISE
    // A case without a signal must never read CAR_LOCK or TIM_LOCK set. Every STATUS read of this
    // poll and of the status monitor is checked, and the first reads with a lock bit are printed.
    function void check_lock_bits(logic [31:0] status);
      lock_reads++;
      if (!status[STATUS_CAR_LOCK] && !status[STATUS_TIM_LOCK]) return;
      lock_seen++;
      if (lock_first < 0) lock_first = smp.index;
      if (lock_seen <= 20)
        $display(
            "[%0d] lock bit on noise: STATUS %08h, %s, carrier %0d timing %0d",
            smp.index,
            status,
            state_name(
                status
            ),
            status[STATUS_CAR_LOCK],
            status[STATUS_TIM_LOCK]
        );
    endfunction

    task run_lock_poll();
      logic [31:0] status;
      if (tc.lock_poll <= 0) return;
      forever begin
        #(longint'(tc.lock_poll) * CLOCK_PS);
        if (finished) break;
        apb.read(REG_STATUS, status);
        check_lock_bits(status);
      end
    endtask

    function void lock_poll_report();
      if (tc.lock_poll <= 0) return;
      $display("lock poll: %0d STATUS reads, %0d with CAR_LOCK or TIM_LOCK set", lock_reads,
               lock_seen);
      if (lock_reads == 0) tb_error("lock poll: STATUS was never read");
      else if (lock_seen > 0)
        tb_error($sformatf(
                 "lock poll: %0d of %0d STATUS reads show a lock bit, the first at sample %0d",
                 lock_seen,
                 lock_reads,
                 lock_first
                 ));
    endfunction

    // RANDOM MODE: REGISTER ACCESSES
    task check_read(logic [APB_AW-1:0] addr, logic [31:0] value);
      int w = word_index(addr);
      logic [31:0] reserved = '0;
      if (w >= 0) begin
        if (value !== shadow[w])
          tb_error($sformatf("[%0d] read %03h = %08h, written %08h", smp.index, addr, value,
                             shadow[w]));
        return;
      end
      case (addr)
        REG_ID: if (value !== BLOCK_ID) tb_error($sformatf("[%0d] ID = %08h", smp.index, value));
        REG_CTRL: begin
          reserved = 32'hFFFF_FFE0 | (32'd1 << CTRL_EST_REQUEST) | (32'd1 << CTRL_CLEAR_COUNTERS);
          if (value[CTRL_ENABLE] !== enabled)
            tb_error($sformatf("[%0d] CTRL = %08h with ENABLE written %0d", smp.index, value,
                               enabled));
        end
        REG_STATUS: reserved = 32'hFFFF_E000;
        REG_IRQ_STATUS: reserved = 32'hFFFF_8000;
        REG_FREQ_FRAC: reserved = 32'hFF00_0000;
        REG_AGC_GAIN, REG_EBN0: reserved = 32'hFFFF_0000;
        REG_RING_LEVEL: begin
          reserved = 32'hFFFE_0000;
          if (value > RING_DEPTH)
            tb_error($sformatf("[%0d] RING_LEVEL = %0d", smp.index, value));
        end
        REG_C0_DATA: begin
          int tap = int'(shadow[W_C0_ADDR]);
          logic [31:0] expected = (tap < C0_COEFS) ? 32'(C0_RESET[tap]) : '0;
          if (value !== expected)
            tb_error($sformatf("[%0d] C0_DATA at tap %0d = %08h, expected %08h", smp.index, tap,
                               value, expected));
        end
        default: begin
          if (addr >= REG_CNT_SLIP && addr <= REG_CNT_OVR_BURST) begin
            int n = (int'(addr) - int'(REG_CNT_SLIP)) >> 2;
            if (longint'(value) < last_count[n])
              tb_error($sformatf("[%0d] counter %03h went back from %0d to %0d", smp.index, addr,
                                 last_count[n], value));
            last_count[n] = longint'(value);
          end
        end
      endcase
      if ((value & reserved) != 0)
        tb_error($sformatf("[%0d] read %03h = %08h sets reserved bits", smp.index, addr, value));
    endtask

    function logic [APB_AW-1:0] readable(int pick);
      logic [APB_AW-1:0] fixed[] = '{
          REG_ID,
          REG_CTRL,
          REG_STATUS,
          REG_IRQ_STATUS,
          REG_FREQ,
          REG_FREQ_FRAC,
          REG_RAMP,
          REG_TIM_RATE,
          REG_AGC_GAIN,
          REG_EBN0,
          REG_EST_FREQ,
          REG_EST_PEAK,
          REG_EST_MEAN,
          REG_DOPPLER_RATE,
          REG_RING_LEVEL,
          REG_C0_DATA
      };
      int n = pick % (fixed.size() + NUM_COUNTERS + NUM_WORDS);
      if (n < fixed.size()) return fixed[n];
      n -= fixed.size();
      if (n < NUM_COUNTERS) return REG_CNT_SLIP + 12'(4 * n);
      return WORD_ADDR[n-NUM_COUNTERS];
    endfunction

    function bit mapped(logic [APB_AW-1:0] addr);
      if (addr == CNT_FRAME_SKIP_ADDR) return 1;
      if (addr[1:0] != 0) return 0;
      for (int n = 0; n < 16 + NUM_COUNTERS + NUM_WORDS; n++) if (readable(n) == addr) return 1;
      return 0;
    endfunction

    // One access of a random kind, each with its documented outcome
    task random_access();
      logic [31:0] value;
      logic [31:0] data = $urandom;
      logic [APB_AW-1:0] addr;
      bit err;
      random_ops++;
      case ($urandom % 10)
        0, 1, 2, 3: begin
          addr = readable(int'($urandom % 1024));
          apb.access(0, addr, '0, 4'hF, value, err);
          if (err) tb_error($sformatf("[%0d] read %03h answered PSLVERR", smp.index, addr));
          else check_read(addr, value);
        end
        4: begin
          do addr = 12'($urandom); while (mapped(addr));
          apb.access(1, addr, data, 4'hF, value, err);
          if (!err) tb_error($sformatf("[%0d] write to unmapped %03h without PSLVERR", smp.index, addr));
          apb.access(0, addr, '0, 4'hF, value, err);
          if (!err) tb_error($sformatf("[%0d] read of unmapped %03h without PSLVERR", smp.index, addr));
          refused_ops += 2;
        end
        5: begin
          addr = readable(int'($urandom % 15));
          if (addr == REG_CTRL || addr == REG_IRQ_STATUS) addr = REG_ID;
          apb.access(1, addr, data, 4'hF, value, err);
          if (!err) tb_error($sformatf("[%0d] write to read-only %03h without PSLVERR", smp.index, addr));
          apb.access(0, REG_ID, '0, 4'hF, value, err);
          if (err || value !== BLOCK_ID)
            tb_error($sformatf("[%0d] ID = %08h after a write to %03h", smp.index, value, addr));
          refused_ops++;
        end
        6: begin
          addr = readable(16 + NUM_COUNTERS + int'($urandom % NUM_WORDS));
          apb.access(1, addr, data, 4'h0, value, err);
          if (err) tb_error($sformatf("[%0d] write to %03h with no strobe answered PSLVERR", smp.index, addr));
          apb.access(0, addr, '0, 4'hF, value, err);
          if (err) tb_error($sformatf("[%0d] read %03h answered PSLVERR", smp.index, addr));
          else check_read(addr, value);
        end
        7: begin
          data = $urandom % 32;
          apb.access(1, REG_C0_ADDR, data, 4'hF, value, err);
          note_write(REG_C0_ADDR, data);
          if (err) tb_error($sformatf("[%0d] write to C0_ADDR answered PSLVERR", smp.index));
          if (data >= C0_COEFS) begin
            apb.access(1, REG_C0_DATA, $urandom, 4'hF, value, err);
            if (err)
              tb_error($sformatf("[%0d] C0_DATA write at tap %0d answered PSLVERR", smp.index, data));
          end
          apb.access(0, REG_C0_DATA, '0, 4'hF, value, err);
          if (err) tb_error($sformatf("[%0d] read of C0_DATA answered PSLVERR", smp.index));
          else check_read(REG_C0_DATA, value);
        end
        8: begin
          // False locks, estimate failures and timeouts, which no other check counts
          int n = 6 + int'($urandom % 3);
          addr = REG_CNT_SLIP + 12'(4 * n);
          apb.access(1, addr, data, 4'(($urandom % 15) + 1), value, err);
          if (err) tb_error($sformatf("[%0d] counter write %03h answered PSLVERR", smp.index, addr));
          apb.access(0, addr, '0, 4'hF, value, err);
          if (value > 1)
            tb_error($sformatf("[%0d] counter %03h = %0d right after it was cleared", smp.index,
                               addr, value));
          last_count[n] = longint'(value);
          count_written[n] = 1;
        end
        default: begin
          for (int n = 0; n < NUM_COUNTERS; n++) begin
            addr = REG_CNT_SLIP + 12'(4 * n);
            apb.access(0, addr, '0, 4'hF, value, err);
            if (err) tb_error($sformatf("[%0d] read %03h answered PSLVERR", smp.index, addr));
            else check_read(addr, value);
          end
        end
      endcase
    endtask

    // RANDOM MODE: COMMITS, RESETS AND BACKPRESSURE
    // A pending commit waits for the data to move, so the limit runs from the end of any stall
    task wait_commit_done(longint limit);
      logic [31:0] ctrl;
      longint start = smp.index;
      do begin
        apb.read(REG_CTRL, ctrl);
        if (sink.stall_left > 0) start = smp.index;
        if (ctrl[CTRL_COMMIT]) #(longint'(tc.poll) * CLOCK_PS);
      end while (ctrl[CTRL_COMMIT] && smp.index < start + limit);
      if (ctrl[CTRL_COMMIT])
        tb_error($sformatf("[%0d] commit still pending %0d cycles after the data moved again",
                           smp.index, limit));
    endtask

    // New gains in force, then a second commit that must be refused while the first is pending.
    // The refused write also asks for CLEAR_COUNTERS, which must not happen.
    task gains_commit();
      logic [31:0] value;
      logic [31:0] good_before;
      logic [31:0] irq;
      bit err;
      wait_commit_done(COMMIT_LIMIT);
      write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_COMMIT_DONE);
      foreach (WORD_ADDR[w]) begin
        if (WORD_ADDR[w] inside {REG_CAR_GAIN_PULL, REG_CAR_GAIN_TRACK, REG_TIM_GAIN_PULL,
                                 REG_TIM_GAIN_TRACK}) begin
          logic [31:0] gain = shadow[w];
          int kp = int'(gain[7:0]);
          int ki = int'(gain[23:16]);
          kp = kp + ((($urandom % 2) == 0) ? kp / 16 : -kp / 16);
          ki = ki + ((($urandom % 2) == 0) ? ki / 16 : -ki / 16);
          gain[7:0] = 8'((kp > 255) ? 255 : kp);
          gain[23:16] = 8'((ki > 255) ? 255 : ki);
          keep_latest(WORD_ADDR[w], gain);
          write_reg(WORD_ADDR[w], gain);
        end
      end
      apb.read(REG_CNT_FRAME_GOOD, good_before);
      $display("[%0d] gains commit", smp.index);
      write_reg(REG_CTRL, (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_COMMIT));
      apb.access(1, REG_CTRL,
                 (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_COMMIT) | (32'd1 << CTRL_CLEAR_COUNTERS),
                 4'hF, value, err);
      if (!err) tb_error($sformatf("[%0d] second commit accepted while one was pending", smp.index));
      apb.read(REG_CNT_FRAME_GOOD, value);
      if (value < good_before)
        tb_error($sformatf("[%0d] refused CTRL write cleared CNT_FRAME_GOOD (%0d, was %0d)",
                           smp.index, value, good_before));
      wait_commit_done(COMMIT_LIMIT);
      apb.read(REG_CTRL, value);
      apb.read(REG_IRQ_STATUS, irq);
      if (!value[CTRL_COMMIT] && !irq[IRQ_COMMIT_DONE])
        tb_error($sformatf("[%0d] commit completed without IRQ_STATUS.COMMIT_DONE", smp.index));
    endtask

    // Soft reset or disable. Beats already taken always leave, so when BUSY clears no frame may
    // be open at the port, and a frame that was open must have ended with ABORT.
    task close_sequence(bit turn_off);
      logic [31:0] status;
      logic [31:0] status_before;
      logic [31:0] irq;
      logic [31:0] id;
      int aborted = sb.aborted;
      longint closes = (raw != null) ? raw.closes : 0;
      bgm_state_e state;
      longint polls = 0;
      longint off_at;
      write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_CLOSE_DONE);
      apb.read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_CLOSE_DONE]) tb_error($sformatf("[%0d] CLOSE_DONE still set after W1C", smp.index));
      apb.read(REG_STATUS, status_before);
      state = bgm_state_e'(status_before[STATUS_STATE_LSB+:3]);
      $display("[%0d] %s in %s", smp.index, turn_off ? "disable" : "soft reset", state.name());
      off_at = smp.index;
      write_reg(REG_CTRL, turn_off ? 32'd0 : ((32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_SOFT_RESET)));
      do begin
        apb.read(REG_STATUS, status);
        polls++;
      end while (status[STATUS_BUSY] && polls < 1_000_000);
      apb.read(REG_ID, id);
      if (id !== BLOCK_ID) tb_error($sformatf("ID read right after the close gave %08h", id));
      if (status[STATUS_BUSY]) tb_error("STATUS.BUSY stayed set after the close");
      if (sink.open_frame != null)
        tb_error($sformatf("[%0d] frame of %0d beats still open at the port after the close",
                           smp.index, sink.open_frame.beats.size()));
      if (raw == null && status_before[STATUS_FRAME_LOCK] && state inside {ST_TRACK, ST_HOLD} &&
          sb.aborted == aborted)
        tb_error($sformatf("[%0d] no frame ended with ABORT in the close from frame lock",
                           smp.index));
      if (raw != null && state inside {ST_TRACK, ST_HOLD} && raw.closes == closes)
        tb_error($sformatf("[%0d] raw stream not closed with TLAST in the close", smp.index));
      apb.read(REG_IRQ_STATUS, irq);
      if (!irq[IRQ_CLOSE_DONE]) tb_error($sformatf("[%0d] close without CLOSE_DONE", smp.index));
      if (turn_off) begin
        if (status[STATUS_STATE_LSB+:3] != ST_IDLE)
          tb_error($sformatf("[%0d] state %s after disable", smp.index, state_name(status)));
        #(longint'($urandom_range(5000, 100)) * CLOCK_PS);
        write_reg(REG_CTRL, 32'd1 << CTRL_ENABLE);
      end
      off_from.push_back(off_at);
      off_upto.push_back(smp.index);
      sb.allow_gap();
      if (raw != null) raw.restart();
    endtask

    task run_slot(longint length);
      longint start = smp.index;
      int kind = int'($urandom % 4);
      wait_sample(start + longint'($urandom_range(36_000)));
      case (kind)
        0: close_sequence(0);
        1: close_sequence(1);
        2: begin
          longint at = smp.index;
          $display("[%0d] hardware reset", smp.index);
          hw_reset(int'($urandom_range(20, 2)));
          program_startup();
          off_from.push_back(at);
          off_upto.push_back(smp.index);
        end
        default: gains_commit();
      endcase
    endtask

    // A stall long enough to overrun the ring must be counted, and a short one from a nearly
    // empty ring must not be.
    task run_stall(longint length, longint stall_max);
      logic [31:0] status;
      logic [31:0] level;
      logic [31:0] count_before;
      logic [31:0] count_after;
      longint stall = longint'($urandom_range(32'(stall_max), 7200));
      longint start;
      longint ring_samples;
      longint slack;
      bit in_track = 1;
      apb.read(REG_STATUS, status);
      apb.read(REG_RING_LEVEL, level);
      apb.read(REG_CNT_OVERFLOW, count_before);
      start = smp.index;
      $display("[%0d] stall of %0d cycles in %s, ring level %0d", smp.index, stall,
               state_name(status), level);
      sink.stall_left = stall;
      if (($urandom % 2) == 0) begin
        wait_sample(start + stall / 2);
        gains_commit();
      end
      wait_sample(start + stall);
      apb.read(REG_RING_LEVEL, level);
      apb.read(REG_CNT_OVERFLOW, count_after);
      foreach (poll.at[n])
        if (poll.at[n] >= start && poll.at[n] <= start + stall && !(poll.state(n) inside {ST_TRACK, ST_HOLD}))
          in_track = 0;
      if (status[STATUS_STATE_LSB+:3] != ST_TRACK || start < reset_at) in_track = 0;

      // Ring samples written during the stall, and what the output and frame queue can still take
      ring_samples = stall >> tc.dlog2;
      slack = longint'(OUT_FIFO_DEPTH + 32 + 15) * BITS_PER_BEAT * 360_000_000 /
          (longint'(1) << tc.dlog2) / tc.rate;
      $display("[%0d] stall over, %0d ring samples written, overruns %0d to %0d", smp.index,
               ring_samples, count_before, count_after);
      if (in_track && ring_samples > longint'(RING_DEPTH) * 6 / 5 + slack && count_after == count_before)
        tb_error($sformatf("[%0d] stall of %0d ring samples in TRACK without a ring overrun",
                           smp.index, ring_samples));
      if (in_track && ring_samples < longint'(RING_DEPTH) / 2 && count_after != count_before)
        tb_error($sformatf("[%0d] ring overrun in a stall of only %0d ring samples", smp.index,
                           ring_samples));
    endtask

    task run_ready();
      int percents[] = '{100, 100, 100, 90, 60, 30, 10, 5};
      int pick;
      while (smp.index < tc.quiet) begin
        #(longint'($urandom_range(108_000, 7200)) * CLOCK_PS);
        pick = int'($urandom % 8);
        sink.ready_percent = percents[pick];
      end
      sink.ready_percent = 100;
    endtask

    // RANDOM MODE: FINAL CHECKS
    task random_checks();
      logic [31:0] irq;
      logic [31:0] count[NUM_COUNTERS];
      int pairs[][2] = '{
          '{0, IRQ_SLIP},
          '{1, IRQ_LOCK_LOSS},
          '{4, IRQ_OVERFLOW},
          '{5, IRQ_HEAD_LOST},
          '{6, IRQ_FALSE_LOCK},
          '{7, IRQ_EST_FAIL},
          '{8, IRQ_TIMEOUT},
          '{9, IRQ_OVR_BURST}
      };
      int bursts = 0;
      bit tracked = 0;
      apb.read(REG_CTRL, irq);
      if (irq[CTRL_COMMIT]) tb_error("a commit is still pending at the end of the run");
      apb.read(REG_IRQ_STATUS, irq);
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        apb.read(REG_CNT_SLIP + 12'(4 * n), count[n]);
        check_read(REG_CNT_SLIP + 12'(4 * n), count[n]);
      end
      $display("random: %0d bench accesses, %0d refused as expected, IRQ_STATUS %04h", random_ops,
               refused_ops, irq);

      // The specification gives no tolerance for the soft scaling, so the estimate is only shown
      begin
        logic [31:0] ebn0;
        apb.read(REG_EBN0, ebn0);
        if (ebn0 != 0)
          $display("random: EBN0 reads %0d (%.1f dB) at the end", ebn0,
                   10.0 * $log10(real'(ebn0) / 256.0));
      end

      // Interrupt status and counters come from the same event pulses
      foreach (pairs[i]) begin
        int n = pairs[i][0];
        if (count[n] != 0 && !irq[pairs[i][1]])
          tb_error($sformatf("counter %03h = %0d but IRQ_STATUS bit %0d clear",
                             REG_CNT_SLIP + 12'(4 * n), count[n], pairs[i][1]));
        if (count[n] == 0 && irq[pairs[i][1]] && !count_written[n])
          tb_error($sformatf("IRQ_STATUS bit %0d set but counter %03h is 0", pairs[i][1],
                             REG_CNT_SLIP + 12'(4 * n)));
      end
      foreach (poll.at[n]) if (poll.at[n] > reset_at && poll.state(n) == ST_TRACK) tracked = 1;
      if (tracked && !irq[IRQ_LOCK]) tb_error("TRACK seen but IRQ_STATUS.LOCK clear");

      // Flags at the port imply their events. A slip found by the check after a hold puts SLIP
      // on the frame before it and the frame after it, so one count covers two frames.
      if (sb.slip_since_reset > 0 && 2 * count[0] < sb.slip_since_reset)
        tb_error($sformatf("CNT_SLIP = %0d, %0d frames with SLIP", count[0], sb.slip_since_reset));
      if (sb.notrack_since_reset > 0 && count[1] == 0)
        tb_error("frames with NOTRACK after a good frame but CNT_LOCK_LOSS = 0");
      if (sb.gap_since_reset > 0 && count[4] == 0 && count[5] == 0)
        tb_error("frames with GAP but neither CNT_OVERFLOW nor CNT_HEAD_LOST counted");

      // Every burst sent while the datapath ran since the last hardware reset
      foreach (tc.events[i]) begin
        bit off = tc.events[i].at < reset_at + 36_000;
        if (tc.events[i].kind != "burst") continue;
        foreach (off_from[k])
          if (tc.events[i].at <= off_upto[k] && tc.events[i].arg >= off_from[k]) off = 1;
        if (!off) bursts++;
      end
      if (longint'(count[9]) < longint'(bursts))
        tb_error($sformatf("CNT_OVR_BURST = %0d after %0d saturation bursts", count[9], bursts));

      if (raw != null) begin
        raw.report();
        if (count[2] != 0) tb_error($sformatf("CNT_FRAME_GOOD = %0d in raw mode", count[2]));
        $display("raw: CNT_FRAME_FLAGGED = %0d", count[3]);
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
      if (actions_done != tc.actions.size())
        tb_error($sformatf("%0d of %0d timed actions started before the end of the run", actions_done,
                           tc.actions.size()));

      foreach (tc.checks[i]) begin
        chk = tc.checks[i];
        case (chk.key)
          "exact_bits", "align_onset", "frame_bound": ;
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
            longint back = inject.relock_at(poll, sb, chk.arg0, chk.arg1, tc.samples);
            if (back < 0 || back > chk.arg2)
              tb_error($sformatf(
                       "no TRACK with all locks on a marker found after sample %0d by sample %0d%s",
                       chk.arg1, chk.arg2, (back < 0) ? "" : $sformatf(" (at %0d)", back)));
            else
              $display("relock: TRACK with all locks on a new marker %.1f us after sample %0d",
                       real'(back - chk.arg1) / 360.0, chk.arg1);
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
            longint fresh = inject.relock_at(poll, sb, chk.arg0, chk.arg1, tc.samples);
            longint back = (fresh < 0) ? -1 : poll.steady_lock_from(fresh);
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
          "status_low": begin
            foreach (poll.at[n]) begin
              if (poll.at[n] >= chk.arg1 && poll.at[n] <= chk.arg2 &&
                  (poll.status[n] & 32'(chk.arg0)) != 0) begin
                tb_error($sformatf("STATUS %08h at sample %0d, bits %08h must be clear from %0d to %0d",
                                   poll.status[n], poll.at[n], 32'(chk.arg0), chk.arg1, chk.arg2));
                break;
              end
            end
          end
          "state_seen": begin
            bgm_state_e wanted = bgm_state_e'(chk.arg0[2:0]);
            bit seen = 0;
            foreach (poll.at[n])
              if (poll.at[n] >= chk.arg1 && poll.at[n] <= chk.arg2 && poll.state(n) == wanted)
                seen = 1;
            if (!seen)
              tb_error($sformatf("STATUS never shows %s between samples %0d and %0d",
                                 wanted.name(), chk.arg1, chk.arg2));
          end
          // A poll can miss a short exit and re-entry, so a run of polls in one state only
          // bounds the time in it from below.
          "state_bound": begin
            longint since = -1;
            foreach (poll.at[n]) begin
              if (poll.state(n) != bgm_state_e'(chk.arg0[2:0])) since = -1;
              else if (since < 0) since = poll.at[n];
              else if (poll.at[n] - since > chk.arg1) begin
                tb_error($sformatf("STATUS shows %s from sample %0d to %0d, bound %0d samples",
                                   state_name(poll.status[n]), since, poll.at[n], chk.arg1));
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
          "good_between": begin
            int count = 0;
            foreach (sb.matched_good[j])
              if (tc.frames[j].start >= chk.arg0 && tc.frames[j].start < chk.arg1) count++;
            if (longint'(count) < chk.arg2)
              tb_error($sformatf(
                       "%0d good frames sent between samples %0d and %0d, expected at least %0d",
                       count,
                       chk.arg0,
                       chk.arg1,
                       chk.arg2
                       ));
          end
          "raw_between": begin
            int count = (raw != null) ? raw.verified_between(chk.arg0, chk.arg1) : 0;
            if (longint'(count) < chk.arg2)
              tb_error($sformatf(
                       "%0d raw beats checked between stream bits %0d and %0d, expected at least %0d",
                       count,
                       chk.arg0,
                       chk.arg1,
                       chk.arg2
                       ));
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
      if (raw == null && value != sb.flagged_since_reset)
        tb_error($sformatf(
                 "CNT_FRAME_FLAGGED = %0d, %0d flagged frames seen at the port",
                 value,
                 sb.flagged_since_reset
                 ));
      events.final_checks(poll, sb);
      inject.final_checks(poll, sb, events);
      blanks.final_checks(poll, events, sb);
      blanks.check_counters(apb, poll, irq_seen);
      check_skip_count();
    endtask

    // Each search past the limit counts once, and its SKIP reaches the next delivered frame, so the
    // count leads the frames with SKIP by at most the one still pending
    task check_skip_count();
      logic [31:0] count;
      logic [31:0] irq;
      bit err;
      apb.access(0, CNT_FRAME_SKIP_ADDR, '0, 4'hF, count, err);
      if (err) begin
        tb_error("CNT_FRAME_SKIP read answered PSLVERR");
        return;
      end
      apb.read(REG_IRQ_STATUS, irq);
      $display("CNT_FRAME_SKIP = %0d, %0d frames with SKIP since reset", count,
               sb.skip_since_reset);
      if (longint'(count) < longint'(sb.skip_since_reset) ||
          longint'(count) > longint'(sb.skip_since_reset) + 1)
        tb_error($sformatf("CNT_FRAME_SKIP = %0d with %0d frames delivered with SKIP", count,
                           sb.skip_since_reset));
      if (count != 0 && !irq[IRQ_FRAME_SKIP_BIT])
        tb_error($sformatf("CNT_FRAME_SKIP = %0d but IRQ_STATUS.FRAME_SKIP clear", count));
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
      sb.streaming = 1;
      fork
        run_poll();
        run_lock_poll();
        run_actions();
        events.run(apb, smp);
        inject.run(apb, smp, poll);
      join_none
      if (tc.random_mode) begin
        fork
          run_ready();
        join_none
      end

      // One wake-up per clock drives the samples and serves the sink
      do begin
        @(apb_vif.cb);
        sink.step();
        smp.step(more);
        trace.step(smp.index, longint'(apb_vif.ring_wr_index), longint'(apb_vif.ring_rd_index));
        if (!more) drain_left--;
      end while (drain_left > 0);
      apb_vif.cb.tready <= 1'b0;
      finished = 1;
      inject.done = 1;
      final_checks();
      lock_poll_report();
      if (tc.random_mode) random_checks();
      if (error_count > 0) $fatal(1, "%0d errors", error_count);
    endtask
  endclass

  /* verilator lint_on ZERODLY */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
endpackage
