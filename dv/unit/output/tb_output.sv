// Unit testbench of the AXI4-Stream output, checked against a queue model.
module tb_output;
  import bgm_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int TARGET_BEATS = 15_000;
  localparam int CREDIT_LIMIT = OUT_FIFO_DEPTH - OUT_CREDIT_BEATS;
  localparam int IN_FLIGHT = 40;  // beats the sender may still emit after credit drops

  // DUT
  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    beat_valid;
  bgm_beat_t               beat;
  logic                    credit;
  logic                    drained;
  logic                    tvalid;
  logic                    tready;
  logic      [AXIS_DW-1:0] tdata;
  logic                    tlast;
  logic      [AXIS_UW-1:0] tuser;

  always #1 clk = ~clk;

  bgm_output u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .o_credit    (credit),
      .o_drained   (drained),
      .o_tvalid    (tvalid),
      .i_tready    (tready),
      .o_tdata     (tdata),
      .o_tlast     (tlast),
      .o_tuser     (tuser)
  );

  // REFERENCE QUEUE
  bgm_beat_t model                 [$];
  int        count = 0;
  int        cycle = 0;
  int        sent = 0;
  int        received = 0;
  int        credit_low_cycles = 0;
  int        max_count = 0;
  logic      tvalid_before = 1'b0;
  logic      tready_before = 1'b0;
  logic      rst_before = 1'b0;
  bgm_beat_t held;

  always @(posedge clk) begin
    int next_count;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES)
      $fatal(
          1, "watchdog at cycle %0d: sent %0d received %0d stored %0d", cycle, sent, received, count
      );
    rst_before    <= !rst_n;
    tvalid_before <= tvalid;
    tready_before <= tready;
    held          <= '{data: tdata, last: tlast, user: tuser};
    if (!rst_n) begin
      if (tvalid) $fatal(1, "tvalid during reset");
      model.delete();
      count <= 0;
    end else begin
      if (rst_before && tvalid) $fatal(1, "tvalid in the first cycle after reset");
      if (tvalid_before && !tready_before && !rst_before) begin
        if (!tvalid) $fatal(1, "tvalid dropped without a handshake");
        if ({tdata, tlast, tuser} !== {held.data, held.last, held.user})
          $fatal(1, "data changed while waiting");
      end
      if (credit !== (count <= CREDIT_LIMIT)) $fatal(1, "credit %b with %0d stored", credit, count);
      if (drained !== (count == 0)) $fatal(1, "drained %b with %0d stored", drained, count);
      if (!credit) credit_low_cycles <= credit_low_cycles + 1;
      next_count = count;
      if (beat_valid) begin
        if (count >= OUT_FIFO_DEPTH) $fatal(1, "sender overflowed the FIFO");
        model.push_back(beat);
        next_count++;
      end
      if (tvalid && tready) begin
        if (model.size() == 0) $fatal(1, "beat out of an empty FIFO");
        if ({tdata, tlast, tuser} !== {model[0].data, model[0].last, model[0].user})
          $fatal(
              1,
              "beat %0d: got %h %b %h, expected %h %b %h",
              received,
              tdata,
              tlast,
              tuser,
              model[0].data,
              model[0].last,
              model[0].user
          );
        void'(model.pop_front());
        received <= received + 1;
        next_count--;
      end
      count <= next_count;
      if (next_count > max_count) max_count <= next_count;
    end
  end

  // SENDER
  // Bursts of back-to-back beats, as from the frame synchronizer flush, between sparse beats.
  int budget = IN_FLIGHT;
  int burst_left = 0;
  int pause_left = 0;

  initial void'($urandom(7));

  always @(posedge clk) begin
    logic send;
    if (!rst_n) begin
      beat_valid <= 1'b0;
      burst_left = 0;
    end else begin
      if (credit) budget = IN_FLIGHT;
      if (pause_left > 0) begin
        pause_left--;
      end else if (burst_left == 0) begin
        burst_left = ($urandom_range(0, 9) == 0) ? $urandom_range(2, 34) : 1;
      end
      send = (pause_left == 0) && (burst_left > 0) && (sent < TARGET_BEATS)
           && (credit || budget > 0);
      beat_valid <= send;
      if (send) begin
        beat.data <= {16'(sent), 16'($urandom())};
        beat.last <= $urandom_range(0, 7) == 0;
        beat.user <= 16'($urandom());
        sent++;
        burst_left--;
        if (!credit) budget--;
        if (burst_left == 0) pause_left = $urandom_range(0, 40);
      end
    end
  end

  // CONSUMER
  // Inputs are driven on the falling edge, away from the sampling edge.
  // Phases of full rate, random rate and long stalls that fill the FIFO past the credit limit.
  initial begin
    int phase;
    int length;
    tready = 1'b0;
    forever begin
      phase  = $urandom_range(0, 3);
      length = $urandom_range(200, 3000);
      for (int k = 0; k < length; k++) begin
        case (phase)
          0: tready = 1'b1;
          1: tready = $urandom_range(0, 1) == 0;
          2: tready = $urandom_range(0, 15) == 0;
          default: tready = 1'b0;
        endcase
        @(negedge clk);
      end
    end
  end

  // RESET AND END
  initial begin
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // Reset in mid traffic, while a beat waits on the bus
    do @(negedge clk); while (sent < TARGET_BEATS / 3);
    do @(negedge clk); while (!(tvalid && !tready));
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    do @(negedge clk); while (sent < TARGET_BEATS);
    repeat (20) @(negedge clk);
    force tready = 1'b1;
    do @(negedge clk); while (!drained);
    repeat (10) @(negedge clk);
    if (model.size() != 0) $fatal(1, "%0d beats never came out", model.size());
    if (credit_low_cycles == 0) $fatal(1, "credit never dropped");
    $display("sent %0d received %0d, peak stored %0d, credit low for %0d cycles", sent, received,
             max_count, credit_low_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
