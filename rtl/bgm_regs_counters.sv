// Event counters, interrupt status and the interrupt line of the register file.
module bgm_regs_counters
  import bgm_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  bgm_events_t                          i_events,
    input  logic                                 i_commit_done,
    input  logic                                 i_close_done,
    input  logic        [NUM_COUNTERS-1:0]       i_count_clear,  // write to one counter
    input  logic                                 i_clear_all,    // CTRL.CLEAR_COUNTERS
    input  logic        [     NUM_IRQ-1:0]       i_irq_clear,    // W1C bits, strobes applied
    input  logic        [     NUM_IRQ-1:0]       i_irq_enable,
    output logic        [NUM_COUNTERS-1:0][31:0] o_count,
    output logic        [     NUM_IRQ-1:0]       o_irq_status,
    output logic                                 o_irq
);

  localparam logic [31:0] COUNT_MAX = '1;

  // EVENT MAPPING
  logic [NUM_COUNTERS-1:0] count_event;
  logic [     NUM_IRQ-1:0] irq_event;

  always_comb begin
    count_event    = '0;
    count_event[0] = i_events.slip;
    count_event[1] = i_events.lock_loss;
    count_event[2] = i_events.frame_good;
    count_event[3] = i_events.frame_flagged;
    count_event[4] = i_events.overflow;
    count_event[5] = i_events.head_lost;
    count_event[6] = i_events.false_lock;
    count_event[7] = i_events.est_fail;
    count_event[8] = i_events.timeout;
    count_event[9] = i_events.ovr_burst;
    count_event[10] = i_events.frame_skip;
  end

  always_comb begin
    irq_event                  = '0;
    irq_event[IRQ_LOCK]        = i_events.lock;
    irq_event[IRQ_LOCK_LOSS]   = i_events.lock_loss;
    irq_event[IRQ_SLIP]        = i_events.slip;
    irq_event[IRQ_OVERFLOW]    = i_events.overflow;
    irq_event[IRQ_OVR_BURST]   = i_events.ovr_burst;
    irq_event[IRQ_FRAME_LOCK]  = i_events.frame_lock;
    irq_event[IRQ_FRAME_LOSS]  = i_events.frame_loss;
    irq_event[IRQ_FALSE_LOCK]  = i_events.false_lock;
    irq_event[IRQ_EST_FAIL]    = i_events.est_fail;
    irq_event[IRQ_TIMEOUT]     = i_events.timeout;
    irq_event[IRQ_EST_DONE]    = i_events.est_done;
    irq_event[IRQ_HEAD_LOST]   = i_events.head_lost;
    irq_event[IRQ_COMMIT_DONE] = i_commit_done;
    irq_event[IRQ_CLOSE_DONE]  = i_close_done;
    irq_event[IRQ_FRAME_SKIP]  = i_events.frame_skip;
  end

  // COUNTERS
  // A clear and an event in the same cycle leave the counter at 1, so no event is lost.
  logic [NUM_COUNTERS-1:0][31:0] count_r;
  logic [NUM_COUNTERS-1:0][31:0] count_nxt;

  always_comb begin
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (i_clear_all || i_count_clear[n]) begin
        count_nxt[n] = {31'd0, count_event[n]};
      end else if (count_event[n] && count_r[n] != COUNT_MAX) begin
        count_nxt[n] = count_r[n] + 32'd1;
      end else begin
        count_nxt[n] = count_r[n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // INTERRUPT STATUS
  // A new event wins over a W1C of the same bit in the same cycle.
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic               irq_r;
  logic               irq_nxt;

  always_comb begin
    irq_status_nxt = (irq_status_r & ~i_irq_clear) | irq_event;
    irq_nxt        = |(irq_status_r & i_irq_enable);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= irq_nxt;
    end
  end

  assign o_count      = count_r;
  assign o_irq_status = irq_status_r;
  assign o_irq        = irq_r && i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_count_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r[n] == COUNT_MAX && count_event[n] && !i_clear_all && !i_count_clear[n])
      |=> count_r[n] == COUNT_MAX)
    else $error("counter %0d wrapped", n);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_all || i_count_clear[n]) |=> count_r[n] == {31'd0, $past(
        count_event[n]
    )})
    else $error("counter %0d clear", n);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1) o_irq == $past(
      |(irq_status_r & i_irq_enable)
  ))
  else $error("irq does not follow status");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) |irq_event |=> (irq_status_r & $past(
      irq_event
  )) == $past(
      irq_event
  ))
  else $error("irq event lost");
`endif

endmodule
