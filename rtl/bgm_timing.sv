// Symbol timing recovery: Farrow resampler to four samples per bit and its loop.
module bgm_timing
  import bgm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    // Only the timing fields are used, the rest belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bgm_rcfg_t            i_rcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_cfg_load,
    input  logic          [ 1:0] i_rd_count,
    input  bgm_ring_smp_t        i_rd_smp0,
    input  bgm_ring_smp_t        i_rd_smp1,
    output logic          [ 1:0] o_rd_take,
    output logic                 o_valid,
    output bgm_bb_smp_t          o_smp,
    input  logic                 i_c0_valid,
    input  bgm_bb_smp_t          i_c0,
    input  logic                 i_gear,
    input  logic                 i_freeze,
    input  logic                 i_replay_hold,
    input  logic                 i_rate_reset,
    output logic                 o_lock,
    output logic          [31:0] o_rate,
    output logic                 o_epoch,
    output logic                 o_probe_strobe,
    output logic signed   [33:0] o_probe_mu
);

  localparam int GAIN_STAGES = 4;  // paced stages of bgm_timing_loop
  localparam int FIFO_PRIME = TIM_LOOP_DELAY - GAIN_STAGES;
  localparam int FIFO_DEPTH = 64;  // power of two at or above the primed count

  // The FIFO carries the narrow detector error. Gains are applied after it, so an entry keeps
  // the gear of the detector that formed it.
  typedef struct packed {
    logic strobe;
    logic track;
    logic hold;
    logic signed [15:0] err;
  } entry_t;

  // ACTIVE CONFIGURATION
  logic [31:0] ratio_r;
  bgm_gain_t kp_pull_r;
  bgm_gain_t ki_pull_r;
  bgm_gain_t kp_track_r;
  bgm_gain_t ki_track_r;
  bgm_lock_cfg_t lock_cfg_r;
  logic epoch_take;
  logic load;

  assign load = i_cfg_load || epoch_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load) begin
      ratio_r    <= i_rcfg.farrow_ratio;
      kp_pull_r  <= i_rcfg.tim_kp_pull;
      ki_pull_r  <= i_rcfg.tim_ki_pull;
      kp_track_r <= i_rcfg.tim_kp_track;
      ki_track_r <= i_rcfg.tim_ki_track;
      lock_cfg_r <= i_rcfg.tim_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_epoch <= 1'b0;
    end else begin
      o_epoch <= epoch_take;
    end
  end

  // ERROR FIFO
  logic issue;
  logic push;
  entry_t push_data;
  entry_t head;
  logic fifo_empty;
  logic signed [31:0] corr_step;
  logic signed [31:0] corr_rate;

  bgm_timing_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH),
      .PRIME(FIFO_PRIME)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push (push),
      .i_data (push_data),
      .i_pop  (issue),
      .o_head (head),
      .o_empty(fifo_empty)
  );

  // HANDOVER TO THE TRACK DETECTOR
  // With the track gear the loop moves to the active-arm detector once a window of the
  // square-law loop has passed the lock tests, so that the slow track loop starts near the bit
  // centre. The lock detector then starts a fresh window, and lock is reported only on the
  // active-arm loop.
  // The integrator restarts from nominal when the first active-arm entry leaves the FIFO. At
  // 5 dB the pull-in integrator carries the pattern noise of the square-law detector, several
  // hundred ppm, far above any rate offset of the signal, and the track loop needs about a
  // thousand bits to work it off while the strobe leaves the settled band.
  logic track_r;  // loop on the active-arm detector
  logic lock_raw;
  logic track_start;
  logic head_track_r;
  logic handover;
  logic rate_reset;

  assign track_start = i_gear && lock_raw && !track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_gear) begin
      track_r <= 1'b0;
    end else if (track_start) begin
      track_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_track_r <= 1'b0;
    end else if (issue) begin
      head_track_r <= head.track;
    end
  end

  assign handover   = issue && head.track && !head_track_r;
  assign rate_reset = i_rate_reset || handover;

  // RESAMPLER
  bgm_farrow u_farrow (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_ratio       (ratio_r),
      .i_rate_reset  (rate_reset),
      .i_rd_count    (i_rd_count),
      .i_rd_smp0     (i_rd_smp0),
      .i_rd_smp1     (i_rd_smp1),
      .o_rd_take     (o_rd_take),
      .o_epoch_take  (epoch_take),
      .o_issue       (issue),
      .i_corr_step   (corr_step),
      .i_corr_rate   (corr_rate),
      .o_valid       (o_valid),
      .o_smp         (o_smp),
      .o_rate        (o_rate),
      .o_probe_strobe(o_probe_strobe),
      .o_probe_mu    (o_probe_mu)
  );

  // ERROR DETECTORS
  logic ted_valid;
  logic ted_strobe;
  logic ted_settle;
  logic ted_track;
  logic signed [15:0] ted_err;
  logic sq_valid;
  logic sq_strobe;
  logic signed [15:0] sq_re;
  logic signed [15:0] sq_im;
  logic [15:0] sq_mag;

  bgm_ted u_ted (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_valid    (i_c0_valid),
      .i_smp      (i_c0),
      .i_track    (track_r),
      .o_valid    (ted_valid),
      .o_strobe   (ted_strobe),
      .o_settle   (ted_settle),
      .o_track    (ted_track),
      .o_err      (ted_err),
      .o_sq_valid (sq_valid),
      .o_sq_strobe(sq_strobe),
      .o_sq_re    (sq_re),
      .o_sq_im    (sq_im),
      .o_sq_mag   (sq_mag)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      push <= 1'b0;
    end else begin
      push <= ted_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    push_data.strobe <= ted_strobe;
    push_data.track  <= ted_track;
    push_data.hold   <= i_freeze || i_replay_hold || ted_settle;
    push_data.err    <= ted_err;
  end

  // LOOP GAINS
  bgm_timing_loop u_loop (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_clear),
      .i_issue   (issue),
      .i_strobe  (head.strobe),
      .i_track   (head.track),
      .i_hold    (head.hold),
      .i_err     (head.err),
      .i_ratio   (ratio_r[31-:16]),
      .i_kp_pull (kp_pull_r),
      .i_ki_pull (ki_pull_r),
      .i_kp_track(kp_track_r),
      .i_ki_track(ki_track_r),
      .o_step    (corr_step),
      .o_rate    (corr_rate)
  );

  // LOCK DETECTOR
  // The pull-in loop wanders by up to 0.2 bit at 5 dB, so a window mean inside the phase test
  // says little about the strobe at the end of the window. Its verdict only starts the handover.
  logic lock_clear;

  assign lock_clear = i_clear || track_start;
  assign o_lock     = lock_raw && track_r;

  bgm_timing_lock u_lock (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (lock_clear),
      .i_valid (sq_valid),
      .i_hold  (i_replay_hold),
      .i_strobe(sq_strobe),
      .i_re    (sq_re),
      .i_im    (sq_im),
      .i_mag   (sq_mag),
      .i_cfg   (lock_cfg_r),
      .o_lock  (lock_raw)
  );

`ifndef SYNTHESIS
  a_take_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_take <= i_rd_count);

  a_loop_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) issue |-> !fifo_empty)
  else $error("timing loop has more than TIM_LOOP_DELAY samples in flight");

  a_lock_track_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_gear |=> !o_lock)
  else $error("timing lock outside the track detector");

  a_fresh_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_start |=> !o_lock)
  else $error("timing lock kept over the handover");

  a_epoch_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch |=> !o_epoch || $past(
      epoch_take
  ));
`endif

endmodule
