// Constrained-random scenario of the top-level bench, written out as a case for the model.
package bgm_tb_scenario_pkg;
  import bgm_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  localparam int F_CLK_KHZ = 360_000;
  localparam int RATE_MIN_KBPS = 1_000;
  localparam int RATE_MAX_KBPS = 90_000;
  localparam int FREQ_MAX_HZ = 200_000;
  localparam int RAMP_MAX_HZ_S = 3_000;
  localparam int FRAME_MIN_US = 40;
  localparam int FRAME_MAX_US = 400;
  localparam int FRAME_MAX_BITS = 16_384;
  localparam int MAX_PHASES = 4;
  localparam int BLIND_RETRY_US = 400;
  localparam int PULLIN_MARGIN_US = 1_500;  // pull-in, verify and the first TRACK

  typedef enum int {
    PH_FADE,
    PH_DROPOUT,
    PH_JUMP,
    PH_BURST,
    PH_SLOT,
    PH_STALL,
    PH_RECONFIG
  } bgm_phase_e;

  // One stretch of the run after the first lock, with the time the block needs to recover
  class bgm_phase;
    bgm_phase_e kind;
    int         at_us;
    int         length_us;  // event length (fade, dropout, burst) or longest stall
    int         slot_us;  // whole stretch, recovery and three frames included
    int         recover_us;  // good frames expected from at_us + recover_us on
    int         depth_db;
    int         level_db;
    int         deg;
    int         commit_us;
  endclass

  class bgm_scenario;
    int unsigned seed;

    // LINK
    rand int       rate_kbps;
    rand int       decim;
    rand int       freq_hz;
    rand int       ramp_hz_s;
    rand int       ebn0_tenths;
    rand int       phase_deg;
    rand int       timing_permille;
    rand int       onset_margin_us;
    rand int       est_code;

    // FRAMING
    rand int       marker_bytes;
    rand bit [63:0] marker;
    rand int       frame_bytes;
    rand int       tolerance;
    rand bit       raw_mode;

    // PHASE COUNTS
    rand int       fades;
    rand int       dropouts;
    rand int       jumps;
    rand int       bursts;
    rand int       slots;
    rand int       stalls;
    rand int       reconfigs;

    // RECONFIGURATION TARGET
    rand int       reconfig_kind;  // 0 rate, 1 framing, 2 both
    rand int       new_rate_kbps;
    rand int       new_decim;
    rand int       new_marker_bytes;
    rand bit [63:0] new_marker;
    rand int       new_frame_bytes;
    rand int       new_tolerance;
    rand int       commit_offset_us;

    // FILLED IN POST_RANDOMIZE
    bgm_phase      phases[$];
    int            onset_us;
    int            presence_timeout_us;
    int            est_us;
    int            lock_within_us;
    int            quiet_us;
    int            duration_us;

    constraint c_rate {
      rate_kbps inside {[RATE_MIN_KBPS : RATE_MAX_KBPS]};
      rate_kbps dist {
        [1_000 : 3_999] :/ 2,
        [4_000 : 19_999] :/ 3,
        [20_000 : 90_000] :/ 3
      };
      decim inside {1, 2, 4, 8, 16, 32, 64};
      4 * rate_kbps * decim <= F_CLK_KHZ;
      8 * rate_kbps * decim >= F_CLK_KHZ;
    }

    constraint c_channel {
      freq_hz inside {[-FREQ_MAX_HZ : FREQ_MAX_HZ]};
      ramp_hz_s inside {[-RAMP_MAX_HZ_S : RAMP_MAX_HZ_S]};
      ebn0_tenths inside {[140 : 300]};
      phase_deg inside {[0 : 359]};
      timing_permille inside {[0 : 999]};
      onset_margin_us inside {[50 : 300]};
    }

    // Below 4 Mbps a 1,024-point estimate has no margin
    constraint c_estimate {
      est_code inside {[0 : 1]};
      rate_kbps < 4_000 -> est_code == 1;
    }

    // A short marker with a loose tolerance is found in random payload so often that the
    // synchronizer keeps opening false frames, so both are limited
    constraint c_framing {
      marker_bytes inside {[2 : 8]};
      frame_bytes * 8 >= marker_bytes * 8 + MIN_PAYLOAD_BITS;
      frame_bytes * 8 <= FRAME_MAX_BITS;
      frame_bytes * 8 * 1000 >= rate_kbps * FRAME_MIN_US;
      frame_bytes * 8 * 1000 <= rate_kbps * FRAME_MAX_US;
      marker_bytes == 2 -> frame_bytes * 8 <= 2048;
      tolerance inside {[0 : 6]};
      tolerance <= marker_bytes - 2;
      raw_mode dist {
        1 := 1,
        0 := 3
      };
    }

    constraint c_phases {
      fades inside {[0 : 1]};
      dropouts inside {[0 : 2]};
      jumps inside {[0 : 2]};
      bursts inside {[0 : 2]};
      slots inside {[0 : 2]};
      stalls inside {[0 : 2]};
      reconfigs inside {[0 : 1]};
      fades + dropouts + jumps + bursts + slots + stalls + reconfigs inside {[1 : MAX_PHASES]};
    }

    constraint c_reconfig {
      reconfig_kind inside {[0 : 2]};
      raw_mode -> reconfig_kind == 0;
      new_rate_kbps inside {[RATE_MIN_KBPS : RATE_MAX_KBPS]};
      new_decim inside {1, 2, 4, 8, 16, 32, 64};
      4 * new_rate_kbps * new_decim <= F_CLK_KHZ;
      8 * new_rate_kbps * new_decim >= F_CLK_KHZ;
      new_rate_kbps < 4_000 -> est_code == 1;
      new_rate_kbps * 4 >= rate_kbps;
      new_rate_kbps <= rate_kbps * 4;
      new_marker_bytes inside {[2 : 8]};
      new_frame_bytes * 8 >= new_marker_bytes * 8 + MIN_PAYLOAD_BITS;
      new_frame_bytes * 8 <= FRAME_MAX_BITS;
      new_frame_bytes * 8 * 1000 >= new_rate_kbps * FRAME_MIN_US;
      new_frame_bytes * 8 * 1000 <= new_rate_kbps * FRAME_MAX_US;
      new_marker_bytes == 2 -> new_frame_bytes * 8 <= 2048;
      new_tolerance inside {[0 : 6]};
      new_tolerance <= new_marker_bytes - 2;
      reconfig_kind == 1 -> new_rate_kbps == rate_kbps && new_decim == decim;
      reconfig_kind == 0 -> new_marker_bytes == marker_bytes && new_frame_bytes == frame_bytes &&
          new_marker == marker && new_tolerance == tolerance;
      reconfig_kind != 0 -> new_marker != marker;
      commit_offset_us inside {[-200 : 100]};
    }

    function new(int unsigned value);
      seed = value;
      this.srandom(value);
      void'($urandom(value));
    endfunction

    function int frame_us(int bits, int rate);
      return (bits * 1000 + rate - 1) / rate;
    endfunction

    function int pick(int low, int high);
      return low + int'($urandom_range(32'(high - low)));
    endfunction

    // Orders the phases at random and lays them out after the first lock, each long enough for
    // the block to recover and deliver three frames.
    function void post_randomize();
      bgm_phase_e kinds[$];
      int rate = rate_kbps;
      int frame_bits = frame_bytes * 8;
      int d = decim;
      int t;

      est_us = (est_code == 0) ? 854 : 1707;
      onset_us = (8 * 1024 * decim + F_CLK_KHZ / 1000 - 1) / (F_CLK_KHZ / 1000) + onset_margin_us;
      lock_within_us = est_us + PULLIN_MARGIN_US;

      // A blind retry before the onset would estimate on noise, so the retry comes after it. It
      // is still needed after every reset, because a signal already present is never detected.
      presence_timeout_us = onset_us + BLIND_RETRY_US;

      repeat (fades) kinds.push_back(PH_FADE);
      repeat (dropouts) kinds.push_back(PH_DROPOUT);
      repeat (jumps) kinds.push_back(PH_JUMP);
      repeat (bursts) kinds.push_back(PH_BURST);
      repeat (slots) kinds.push_back(PH_SLOT);
      repeat (stalls) kinds.push_back(PH_STALL);
      kinds.shuffle();
      if (reconfigs > 0) kinds.push_back(PH_RECONFIG);

      t = onset_us + lock_within_us + 2 * frame_us(frame_bits, rate) + frame_us(FLAG_LAG, rate);
      phases.delete();
      foreach (kinds[i]) begin
        bgm_phase ph = new;
        ph.kind = kinds[i];
        ph.at_us = t;
        case (ph.kind)
          PH_FADE: begin
            ph.length_us  = pick(30, 150);
            ph.depth_db   = pick(10, 20);
            ph.recover_us = ph.length_us + 300;
          end
          PH_DROPOUT: begin
            ph.length_us  = pick(100, 200);
            ph.recover_us = ph.length_us + est_us + PULLIN_MARGIN_US;
          end
          PH_JUMP: begin
            ph.deg = raw_mode ? ((pick(0, 1) != 0) ? 90 : -90) : (pick(0, 2) - 1) * 90;
            if (ph.deg == 0) ph.deg = 180;
            ph.recover_us = 1000;
          end
          PH_BURST: begin
            ph.length_us  = pick(10, 40);
            ph.level_db   = pick(20, 30);
            ph.recover_us = ph.length_us + 1000;
          end
          PH_SLOT: ph.recover_us = presence_timeout_us + est_us + PULLIN_MARGIN_US;
          PH_STALL: begin
            // Long enough to overrun the ring at D of 16 or less
            ph.length_us  = pick(20, 3000);
            ph.recover_us = ph.length_us + 1000;
          end
          PH_RECONFIG: begin
            ph.commit_us = t + commit_offset_us;
            rate = new_rate_kbps;
            frame_bits = new_frame_bytes * 8;
            d = new_decim;
            ph.recover_us = 500 + est_us + PULLIN_MARGIN_US + 200;
          end
          default: ;
        endcase
        ph.slot_us = ph.recover_us + 3 * frame_us(frame_bits, rate) + frame_us(FLAG_LAG, rate) + 100;
        t += ph.slot_us;
        phases.push_back(ph);
      end
      quiet_us = t;
      duration_us = t + frame_us(frame_bits, rate) + 200;
    endfunction

    function string hex64(bit [63:0] value, int bytes);
      return $sformatf("\"0x%0h\"", value & ((64'd1 << (8 * bytes)) - 64'd1));
    endfunction

    function void write_json(string path);
      int fd = $fopen(path, "w");
      string sep;
      int rate = rate_kbps;
      if (fd == 0) $fatal(1, "cannot write %s", path);
      $fdisplay(fd, "{");
      $fdisplay(fd, "  \"seed\": %0d,", seed);
      $fdisplay(fd, "  \"rate_bps\": %0d,", rate_kbps * 1000);
      $fdisplay(fd, "  \"dlog2\": %0d,", $clog2(decim));
      $fdisplay(fd, "  \"duration_us\": %0d,", duration_us);
      $fdisplay(fd, "  \"onset_us\": %0d,", onset_us);
      $fdisplay(fd, "  \"ebn0_db\": %0d.%0d,", ebn0_tenths / 10, ebn0_tenths % 10);
      $fdisplay(fd, "  \"phase_deg\": %0d,", phase_deg);
      $fdisplay(fd, "  \"timing_offset\": 0.%03d,", timing_permille);
      $fdisplay(fd, "  \"freq_hz\": %0d,", freq_hz);
      $fdisplay(fd, "  \"ramp_hz_s\": %0d,", ramp_hz_s);
      $fdisplay(fd, "  \"marker\": %s,", hex64(marker, marker_bytes));
      $fdisplay(fd, "  \"marker_len\": %0d,", marker_bytes * 8);
      $fdisplay(fd, "  \"frame_len\": %0d,", frame_bytes * 8);
      $fdisplay(fd, "  \"fs_tolerance\": %0d,", tolerance);
      $fdisplay(fd, "  \"raw_mode\": %0d,", raw_mode);
      $fdisplay(fd, "  \"est_points\": %0d,", 1024 << est_code);
      $fdisplay(fd, "  \"to_presence_us\": %0d,", presence_timeout_us);

      // Channel events
      foreach (phases[i]) begin
        bgm_phase ph = phases[i];
        case (ph.kind)
          PH_FADE:
          $fdisplay(fd, "  \"fades\": [{\"at_us\": %0d, \"length_us\": %0d, \"depth_db\": %0d}],",
                    ph.at_us, ph.length_us, ph.depth_db);
          default: ;
        endcase
      end
      sep = "";
      $fwrite(fd, "  \"dropouts\": [");
      foreach (phases[i]) begin
        if (phases[i].kind != PH_DROPOUT) continue;
        $fwrite(fd, "%s{\"at_us\": %0d, \"length_us\": %0d}", sep, phases[i].at_us,
                phases[i].length_us);
        sep = ", ";
      end
      $fdisplay(fd, "],");
      sep = "";
      $fwrite(fd, "  \"phase_jumps\": [");
      foreach (phases[i]) begin
        if (phases[i].kind != PH_JUMP) continue;
        $fwrite(fd, "%s{\"at_us\": %0d, \"deg\": %0d}", sep, phases[i].at_us, phases[i].deg);
        sep = ", ";
      end
      $fdisplay(fd, "],");
      sep = "";
      $fwrite(fd, "  \"bursts\": [");
      foreach (phases[i]) begin
        if (phases[i].kind != PH_BURST) continue;
        $fwrite(fd, "%s{\"at_us\": %0d, \"length_us\": %0d, \"level_db\": %0d}", sep,
                phases[i].at_us, phases[i].length_us, phases[i].level_db);
        sep = ", ";
      end
      $fdisplay(fd, "],");

      // Reconfiguration with the transmitter
      sep = "";
      $fwrite(fd, "  \"rate_changes\": [");
      foreach (phases[i]) begin
        if (phases[i].kind != PH_RECONFIG) continue;
        $fwrite(fd,
                "%s{\"at_us\": %0d, \"commit_us\": %0d, \"rate_bps\": %0d, \"dlog2\": %0d, \"marker\": %s, \"marker_len\": %0d, \"frame_len\": %0d, \"fs_tolerance\": %0d}",
                sep, phases[i].at_us, phases[i].commit_us, new_rate_kbps * 1000, $clog2(new_decim),
                hex64(new_marker, new_marker_bytes), new_marker_bytes * 8, new_frame_bytes * 8,
                new_tolerance);
        sep = ", ";
      end
      $fdisplay(fd, "],");

      // Bench phases, whose stimulus the bench draws during the run
      sep = "";
      $fwrite(fd, "  \"actions\": [");
      foreach (phases[i]) begin
        if (phases[i].kind == PH_SLOT) begin
          $fwrite(fd, "%s{\"at_us\": %0d, \"kind\": \"slot\", \"length_us\": %0d}", sep,
                  phases[i].at_us, phases[i].slot_us);
          sep = ", ";
        end else if (phases[i].kind == PH_STALL) begin
          $fwrite(fd,
                  "%s{\"at_us\": %0d, \"kind\": \"backpressure\", \"length_us\": %0d, \"stall_max_us\": %0d}",
                  sep, phases[i].at_us, phases[i].slot_us, phases[i].length_us);
          sep = ", ";
        end
      end
      $fdisplay(fd, "],");

      // Expectations
      $fdisplay(fd, "  \"expect\": {");
      // Good frames are judged against the channel's own error bound, and up to 4 Mbps the ring
      // must deliver every frame from the onset on
      $fdisplay(fd, "    \"exact_bits\": 0, \"align_onset\": %0d, \"lock_within_us\": %0d,",
                rate_kbps <= 4_000, lock_within_us);
      $fdisplay(fd, "    \"min_good_frames\": %0d,", raw_mode ? 0 : 3);
      $fdisplay(fd,
                "    \"flag_dropouts\": true, \"flag_jumps\": true, \"flag_bursts\": true, \"flag_fades\": true,");
      sep = "";
      $fwrite(fd, "    \"good_between\": [");
      foreach (phases[i]) begin
        int from_us = phases[i].at_us + phases[i].recover_us;
        int until_us = phases[i].at_us + phases[i].slot_us;
        $fwrite(fd, "%s[%0d, %0d, 1]", sep, from_us, until_us);
        sep = ", ";
      end
      $fdisplay(fd, "]");
      $fdisplay(fd, "  },");
      $fdisplay(fd,
                "  \"bench\": {\"random\": 1, \"seed\": %0d, \"quiet_us\": %0d, \"drain_us\": 400, \"match_window\": 1024}",
                seed, quiet_us);
      $fdisplay(fd, "}");
      $fclose(fd);
    endfunction

    function void show();
      $display("scenario %0d: %0d kbps, D = %0d, %0d Hz, %0d Hz/s, %0d.%0d dB, onset %0d us, %0d us",
               seed, rate_kbps, decim, freq_hz, ramp_hz_s, ebn0_tenths / 10, ebn0_tenths % 10,
               onset_us, duration_us);
      $display("scenario %0d: marker %0d bits, frame %0d bits, tolerance %0d, %s", seed,
               marker_bytes * 8, frame_bytes * 8, tolerance, raw_mode ? "raw" : "framed");
      foreach (phases[i]) begin
        $display("scenario %0d: %s at %0d us for %0d us, slot %0d us", seed,
                 phases[i].kind.name(), phases[i].at_us, phases[i].length_us, phases[i].slot_us);
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */
endpackage
