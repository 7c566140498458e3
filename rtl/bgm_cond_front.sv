// Input conditioning: DC removal, overrange and clip flags, saturation-burst detection.
module bgm_cond_front
  import bgm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input bgm_wcfg_t i_cfg,  // shared writer configuration, own fields read only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_valid,
    input logic signed [IN_W-1:0] i_i,
    input logic signed [IN_W-1:0] i_q,
    input logic i_ovr,
    output logic o_valid,
    output bgm_fe_smp_t o_smp,
    output logic o_burst,
    output logic o_burst_event
);

  localparam int DC_FRAC = 18;
  localparam int DC_W = IN_W + DC_FRAC + 1;  // one bit of headroom for the loop overshoot
  localparam int SHIFT_W = 5;
  localparam int GEAR_W = 18;
  localparam int SLOW_DLOG2 = 4;  // D above 16 lengthens the time constant
  localparam int SLOW_STEP = 2;
  localparam int MAX_DLOG2 = 6;
  localparam int OUT_SHIFT = FE_W - IN_W;
  localparam int DIFF_W = FE_W + 2;
  localparam int COUNT_W = 16;

  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // INPUT REGISTER
  logic in_valid_r;
  logic signed [IN_W-1:0] in_i_r;
  logic signed [IN_W-1:0] in_q_r;
  logic in_flag_r;
  logic clip;

  assign clip = (i_i == {1'b0, {(IN_W - 1) {1'b1}}}) || (i_i == {1'b1, {(IN_W - 1) {1'b0}}}) ||
      (i_q == {1'b0, {(IN_W - 1) {1'b1}}}) || (i_q == {1'b1, {(IN_W - 1) {1'b0}}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    in_i_r    <= i_i;
    in_q_r    <= i_q;
    in_flag_r <= i_ovr || clip;
  end

  // DC TRACKER
  // The fast shift runs for 2^(fast + 2) samples after a clear or a bypass, so that a static offset
  // settles quickly. Above D = 16 the slow shift adds dlog2 - 2, up to DC_FRAC, which keeps the
  // corner a fixed fraction of the lowest bit rate of each D.
  logic [SHIFT_W-1:0] fast_shift_r;
  logic [SHIFT_W-1:0] slow_shift;
  logic [SHIFT_W-1:0] slow_shift_r;
  logic [SHIFT_W-1:0] shift_r;
  logic [SHIFT_W-1:0] shift_nxt;
  logic [SHIFT_W-1:0] gear_bit;
  logic [2:0] dlog2;
  logic [GEAR_W-1:0] gear_count_r;
  logic [GEAR_W-1:0] gear_count_nxt;
  logic gear_slow_r;
  logic gear_slow_nxt;
  logic [DC_FRAC-1:0] round_r;  // half an increment LSB
  logic [DC_FRAC-1:0] round_nxt;

  assign dlog2 = (i_cfg.dlog2 > 3'(MAX_DLOG2)) ? 3'(MAX_DLOG2) : i_cfg.dlog2;
  assign slow_shift = ((i_cfg.dc_shift == 4'd0) ? SHIFT_W'(1) : SHIFT_W'(i_cfg.dc_shift)) +
      ((dlog2 > 3'(SLOW_DLOG2)) ? SHIFT_W'(dlog2 - 3'(SLOW_STEP)) : SHIFT_W'(0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_shift_r <= SHIFT_W'(1);
      slow_shift_r <= SHIFT_W'(1);
    end else begin
      fast_shift_r <= (i_cfg.dc_shift == 4'd0) ? SHIFT_W'(1) : SHIFT_W'(i_cfg.dc_shift);
      slow_shift_r <= (slow_shift > SHIFT_W'(DC_FRAC)) ? SHIFT_W'(DC_FRAC) : slow_shift;
    end
  end

  assign gear_bit = fast_shift_r + SHIFT_W'(2);

  always_comb begin
    gear_count_nxt = gear_count_r;
    gear_slow_nxt  = gear_slow_r;
    if (in_valid_r && !gear_slow_r) begin
      gear_count_nxt = gear_count_r + 1'b1;
      gear_slow_nxt  = gear_count_nxt[gear_bit];
    end
    if (i_clear || i_cfg.dc_bypass) begin
      gear_count_nxt = '0;
      gear_slow_nxt  = 1'b0;
    end
    shift_nxt = gear_slow_nxt ? slow_shift_r : fast_shift_r;
    round_nxt = DC_FRAC'(1) << (shift_nxt - SHIFT_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_count_r <= '0;
      gear_slow_r  <= 1'b0;
      shift_r      <= SHIFT_W'(1);
      round_r      <= DC_FRAC'(1);
    end else begin
      gear_count_r <= gear_count_nxt;
      gear_slow_r  <= gear_slow_nxt;
      shift_r      <= shift_nxt;
      round_r      <= round_nxt;
    end
  end

  // The increment computed from sample n is added after sample n+1, so the loop holds one add
  // per clock. The extra sample of delay is stable for shifts of 1 and up, and 0 acts as 1.
  // The increment rounds, since a floor would leave half an input LSB of bias at the slowest shift.
  dc_t dc_i_r;
  dc_t dc_q_r;
  dc_t dc_i_nxt;
  dc_t dc_q_nxt;
  dc_t inc_i_r;
  dc_t inc_q_r;
  dc_t inc_i_nxt;
  dc_t inc_q_nxt;

  // The round bit is ORed into the low DC_FRAC bits, which are zero in the shifted sample.
  function automatic dc_t increment(input logic signed [IN_W-1:0] x, input dc_t dc,
                                    input logic [DC_FRAC-1:0] half,
                                    input logic [SHIFT_W-1:0] shift);
    logic signed [DC_W:0] error;
    error = (((DC_W + 1)'(x) <<< DC_FRAC) | (DC_W + 1)'(half)) - (DC_W + 1)'(dc);
    return DC_W'(error >>> shift);
  endfunction

  always_comb begin
    dc_i_nxt  = dc_i_r;
    dc_q_nxt  = dc_q_r;
    inc_i_nxt = inc_i_r;
    inc_q_nxt = inc_q_r;
    if (in_valid_r) begin
      dc_i_nxt  = dc_i_r + inc_i_r;
      dc_q_nxt  = dc_q_r + inc_q_r;
      inc_i_nxt = increment(in_i_r, dc_i_r, round_r, shift_r);
      inc_q_nxt = increment(in_q_r, dc_q_r, round_r, shift_r);
    end
    if (i_clear || i_cfg.dc_bypass) begin
      dc_i_nxt  = '0;
      dc_q_nxt  = '0;
      inc_i_nxt = '0;
      inc_q_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_i_r  <= '0;
      dc_q_r  <= '0;
      inc_i_r <= '0;
      inc_q_r <= '0;
    end else begin
      dc_i_r  <= dc_i_nxt;
      dc_q_r  <= dc_q_nxt;
      inc_i_r <= inc_i_nxt;
      inc_q_r <= inc_q_nxt;
    end
  end

  // SUBTRACT, SCALE AND SATURATE
  function automatic logic signed [FE_W-1:0] remove_dc(input logic signed [IN_W-1:0] x,
                                                       input dc_t dc);
    diff_t diff;
    diff = (DIFF_W'(x) <<< OUT_SHIFT) - DIFF_W'(dc >>> (DC_FRAC - OUT_SHIFT));
    if (diff[DIFF_W-1:FE_W-1] != {(DIFF_W - FE_W + 1) {diff[DIFF_W-1]}}) begin
      return {diff[DIFF_W-1], {(FE_W - 1) {~diff[DIFF_W-1]}}};
    end
    return diff[FE_W-1:0];
  endfunction

  bgm_fe_smp_t out_r;
  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= in_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      out_r.i         <= remove_dc(in_i_r, dc_i_r);
      out_r.q         <= remove_dc(in_q_r, dc_q_r);
      out_r.flags     <= '0;
      out_r.flags.ovr <= in_flag_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_smp   = out_r;

  // SATURATION BURST
  // Windows open at a flagged sample and last burst_window samples. A window that reaches
  // burst_count flags sets the burst, which then holds for one window past the last such window.
  logic enabled;
  logic window_open_r;
  logic window_open_nxt;
  logic [COUNT_W-1:0] window_pos_r;
  logic [COUNT_W-1:0] window_pos_nxt;
  logic [COUNT_W-1:0] window_count_r;
  logic [COUNT_W-1:0] window_count_nxt;
  logic [COUNT_W-1:0] hold_r;
  logic [COUNT_W-1:0] hold_nxt;
  logic burst_r;
  logic burst_nxt;
  logic event_r;
  logic event_nxt;
  logic met;

  assign enabled = (i_cfg.burst_count != '0) && (i_cfg.burst_window != '0);

  always_comb begin
    window_open_nxt  = window_open_r;
    window_pos_nxt   = window_pos_r;
    window_count_nxt = window_count_r;
    hold_nxt         = hold_r;
    burst_nxt        = burst_r;
    met              = 1'b0;

    if (in_valid_r) begin
      if (window_open_r) begin
        window_pos_nxt   = window_pos_r + 1'b1;
        window_count_nxt = window_count_r + COUNT_W'(in_flag_r);
      end else if (in_flag_r) begin
        window_open_nxt  = 1'b1;
        window_pos_nxt   = COUNT_W'(1);
        window_count_nxt = COUNT_W'(1);
      end
      met = window_open_nxt && (window_count_nxt >= i_cfg.burst_count);
      if (window_open_nxt && (window_pos_nxt == i_cfg.burst_window)) begin
        window_open_nxt = 1'b0;
      end

      if (met) begin
        burst_nxt = 1'b1;
        hold_nxt  = i_cfg.burst_window;
      end else if (burst_r) begin
        hold_nxt  = hold_r - 1'b1;
        burst_nxt = (hold_r != COUNT_W'(1));
      end
    end

    event_nxt = burst_nxt && !burst_r;

    if (i_clear || !enabled) begin
      window_open_nxt = 1'b0;
      burst_nxt       = 1'b0;
      event_nxt       = 1'b0;
      hold_nxt        = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_open_r  <= 1'b0;
      window_pos_r   <= '0;
      window_count_r <= '0;
      hold_r         <= '0;
      burst_r        <= 1'b0;
      event_r        <= 1'b0;
    end else begin
      window_open_r  <= window_open_nxt;
      window_pos_r   <= window_pos_nxt;
      window_count_r <= window_count_nxt;
      hold_r         <= hold_nxt;
      burst_r        <= burst_nxt;
      event_r        <= event_nxt;
    end
  end

  assign o_burst       = burst_r;
  assign o_burst_event = event_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_event |-> o_burst);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_burst_event |=> !o_burst_event);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_r |-> hold_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_open_r
                   |-> window_count_r <= window_pos_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_smp));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   shift_r != '0 && shift_r <= SHIFT_W'(DC_FRAC));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(round_r));
`endif

endmodule
