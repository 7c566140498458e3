// Replay hold-off and presence decision point of the acquisition controller.
module bgm_acq_ctrl_replay
  import bgm_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_clear,
    input logic                        i_enable,
    input bgm_acq_step_t               i_step,
    input logic                        i_rewind_busy,
    input logic          [INDEX_W-1:0] i_rd_index,
    input logic          [INDEX_W-1:0] i_wr_index,
    input logic                        i_rewind_req,
    input logic                        i_mark_set,
    input logic                        i_mark_clear,
    input logic                        i_mark_oldest,

    output logic o_hold_off,    // a loss of lock is not acted on
    output logic o_replay_hold
);

  bgm_state_e state;  // controller state
  bgm_state_e state_nxt;
  logic       state_change;

  assign state        = i_step.state;
  assign state_nxt    = i_step.state_nxt;
  assign state_change = i_step.change;

  // REPLAY HOLD-OFF
  // After a rewind the lock detectors judge replayed samples, which may begin with noise before
  // the onset. A loss of lock is therefore ignored until the reader is back at the sample that
  // was being written when TRACK was entered.
  // The live point is dropped once the reader has reached it, because the modulo compare turns
  // over after 2^39 samples and would then ignore every later loss of lock.
  logic [INDEX_W-1:0] live_index_r;
  logic               live_valid_r;
  logic               behind_live;
  logic               replaying;
  logic               hold_off;

  assign behind_live = signed'(i_rd_index - live_index_r) < 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      live_index_r <= '0;
      live_valid_r <= 1'b0;
    end else if (state == ST_VERIFY && state_nxt == ST_TRACK) begin
      live_index_r <= i_wr_index;
      live_valid_r <= 1'b1;
    end else if (!behind_live && !i_rewind_busy && !i_rewind_req) begin
      live_valid_r <= 1'b0;
    end
  end

  assign replaying = live_valid_r && behind_live;
  assign hold_off  = i_rewind_busy || replaying;

  // PRESENCE DECISION POINT
  // The write index when the ring takes the mark. A replay from the mark crosses noise before
  // the onset until the reader passes this point, so the loop integrators and both lock
  // detectors are held from the rewind target up to it, in both passes. Past it the detectors
  // judge every sample, and the ring runs the settle pass one lock window further, so the levels
  // that pass 2 starts with were measured on the signal it delivers. A mark taken at the oldest
  // sample has no decision point.
  // The hold is also raised in the first clock of a rewind, before any replayed sample is in
  // flight. This restarts both lock windows, so the first level judged in the settle pass covers
  // replayed samples only, also when the target lies past the decision point.
  // The point is dropped once the reader is live again in TRACK, so that the modulo compare is
  // never made against a point more than one replay old.
  // It is also dropped two ring lengths behind the writer. No rewind starts that far back, and a
  // point held for 2^39 samples with presence up would turn the compare over and hold the loops
  // for a whole replay.
  localparam int BLOCK_W = $clog2(RING_DEPTH);

  logic [INDEX_W-1:0] decision_index_r;
  logic               decision_valid_r;
  logic               decision_old;
  logic               rewind_busy_d_r;
  logic               rewind_start;
  logic               before_decision;
  logic               replay_hold_r;

  assign decision_old = (i_wr_index[INDEX_W-1:BLOCK_W] - decision_index_r[INDEX_W-1:BLOCK_W]) >
      (INDEX_W - BLOCK_W)'(1);
  assign rewind_start = i_rewind_busy && !rewind_busy_d_r;
  assign before_decision = signed'(i_rd_index - decision_index_r) < 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_enable) begin
      decision_index_r <= '0;
      decision_valid_r <= 1'b0;
    end else if (i_mark_set) begin
      decision_index_r <= i_wr_index;
      decision_valid_r <= 1'b1;
    end else if (i_mark_clear || i_mark_oldest) begin
      decision_valid_r <= 1'b0;
    end else if (state == ST_TRACK && !i_rewind_req && !hold_off) begin
      decision_valid_r <= 1'b0;
    end else if (decision_old) begin
      decision_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewind_busy_d_r <= 1'b0;
      replay_hold_r   <= 1'b0;
    end else begin
      rewind_busy_d_r <= i_rewind_busy;
      replay_hold_r   <= state == ST_TRACK && !state_change && decision_valid_r && hold_off &&
          (rewind_start || before_decision);
    end
  end

  // OUTPUTS
  assign o_hold_off    = hold_off;
  assign o_replay_hold = replay_hold_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // One expression so that the formal flow can read it
  ap_replay_hold_track :
  assert property (@(posedge i_clk) !i_rst_n || !(o_replay_hold && state != ST_TRACK));
`endif

endmodule
