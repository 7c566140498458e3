// Signal-presence detector comparing in-band window power with a tracked noise floor.
module bgm_presence
  import bgm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_wcfg_t            i_cfg,      // shared writer configuration, own fields read only
    input  bgm_ring_smp_t        i_smp,      // flags are not used
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_valid,
    output logic                 o_present,
    output logic          [15:0] o_latency
);

  localparam int SUM_W = RING_W + 2;  // four-sample in-band sum
  localparam int POWER_SHIFT = 10;
  localparam int POWER_W = 2 * SUM_W - POWER_SHIFT;
  localparam int WIN_LOG2_MIN = 4;
  localparam int WIN_LOG2_MAX = 14;
  localparam int ACC_W = POWER_W + WIN_LOG2_MAX;
  localparam int AVG_W = POWER_W + 4;  // window mean, UQ18.4
  localparam int FLOOR_FRAC = 12;
  localparam int FLOOR_W = AVG_W + FLOOR_FRAC;
  localparam int RATIO_W = 8;  // UQ4.4
  localparam int PROD_W = AVG_W + RATIO_W;
  localparam int WARM_WINDOWS = 8;
  localparam int LATENCY_PAD = 16;  // boxcar delay plus pipeline, rounded up

  typedef logic signed [SUM_W-1:0] sum_t;

  // WINDOW SETTING
  logic [3:0] win_log2;
  logic [WIN_LOG2_MAX-1:0] win_last;
  logic [RATIO_W-1:0] off_ratio;

  always_comb begin
    win_log2 = i_cfg.pres_window;
    if (win_log2 < 4'(WIN_LOG2_MIN)) win_log2 = 4'(WIN_LOG2_MIN);
    if (win_log2 > 4'(WIN_LOG2_MAX)) win_log2 = 4'(WIN_LOG2_MAX);
  end

  assign win_last = WIN_LOG2_MAX'((1 << win_log2) - 1);
  assign off_ratio = (i_cfg.pres_hyst > i_cfg.pres_thresh) ? '0 :
      i_cfg.pres_thresh - i_cfg.pres_hyst;

  logic [15:0] latency_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r <= '0;
    end else begin
      latency_r <= 16'((2 << win_log2) + LATENCY_PAD);
    end
  end

  assign o_latency = latency_r;

  // IN-BAND SUM OF FOUR SAMPLES
  logic accept;
  logic [2:0] valid_r;
  logic signed [RING_W-1:0] hist_i_r[3];
  logic signed [RING_W-1:0] hist_q_r[3];
  sum_t sum_i_r;
  sum_t sum_q_r;

  assign accept = i_valid && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      for (int k = 0; k < 3; k++) begin
        hist_i_r[k] <= '0;
        hist_q_r[k] <= '0;
      end
    end else begin
      valid_r <= {valid_r[1:0], accept};
      if (accept) begin
        hist_i_r[0] <= i_smp.i;
        hist_q_r[0] <= i_smp.q;
        for (int k = 1; k < 3; k++) begin
          hist_i_r[k] <= hist_i_r[k-1];
          hist_q_r[k] <= hist_q_r[k-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_i_r <= (SUM_W'(i_smp.i) + SUM_W'(hist_i_r[0])) + (SUM_W'(hist_i_r[1]) + SUM_W'(hist_i_r[2]));
    sum_q_r <= (SUM_W'(i_smp.q) + SUM_W'(hist_q_r[0])) + (SUM_W'(hist_q_r[1]) + SUM_W'(hist_q_r[2]));
  end

  // POWER
  logic [2*SUM_W-2:0] square_i_r;
  logic [2*SUM_W-2:0] square_q_r;
  logic [POWER_W-1:0] power_r;
  logic [2*SUM_W-1:0] power_full;

  always_ff @(posedge i_clk) begin
    square_i_r <= (2 * SUM_W - 1)'(sum_i_r * sum_i_r);
    square_q_r <= (2 * SUM_W - 1)'(sum_q_r * sum_q_r);
  end

  assign power_full = (2 * SUM_W)'(square_i_r) + (2 * SUM_W)'(square_q_r);

  always_ff @(posedge i_clk) begin
    power_r <= POWER_W'(power_full >> POWER_SHIFT);
  end

  // WINDOW ACCUMULATION
  logic [WIN_LOG2_MAX-1:0] win_pos_r;
  logic [ACC_W-1:0] acc_r;
  logic [ACC_W-1:0] acc_total;
  logic [AVG_W-1:0] avg_r;
  logic done_r;

  assign acc_total = acc_r + ACC_W'(power_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      win_pos_r <= '0;
      acc_r     <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (valid_r[2]) begin
        if (win_pos_r >= win_last) begin
          win_pos_r <= '0;
          acc_r     <= '0;
          done_r    <= 1'b1;
        end else begin
          win_pos_r <= win_pos_r + 1'b1;
          acc_r     <= acc_total;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[2] && win_pos_r >= win_last) begin
      avg_r <= AVG_W'(acc_total >> (win_log2 - 4'(WIN_LOG2_MIN)));
    end
  end

  // THRESHOLDS AGAINST THE FLOOR
  logic [FLOOR_W-1:0] floor_r;
  logic [FLOOR_W-1:0] floor_nxt;
  logic [AVG_W-1:0] floor_int;
  logic [PROD_W-1:0] on_level_r;
  logic [PROD_W-1:0] off_level_r;
  logic [PROD_W-1:0] avg_level_r;
  logic signed [FLOOR_W:0] floor_step_r;
  logic signed [FLOOR_W:0] floor_diff;
  logic [AVG_W-1:0] avg_p2_r;
  logic decide_r;

  assign floor_int  = floor_r[FLOOR_W-1-:AVG_W];
  assign floor_diff = $signed({1'b0, avg_r, {FLOOR_FRAC{1'b0}}}) - $signed({1'b0, floor_r});

  always_ff @(posedge i_clk) begin
    on_level_r   <= i_cfg.pres_thresh * floor_int;
    off_level_r  <= off_ratio * floor_int;
    avg_level_r  <= PROD_W'(avg_r) << 4;
    floor_step_r <= floor_diff >>> i_cfg.pres_floor;
    avg_p2_r     <= avg_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      decide_r <= 1'b0;
    end else begin
      decide_r <= done_r;
    end
  end

  // DECISION AND FLOOR UPDATE
  // The floor follows the window power directly for the first windows after a clear, while the
  // AGC settles, and is frozen while a signal is present.
  logic [3:0] warm_r;
  logic [3:0] warm_nxt;
  logic present_r;
  logic present_nxt;

  always_comb begin
    warm_nxt    = warm_r;
    present_nxt = present_r;
    floor_nxt   = floor_r;
    if (decide_r) begin
      if (warm_r != 4'(WARM_WINDOWS)) begin
        warm_nxt  = warm_r + 1'b1;
        floor_nxt = {avg_p2_r, {FLOOR_FRAC{1'b0}}};
      end else begin
        present_nxt = present_r ? (avg_level_r >= off_level_r) : (avg_level_r >= on_level_r);
        if (!present_r && !present_nxt) begin
          floor_nxt = FLOOR_W'($signed({1'b0, floor_r}) + floor_step_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      warm_r    <= '0;
      present_r <= 1'b0;
      floor_r   <= '0;
    end else begin
      warm_r    <= warm_nxt;
      present_r <= present_nxt;
      floor_r   <= floor_nxt;
    end
  end

  assign o_present = present_r;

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r <= 4'(WARM_WINDOWS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r != 4'(WARM_WINDOWS)
                   |-> !present_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1) present_r && $past(
      present_r
  ) |-> floor_r == $past(
      floor_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_pos_r <= win_last);
`endif

endmodule
