// APB4 register file with shadowed configuration, commit epochs and the close sequence.
module bgm_regs
  import bgm_pkg::*;
  import bgm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [  APB_AW-1:0] i_paddr,
    input  logic [  APB_DW-1:0] i_pwdata,
    input  logic [APB_DW/8-1:0] i_pstrb,
    input  logic [         2:0] i_pprot,
    output logic                o_pready,
    output logic [  APB_DW-1:0] o_prdata,
    output logic                o_pslverr,

    // CONFIGURATION
    output bgm_wcfg_t o_wcfg,
    output bgm_rcfg_t o_rcfg_pend,
    output bgm_fcfg_t o_fcfg_pend,
    output bgm_acfg_t o_acfg,
    output logic      o_cfg_load,
    output logic      o_epoch_mark,

    // DATAPATH CONTROL
    output logic o_enable,
    output logic o_dp_clear,
    output logic o_close_req,
    input  logic i_fs_closed,
    input  logic i_out_drained,
    input  logic i_frame_locked,
    input  logic i_boundary,
    input  logic i_fcfg_done,
    output logic o_est_request,

    // EVENTS, STATUS, INTERRUPT
    input  bgm_events_t i_events,
    input  bgm_status_t i_status,
    output logic        o_irq
);

  // APB ACCESS
  // PREADY is gated with the reset so that no transfer completes in the cycle the reset is
  // asserted. It stays low in the first cycle after reset.
  // The address is decoded in every cycle of a transfer that does not complete, which is the setup
  // cycle unless the access waited through reset. The completing access cycle then works from the
  // registered decode and read data, so no path runs from i_paddr to o_prdata or o_pslverr.
  logic        pready_r;
  logic        access;
  logic        wr_access;
  logic        decode;
  logic [31:0] strobe_mask;
  logic [31:0] wdata;

  assign access    = i_psel && i_penable && pready_r && i_rst_n;
  assign wr_access = access && i_pwrite;
  assign decode    = i_psel && !access;
  assign wdata     = i_pwdata;

  always_comb begin
    for (int b = 0; b < APB_DW / 8; b++) begin
      strobe_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  // ADDRESS DECODE
  logic [   NUM_WORDS-1:0] word_hit;
  logic                    hit_word;
  logic                    hit_ctrl;
  logic                    hit_irq_status;
  logic                    hit_c0_data;
  logic                    hit_count;
  logic                    hit_readonly;
  logic [NUM_COUNTERS-1:0] count_hit;

  always_comb begin
    for (int n = 0; n < NUM_WORDS; n++) begin
      word_hit[n] = i_paddr == WORD_ADDR[n];
    end
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      count_hit[n] = i_paddr == REG_CNT_SLIP + APB_AW'(4 * n);
    end
    hit_word       = |word_hit;
    hit_count      = |count_hit;
    hit_ctrl       = i_paddr == REG_CTRL;
    hit_irq_status = i_paddr == REG_IRQ_STATUS;
    hit_c0_data    = i_paddr == REG_C0_DATA;
    case (i_paddr)
      REG_ID,
      REG_STATUS,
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
      REG_RING_LEVEL:
      hit_readonly = 1'b1;
      default: hit_readonly = 1'b0;
    endcase
  end

  // TIM_LOCK_CFG.WINDOW RANGE
  // A write that would leave WINDOW below 8 is refused, because a clean signal never sets timing
  // lock over a shorter window.
  localparam int TIM_WINDOW_LSB = 16;
  localparam int TIM_WINDOW_BYTE = TIM_WINDOW_LSB / 8;
  localparam logic [3:0] TIM_WINDOW_MIN = 4'd8;

  // COMMIT, CLOSE AND CONTROL STATE
  logic enable_r;
  logic enable_nxt;
  logic close_busy_r;
  logic close_busy_nxt;
  logic clear_step_r;
  logic clear_step_nxt;
  logic hold_clear_r;  // disabled, datapath held clear
  logic hold_clear_nxt;
  logic commit_pend_r;
  logic commit_pend_nxt;
  logic applied_r;  // writer side switched, waiting for the frame level
  logic applied_nxt;
  logic epoch_mark_r;
  logic epoch_mark_nxt;
  logic est_request_r;
  logic est_request_nxt;

  logic commit_refused;
  logic window_refused;
  logic bus_error;
  logic good_write;
  logic ctrl_write;
  logic commit_write;
  logic start_close;
  logic dp_clear;
  logic apply_now;
  logic commit_done;

  assign dp_clear = hold_clear_r || clear_step_r;

  always_comb begin
    commit_refused = hit_ctrl && i_pstrb[0] && wdata[CTRL_COMMIT] && commit_pend_r;
    window_refused = word_hit[W_TIM_LOCK_CFG] && i_pstrb[TIM_WINDOW_BYTE] &&
        wdata[TIM_WINDOW_LSB+:4] < TIM_WINDOW_MIN;
    bus_error = !(hit_word || hit_count || hit_ctrl || hit_irq_status || hit_c0_data ||
                  hit_readonly) || (i_pwrite && (hit_readonly || commit_refused || window_refused));
  end

  // DECODE REGISTERS
  logic [   NUM_WORDS-1:0] word_hit_r;
  logic [NUM_COUNTERS-1:0] count_hit_r;
  logic                    hit_word_r;
  logic                    hit_ctrl_r;
  logic                    hit_irq_status_r;
  logic                    hit_c0_data_r;
  logic                    error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_hit_r       <= '0;
      count_hit_r      <= '0;
      hit_word_r       <= 1'b0;
      hit_ctrl_r       <= 1'b0;
      hit_irq_status_r <= 1'b0;
      hit_c0_data_r    <= 1'b0;
      error_r          <= 1'b0;
    end else if (decode) begin
      word_hit_r       <= word_hit;
      count_hit_r      <= count_hit;
      hit_word_r       <= hit_word;
      hit_ctrl_r       <= hit_ctrl;
      hit_irq_status_r <= hit_irq_status;
      hit_c0_data_r    <= hit_c0_data;
      error_r          <= bus_error;
    end
  end

  always_comb begin
    good_write   = wr_access && !error_r;
    ctrl_write   = good_write && hit_ctrl_r && i_pstrb[0];
    commit_write = ctrl_write && wdata[CTRL_COMMIT];
  end

  // Enable and close sequence
  always_comb begin
    enable_nxt = enable_r;
    if (ctrl_write) begin
      enable_nxt = wdata[CTRL_ENABLE];
    end

    start_close = ctrl_write && !close_busy_r && !clear_step_r &&
        (wdata[CTRL_SOFT_RESET] || (!wdata[CTRL_ENABLE] && enable_r && !hold_clear_r));

    // Held clear (a soft reset while disabled), the frame synchronizer has no frame to close and
    // holds i_fs_closed low, so the request ends on the drain alone.
    clear_step_nxt = close_busy_r && (i_fs_closed || hold_clear_r) && i_out_drained;
    close_busy_nxt = start_close || (close_busy_r && !clear_step_nxt);

    hold_clear_nxt = hold_clear_r;
    if (clear_step_r) begin
      hold_clear_nxt = !enable_nxt;
    end else if (hold_clear_r && enable_nxt && !close_busy_r && !start_close) begin
      hold_clear_nxt = 1'b0;
    end

    est_request_nxt = ctrl_write && wdata[CTRL_EST_REQUEST];
  end

  // Commit, apply and completion
  always_comb begin
    apply_now       = commit_pend_r && !applied_r && !dp_clear && (i_boundary || !i_frame_locked);
    commit_done     = commit_pend_r && (dp_clear || (applied_r && i_fcfg_done));
    epoch_mark_nxt  = apply_now;

    commit_pend_nxt = commit_pend_r;
    applied_nxt     = applied_r;
    if (commit_done) begin
      commit_pend_nxt = 1'b0;
      applied_nxt     = 1'b0;
    end else if (apply_now) begin
      applied_nxt = 1'b1;
    end
    if (commit_write) begin
      commit_pend_nxt = 1'b1;
      applied_nxt     = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      close_busy_r  <= 1'b0;
      clear_step_r  <= 1'b0;
      hold_clear_r  <= 1'b1;
      commit_pend_r <= 1'b0;
      applied_r     <= 1'b0;
      epoch_mark_r  <= 1'b0;
      est_request_r <= 1'b0;
    end else begin
      enable_r      <= enable_nxt;
      close_busy_r  <= close_busy_nxt;
      clear_step_r  <= clear_step_nxt;
      hold_clear_r  <= hold_clear_nxt;
      commit_pend_r <= commit_pend_nxt;
      applied_r     <= applied_nxt;
      epoch_mark_r  <= epoch_mark_nxt;
      est_request_r <= est_request_nxt;
    end
  end

  // SHADOW WORDS AND C0 TAPS
  bgm_words_t word_r;
  bgm_words_t word_nxt;
  bgm_taps_t tap_r;
  bgm_taps_t tap_nxt;
  logic word_write;
  logic tap_write;
  logic [4:0] tap_index;

  assign word_write = good_write && hit_word_r;
  assign tap_write  = good_write && hit_c0_data_r;
  assign tap_index  = word_r[W_C0_ADDR][4:0];

  always_comb begin
    for (int n = 0; n < NUM_WORDS; n++) begin
      word_nxt[n] = word_r[n];
      if (word_write && word_hit_r[n]) begin
        word_nxt[n] = (word_r[n] & ~(strobe_mask & WORD_MASK[n])) |
            (wdata & strobe_mask & WORD_MASK[n]);
      end
    end

    // A tap index past the centre tap drops the write.
    tap_nxt = tap_r;
    for (int n = 0; n < C0_COEFS; n++) begin
      if (tap_write && tap_index == 5'(n)) begin
        tap_nxt[n] = (tap_r[n] & ~strobe_mask[15:0]) | (wdata[15:0] & strobe_mask[15:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= WORD_RESET;
      tap_r  <= C0_RESET;
    end else begin
      word_r <= word_nxt;
      tap_r  <= tap_nxt;
    end
  end

  // PENDING AND ACTIVE SETS
  bgm_wcfg_t wcfg_pend_r;
  bgm_wcfg_t wcfg_r;
  bgm_rcfg_t rcfg_pend_r;
  bgm_fcfg_t fcfg_pend_r;
  logic      rate_change;

  assign rate_change = (word_r[W_DECIM][2:0] != wcfg_pend_r.dlog2) ||
      (word_r[W_FARROW_RATIO] != rcfg_pend_r.farrow_ratio);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wcfg_pend_r <= to_wcfg(WORD_RESET);
      rcfg_pend_r <= to_rcfg(WORD_RESET, C0_RESET, 1'b0);
      fcfg_pend_r <= to_fcfg(WORD_RESET);
      wcfg_r      <= to_wcfg(WORD_RESET);
    end else begin
      if (commit_write) begin
        wcfg_pend_r <= to_wcfg(word_r);
        rcfg_pend_r <= to_rcfg(word_r, tap_r, rate_change);
        fcfg_pend_r <= to_fcfg(word_r);
      end
      if (apply_now || (commit_pend_r && !applied_r && dp_clear)) begin
        wcfg_r <= wcfg_pend_r;
      end
    end
  end

  // COUNTERS AND INTERRUPT
  logic [NUM_COUNTERS-1:0]       count_clear;
  logic [NUM_COUNTERS-1:0][31:0] count;
  logic [     NUM_IRQ-1:0]       irq_clear;
  logic [     NUM_IRQ-1:0]       irq_status;
  logic                          clear_all;

  assign count_clear = good_write ? count_hit_r : '0;
  assign clear_all   = ctrl_write && wdata[CTRL_CLEAR_COUNTERS];
  assign irq_clear   = (good_write && hit_irq_status_r) ? NUM_IRQ'(wdata & strobe_mask) : '0;

  bgm_regs_counters u_counters (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_events     (i_events),
      .i_commit_done(commit_done),
      .i_close_done (clear_step_r),
      .i_count_clear(count_clear),
      .i_clear_all  (clear_all),
      .i_irq_clear  (irq_clear),
      .i_irq_enable (word_r[W_IRQ_ENABLE][NUM_IRQ-1:0]),
      .o_count      (count),
      .o_irq_status (irq_status),
      .o_irq        (o_irq)
  );

  // FREQUENCY SNAPSHOT
  // A read of FREQ latches the fraction of the same cycle, so the FREQ_FRAC read that follows
  // completes one F_ext sample while the carrier loop moves on.
  logic [FREQ_FRAC_W-1:0] freq_frac_snap_r;
  logic                   freq_capture;

  assign freq_capture = decode && !i_pwrite && i_paddr == REG_FREQ;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_frac_snap_r <= '0;
    end else if (freq_capture) begin
      freq_frac_snap_r <= i_status.freq_frac;
    end
  end

  // READ MUX
  logic [31:0] ctrl_word;
  logic [31:0] status_word;
  logic [31:0] rdata;
  logic [31:0] rdata_r;

  always_comb begin
    ctrl_word                        = '0;
    ctrl_word[CTRL_ENABLE]           = enable_r;
    ctrl_word[CTRL_SOFT_RESET]       = close_busy_r || clear_step_r;
    ctrl_word[CTRL_COMMIT]           = commit_pend_r;

    status_word                      = '0;
    status_word[STATUS_STATE_LSB+:3] = i_status.state;
    status_word[STATUS_PRESENCE]     = i_status.presence;
    status_word[STATUS_CAR_LOCK]     = i_status.car_lock;
    status_word[STATUS_TIM_LOCK]     = i_status.tim_lock;
    status_word[STATUS_FRAME_LOCK]   = i_status.frame_lock;
    status_word[STATUS_BUSY]         = close_busy_r || clear_step_r;
    status_word[STATUS_COMMIT_BUSY]  = commit_pend_r;
    status_word[STATUS_REWIND]       = i_status.rewind_busy;
    status_word[STATUS_ROT_LSB+:2]   = i_status.rotation;
    status_word[STATUS_BURST]        = i_status.burst;
  end

  always_comb begin
    rdata = '0;
    for (int n = 0; n < NUM_WORDS; n++) begin
      if (word_hit[n]) begin
        rdata = word_r[n];
      end
    end
    for (int n = 0; n < NUM_COUNTERS; n++) begin
      if (count_hit[n]) begin
        rdata = count[n];
      end
    end
    case (i_paddr)
      REG_ID:           rdata = BLOCK_ID;
      REG_CTRL:         rdata = ctrl_word;
      REG_STATUS:       rdata = status_word;
      REG_IRQ_STATUS:   rdata = 32'(irq_status);
      REG_FREQ:         rdata = i_status.freq;
      REG_FREQ_FRAC:    rdata = 32'(freq_frac_snap_r);
      REG_RAMP:         rdata = i_status.ramp;
      REG_TIM_RATE:     rdata = i_status.tim_rate;
      REG_AGC_GAIN:     rdata = 32'(i_status.agc_gain);
      REG_EBN0:         rdata = 32'(i_status.ebn0);
      REG_EST_FREQ:     rdata = i_status.est_freq;
      REG_EST_PEAK:     rdata = i_status.est_peak;
      REG_EST_MEAN:     rdata = i_status.est_mean;
      REG_DOPPLER_RATE: rdata = i_status.doppler_rate;
      REG_RING_LEVEL:   rdata = 32'(i_status.ring_level);
      REG_C0_DATA:      rdata = (tap_index < 5'(C0_COEFS)) ? 32'(tap_r[tap_index]) : '0;
      default:          ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdata_r <= '0;
    else if (decode) rdata_r <= rdata;
  end

  // OUTPUTS
  assign o_pready      = pready_r && i_rst_n;
  assign o_prdata      = rdata_r;
  assign o_pslverr     = access && error_r;
  assign o_wcfg        = wcfg_r;
  assign o_rcfg_pend   = rcfg_pend_r;
  assign o_fcfg_pend   = fcfg_pend_r;
  assign o_acfg        = to_acfg(word_r);
  assign o_cfg_load    = dp_clear;
  assign o_epoch_mark  = epoch_mark_r;
  assign o_enable      = enable_r;
  assign o_dp_clear    = dp_clear;
  assign o_close_req   = close_busy_r;
  assign o_est_request = est_request_r;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_pprot;  // APB protection is not checked
  assign unused_pprot = ^i_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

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

  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready)
  else $error("pready high in or right after reset");

  assert property (@(posedge i_clk) o_pslverr |-> i_psel && i_penable && o_pready)
  else $error("pslverr outside an access");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_busy_r && clear_step_r))
  else $error("close request during the clear step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_mark |-> commit_pend_r)
  else $error("epoch mark without a commit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_mark |=> !o_epoch_mark)
  else $error("epoch mark longer than one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) applied_r |-> commit_pend_r)
  else $error("applied without a pending commit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enable_r && !close_busy_r &&
                   !clear_step_r |-> o_dp_clear)
  else $error("datapath running while disabled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_access && error_r |=> $stable(
      rcfg_pend_r
  ) && $stable(
      enable_r
  ) && $stable(
      word_r
  ) && $stable(
      tap_r
  ))
  else $error("refused write changed state");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   word_r[W_TIM_LOCK_CFG][TIM_WINDOW_LSB+:4] >= TIM_WINDOW_MIN)
  else $error("TIM_LOCK_CFG.WINDOW below its range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1)
                   access |-> $past(decode))
  else $error("access without a decoded cycle before it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) freq_capture |=>
                   {rdata_r, freq_frac_snap_r} == $past(
      {i_status.freq, i_status.freq_frac}
  ))
  else $error("FREQ read and fraction snapshot from different cycles");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !freq_capture |=> $stable(
      freq_frac_snap_r
  ))
  else $error("fraction snapshot changed without a FREQ read");
`endif

endmodule
