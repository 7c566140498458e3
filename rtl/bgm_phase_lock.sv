// Carrier phase lock detector with hysteresis on the arm energy contrast.
module bgm_phase_lock
  import bgm_pkg::*;
#(
    parameter int LEVEL_MIN = 256  // mean abs(Ic) + abs(Qc) per bit below which lock is refused
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_clear,
    input  logic          i_cfg_load,
    input  bgm_lock_cfg_t i_cfg,
    input  logic          i_valid,
    input  bgm_bb_smp_t   i_smp,
    input  logic          i_enable,    // lock held at 0 while low
    output logic          o_lock,
    output logic          o_quiet,     // level below the floor
    output logic          o_judged     // o_quiet holds the verdict of one more strobe
);

  localparam int MAG_W = BB_W + 2;
  localparam int ACC_W = MAG_W + 16;
  localparam int CMP_W = ACC_W + 8;
  localparam int JUDGED_W = 18;  // saturates at 2^17, four of the longest window

  typedef logic signed [MAG_W-1:0] mag_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [CMP_W-1:0] cmp_t;

  function automatic mag_t magnitude(input logic signed [BB_W-1:0] x);
    return x[BB_W-1] ? -mag_t'(x) : mag_t'(x);
  endfunction

  // ACTIVE CONFIGURATION
  bgm_lock_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg_load || (i_valid && i_smp.flags.epoch)) cfg_r <= i_cfg;
  end

  // STROBE PIPELINE
  // Strobes are at least three clocks apart, so the average may take two cycles per update.
  logic [4:0] step_r;  // magnitude, contrast, partial, average, compare
  logic [4:0] step_nxt;
  logic strobe;
  mag_t abs_i_r;
  mag_t abs_q_r;
  logic arm_r;
  mag_t contrast_r;
  mag_t level_r;
  acc_t contrast_part_r;
  acc_t level_part_r;
  acc_t contrast_acc_r;
  acc_t level_acc_r;
  cmp_t contrast_scaled_r;
  cmp_t on_level_r;
  cmp_t off_level_r;
  logic [JUDGED_W-1:0] judged_r;  // strobes averaged since the last clear
  logic full_r;
  logic quiet_r;
  logic lock_r;
  logic lock_nxt;

  assign strobe = i_valid && i_smp.flags.strobe;

  // DECISION
  // Lock is set only four windows after a clear, because averages that start from zero spread
  // wider on noise than settled ones, and one window was not enough to keep noise out.
  // Both averages decay at the same rate when the input stops, so their ratio keeps its locked
  // value on exact zeros until the leak rounds to zero. The level floor drops lock there instead.
  // While disabled the averages run on and lock is cleared, so a lock set on noise before
  // pull-in is never carried into it.
  always_comb begin
    step_nxt = {step_r[3:0], strobe};
    if (i_clear) step_nxt = '0;
    lock_nxt = lock_r;
    if (step_r[4]) begin
      if (!lock_r && full_r && !quiet_r && contrast_scaled_r > on_level_r) lock_nxt = 1'b1;
      if (lock_r && (quiet_r || contrast_scaled_r < off_level_r)) lock_nxt = 1'b0;
    end
    if (!i_enable) lock_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      step_r <= '0;
      contrast_acc_r <= '0;
      level_acc_r <= '0;
      judged_r <= '0;
      full_r <= 1'b0;
      quiet_r <= 1'b1;
      lock_r <= 1'b0;
    end else begin
      step_r <= step_nxt;
      if (step_r[2]) begin
        contrast_acc_r <= contrast_acc_r + contrast_part_r;
        level_acc_r <= level_acc_r + level_part_r;
        if (!judged_r[JUDGED_W-1]) judged_r <= judged_r + 1'b1;
      end
      if (step_r[3]) begin
        full_r  <= (judged_r >> (5'(cfg_r.window) + 5'd2)) != '0;
        quiet_r <= (level_acc_r >>> cfg_r.window) < acc_t'(LEVEL_MIN);
      end
      lock_r <= lock_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (strobe) begin
      abs_i_r <= magnitude(i_smp.i);
      abs_q_r <= magnitude(i_smp.q);
      arm_r   <= i_smp.flags.arm;
    end
    if (step_r[0]) begin
      contrast_r <= arm_r ? abs_i_r - abs_q_r : abs_q_r - abs_i_r;
      level_r <= abs_i_r + abs_q_r;
    end
    if (step_r[1]) begin
      contrast_part_r <= acc_t'(contrast_r) - (contrast_acc_r >>> cfg_r.window);
      level_part_r <= acc_t'(level_r) - (level_acc_r >>> cfg_r.window);
    end
    if (step_r[3]) begin
      contrast_scaled_r <= cmp_t'(contrast_acc_r) <<< 8;
      on_level_r <= cmp_t'(level_acc_r) * cmp_t'({1'b0, cfg_r.on});
      off_level_r <= cmp_t'(level_acc_r) * cmp_t'({1'b0, cfg_r.off});
    end
  end

  assign o_lock   = lock_r && i_enable;
  assign o_quiet  = quiet_r;
  assign o_judged = step_r[4];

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

  a_lock_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_lock));
  // A clear drops lock in the cycle after it, where the disable no longer holds.
  a_lock_changes_after_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1) $changed(
      lock_r
  ) |-> $past(
      step_r[4] || i_clear || !i_enable
  ));
  a_lock_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_lock);
  a_clear_drops_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !o_lock);
  a_strobe_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe |=> !strobe ##1 !strobe);
  a_set_needs_full_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1) $rose(
      lock_r
  ) |-> $past(
      full_r && !quiet_r && i_enable
  ));
  a_quiet_drops_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r[4] && quiet_r |=> !o_lock);
`endif

endmodule
