// Unit testbench of the frame synchronizer, checked against the bit-serial model in gen.py.
module tb_framesync;
  import bgm_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SETTLE_CYCLES = 60;
  localparam int CLOSE_TIMEOUT = 2000;

  // DUT
  logic             clk = 1'b0;
  logic             rst_n;
  logic             clear;
  bgm_fcfg_t        fcfg;
  logic             cfg_load;
  logic             valid;
  bgm_bit_t         bit_in;
  logic             close_req;
  logic      [15:0] search_margin;
  logic             closed;
  logic             beat_valid;
  bgm_beat_t        beat;
  logic             locked;
  logic             boundary;
  logic             fcfg_done;
  logic      [ 1:0] rotation;
  logic             slip;
  logic             frame_good;
  logic             frame_flagged;
  logic             lock_event;
  logic             loss_event;
  logic             skip_event;

  always #1 clk = ~clk;

  bgm_framesync u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_fcfg         (fcfg),
      .i_cfg_load     (cfg_load),
      .i_valid        (valid),
      .i_bit          (bit_in),
      .i_close_req    (close_req),
      .i_search_margin(search_margin),
      .o_closed       (closed),
      .o_beat_valid   (beat_valid),
      .o_beat         (beat),
      .o_locked       (locked),
      .o_boundary     (boundary),
      .o_fcfg_done    (fcfg_done),
      .o_rotation     (rotation),
      .o_slip         (slip),
      .o_frame_good   (frame_good),
      .o_frame_flagged(frame_flagged),
      .o_lock_event   (lock_event),
      .o_loss_event   (loss_event),
      .o_skip_event   (skip_event)
  );

  // EXPECTED BEATS
  logic  [31:0] exp_data                                                      [$];
  logic         exp_last                                                      [$];
  logic  [15:0] exp_user                                                      [$];
  int           exp_events                                                    [9];
  int           got_events                                                    [9];
  int           skip_balance = 0;  // SKIP events not yet on a delivered frame
  int           beat_count = 0;
  int           cycle = 0;
  string        dir;

  initial begin
    int          fd;
    logic [31:0] data;
    logic [ 3:0] last;
    logic [15:0] user;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    while ($fscanf(
        fd, "%h %h %h", data, last, user
    ) == 3) begin
      exp_data.push_back(data);
      exp_last.push_back(last[0]);
      exp_user.push_back(user);
    end
    $fclose(fd);
    fd = $fopen({dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open events.txt");
    if ($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h",
            exp_events[0],
            exp_events[1],
            exp_events[2],
            exp_events[3],
            exp_events[4],
            exp_events[5],
            exp_events[6],
            exp_events[7],
            exp_events[8]
        ) != 9)
      $fatal(1, "bad events.txt");
    $fclose(fd);
  end

  // MONITOR
  logic locked_before = 1'b0;

  always @(posedge clk) begin
    locked_before <= locked;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
    if (rst_n && beat_valid) begin
      if (beat_count >= exp_data.size()) $fatal(1, "unexpected beat %0d: %h", beat_count, beat);
      if (beat.data !== exp_data[beat_count] || beat.last !== exp_last[beat_count]
          || beat.user !== exp_user[beat_count]) begin
        $fatal(1, "beat %0d: got data %h last %b user %h, expected data %h last %b user %h",
               beat_count, beat.data, beat.last, beat.user, exp_data[beat_count],
               exp_last[beat_count], exp_user[beat_count]);
      end
      beat_count <= beat_count + 1;
    end
    // A clear or reset drops a pending SKIP, so the balance starts again there.
    if (!rst_n || clear) begin
      skip_balance <= 0;
    end else begin
      skip_balance <= skip_balance + int'(skip_event)
          - int'(beat_valid && beat.last && beat.user[USER_SKIP]);
      if (skip_balance < 0 || skip_balance > 1)
        $fatal(1, "%0d SKIP events wait for a frame at cycle %0d", skip_balance, cycle);
    end
    if (rst_n) begin
      got_events[1] <= got_events[1] + int'(lock_event);
      got_events[2] <= got_events[2] + int'(loss_event);
      got_events[3] <= got_events[3] + int'(slip);
      got_events[4] <= got_events[4] + int'(fcfg_done);
      got_events[5] <= got_events[5] + int'(boundary);
      got_events[6] <= got_events[6] + int'(frame_good);
      got_events[7] <= got_events[7] + int'(frame_flagged);
      got_events[8] <= got_events[8] + int'(skip_event);
      if (boundary && !locked_before) $fatal(1, "boundary while not locked");
      if (closed && beat_valid) $fatal(1, "beat while closed");
    end
  end

  // STIMULUS
  // Inputs are driven on the falling edge, away from the sampling edge.
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    int    fd;
    string op;
    logic [127:0] value;
    int    spacing;
    int    wait_count;
    int    ops = 0;
    rst_n         = 1'b0;
    clear         = 1'b0;
    cfg_load      = 1'b0;
    valid         = 1'b0;
    bit_in        = '0;
    close_req     = 1'b0;
    fcfg          = '0;
    search_margin = '0;
    for (int k = 0; k < 9; k++) got_events[k] = 0;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    while ($fscanf(
        fd, "%s %h %h", op, value, spacing
    ) == 3) begin
      ops++;
      if (op != "B") valid = 1'b0;
      case (op)
        "B": begin
          valid             = 1'b1;
          bit_in            = '0;
          bit_in.soft_value = value[19:16];
          bit_in.flags      = bgm_flags_t'(value[12:0]);
          @(negedge clk);
          if (spacing != 0) begin
            valid = 1'b0;
            idle(spacing);
          end
        end
        "P": begin
          idle(SETTLE_CYCLES);
          fcfg = bgm_fcfg_t'(value[$bits(bgm_fcfg_t)-1:0]);
          @(negedge clk);
        end
        "R": begin
          idle(SETTLE_CYCLES);
          rst_n = 1'b0;
          idle(4);
          rst_n = 1'b1;
          @(negedge clk);
        end
        "M": begin
          idle(SETTLE_CYCLES);
          search_margin = value[15:0];
          @(negedge clk);
        end
        "L": begin
          idle(SETTLE_CYCLES);
          cfg_load = 1'b1;
          @(negedge clk);
          cfg_load = 1'b0;
        end
        "K": begin
          idle(SETTLE_CYCLES);
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
        end
        "C": begin
          idle(SETTLE_CYCLES);
          close_req  = 1'b1;
          wait_count = 0;
          do begin
            @(negedge clk);
            wait_count++;
            if (wait_count > CLOSE_TIMEOUT) $fatal(1, "close did not complete");
          end while (!closed);
          idle(8);
          if (!closed) $fatal(1, "closed dropped while the request is held");
          clear = 1'b1;
          @(negedge clk);
          clear     = 1'b0;
          close_req = 1'b0;
          @(negedge clk);
        end
        "E": begin
          idle(4 * SETTLE_CYCLES);
        end
        default: $fatal(1, "unknown op %s", op);
      endcase
    end
    $fclose(fd);
    got_events[0] = beat_count;
    $display(
        "beats %0d lock %0d loss %0d slip %0d done %0d boundary %0d good %0d flagged %0d skip %0d",
        got_events[0], got_events[1], got_events[2], got_events[3], got_events[4], got_events[5],
        got_events[6], got_events[7], got_events[8]);
    for (int k = 0; k < 9; k++) begin
      if (got_events[k] != exp_events[k])
        $fatal(1, "event count %0d: got %0d, expected %0d", k, got_events[k], exp_events[k]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
