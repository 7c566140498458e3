// Arm parity and Costas phase detector behind the C0 filter.
module bgm_costas
  import bgm_pkg::*;
#(
    parameter int ERR_W = BB_W + 2,
    parameter int PAR_SHIFT = 7,  // arm energy average, 2^PAR_SHIFT bits
    parameter int PAR_THRESH = 4,  // contrast of 2^-PAR_THRESH of the level moves the parity
    parameter int PAR_FLAG_BITS = 16  // bits flagged after a parity change
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_valid,
    input  bgm_bb_smp_t             i_smp,
    input  logic                    i_mode,
    input  logic                    i_freeze,       // parity statistic frozen at this sample
    input  logic                    i_excursion,
    output logic                    o_c0_valid,
    output bgm_bb_smp_t             o_c0,
    output logic                    o_err_valid,
    output logic signed [ERR_W-1:0] o_err,
    output bgm_flags_t              o_err_flags,
    output logic                    o_probe_valid,  // top-level probe only
    output logic signed [ BB_W-1:0] o_probe         // top-level probe only
);

  localparam int MAG_W = BB_W + 2;
  localparam int ACC_W = MAG_W + PAR_SHIFT + 1;
  localparam int COUNT_W = $clog2(PAR_FLAG_BITS + 1);

  typedef logic signed [MAG_W-1:0] mag_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic mag_t magnitude(input logic signed [BB_W-1:0] x);
    return x[BB_W-1] ? -mag_t'(x) : mag_t'(x);
  endfunction

  // ARM SELECTION
  logic bit_phase_r;  // toggles on every strobe
  logic bit_phase_nxt;
  logic parity_r;  // 0: I-arm bits on even strobes
  logic parity_nxt;
  logic [COUNT_W-1:0] flag_count_r;
  logic [COUNT_W-1:0] flag_count_nxt;
  logic flag_pending_r;  // change seen, flag from the next strobe
  logic flag_pending_nxt;
  logic parity_flag;
  logic strobe_in;
  logic arm_in;
  logic parity_change;
  logic [PAR_SHIFT:0] warm_r;  // strobes seen, saturating at 2^PAR_SHIFT
  logic warm;

  assign strobe_in = i_valid && i_smp.flags.strobe;
  assign warm = warm_r[PAR_SHIFT];
  assign arm_in = !(bit_phase_r ^ parity_r);

  // C0 OUTPUT STAGE
  logic c0_valid_r;
  bgm_bb_smp_t c0_r;
  bgm_bb_smp_t c0_nxt;

  always_comb begin
    c0_nxt = i_smp;
    c0_nxt.flags.arm = i_smp.flags.strobe && arm_in;
    c0_nxt.flags.parity = i_smp.flags.parity || parity_flag;
    c0_nxt.flags.excursion = i_smp.flags.excursion || i_excursion;
  end

  // PARITY STATISTIC
  logic stat_valid_r;
  logic stat_phase_r;
  logic stat_freeze_r;
  logic diff_freeze_r;
  mag_t abs_i_r;
  mag_t abs_q_r;
  logic diff_valid_r;
  mag_t diff_r;
  mag_t sum_r;
  acc_t stat_acc_r;
  acc_t stat_acc_nxt;
  acc_t mag_acc_r;
  acc_t mag_acc_nxt;

  always_comb begin
    stat_acc_nxt = stat_acc_r;
    mag_acc_nxt = mag_acc_r;
    parity_nxt = parity_r;
    parity_change = 1'b0;
    if (diff_valid_r && !diff_freeze_r) begin
      stat_acc_nxt = stat_acc_r + acc_t'(diff_r) - (stat_acc_r >>> PAR_SHIFT);
      mag_acc_nxt  = mag_acc_r + acc_t'(sum_r) - (mag_acc_r >>> PAR_SHIFT);
      if (warm && !parity_r && stat_acc_r < -(mag_acc_r >>> PAR_THRESH)) parity_nxt = 1'b1;
      if (warm && parity_r && stat_acc_r > (mag_acc_r >>> PAR_THRESH)) parity_nxt = 1'b0;
      parity_change = parity_nxt != parity_r;
    end
  end

  always_comb begin
    bit_phase_nxt = bit_phase_r ^ strobe_in;
    flag_count_nxt = flag_count_r;
    flag_pending_nxt = flag_pending_r || parity_change;
    parity_flag = flag_count_r != '0;
    if (strobe_in && flag_pending_r) begin
      flag_count_nxt = COUNT_W'(PAR_FLAG_BITS - 1);
      flag_pending_nxt = 1'b0;
      parity_flag = 1'b1;
    end else if (strobe_in && flag_count_r != '0) begin
      flag_count_nxt = flag_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bit_phase_r <= 1'b0;
      parity_r <= 1'b0;
      flag_count_r <= '0;
      flag_pending_r <= 1'b0;
      c0_valid_r <= 1'b0;
      stat_valid_r <= 1'b0;
      diff_valid_r <= 1'b0;
      stat_acc_r <= '0;
      mag_acc_r <= '0;
      warm_r <= '0;
    end else begin
      if (diff_valid_r && !diff_freeze_r && !warm) warm_r <= warm_r + 1'b1;
      bit_phase_r <= bit_phase_nxt;
      parity_r <= parity_nxt;
      flag_count_r <= flag_count_nxt;
      flag_pending_r <= flag_pending_nxt;
      c0_valid_r <= i_valid;
      stat_valid_r <= strobe_in;
      diff_valid_r <= stat_valid_r;
      stat_acc_r <= stat_acc_nxt;
      mag_acc_r <= mag_acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    c0_r <= c0_nxt;
    if (strobe_in) begin
      abs_i_r <= magnitude(i_smp.i);
      abs_q_r <= magnitude(i_smp.q);
      stat_phase_r <= bit_phase_r;
      stat_freeze_r <= i_freeze;
    end
    if (stat_valid_r) begin
      diff_r <= stat_phase_r ? abs_q_r - abs_i_r : abs_i_r - abs_q_r;
      sum_r <= abs_i_r + abs_q_r;
      diff_freeze_r <= stat_freeze_r;
    end
  end

  assign o_c0_valid = c0_valid_r;
  assign o_c0 = c0_r;

  // PHASE DETECTOR
  logic err_valid_r;
  logic signed [ERR_W-1:0] err_r;
  logic signed [ERR_W-1:0] err_nxt;
  bgm_flags_t err_flags_r;
  logic probe_valid_r;
  logic probe_valid_nxt;
  logic signed [BB_W-1:0] probe_r;
  logic signed [ERR_W-1:0] q_term;
  logic signed [ERR_W-1:0] i_term;

  always_comb begin
    q_term = c0_r.i[BB_W-1] ? -ERR_W'(c0_r.q) : ERR_W'(c0_r.q);
    i_term = c0_r.q[BB_W-1] ? ERR_W'(c0_r.i) : -ERR_W'(c0_r.i);
    probe_valid_nxt = 1'b0;
    if (!i_mode) begin
      err_nxt = q_term + i_term;
    end else if (c0_r.flags.strobe) begin
      err_nxt = c0_r.flags.arm ? q_term : i_term;
      probe_valid_nxt = c0_valid_r;
    end else begin
      err_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      err_valid_r   <= 1'b0;
      probe_valid_r <= 1'b0;
    end else begin
      err_valid_r   <= c0_valid_r;
      probe_valid_r <= probe_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r <= err_nxt;
    err_flags_r <= c0_r.flags;
    if (err_nxt > ERR_W'(2 ** (BB_W - 1) - 1)) probe_r <= {1'b0, {(BB_W - 1) {1'b1}}};
    else probe_r <= err_nxt[BB_W-1:0];
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_err_flags = err_flags_r;
  assign o_probe_valid = probe_valid_r;
  assign o_probe = probe_r;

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

  a_arm_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_c0_valid && o_c0.flags.arm |-> o_c0.flags.strobe);
  // A clear drops the C0 sample of its own cycle, whose error would be due in the cycle after
  // it, where the disable no longer holds.
  a_err_follows_c0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1) o_err_valid == $past(
      o_c0_valid && !i_clear
  ));
  a_probe_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe_valid |-> o_err_valid);
  a_strobe_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe_in |=> !strobe_in ##1 !strobe_in);
  a_parity_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      diff_valid_r && diff_freeze_r |=> $stable(
      stat_acc_r
  ) && $stable(
      mag_acc_r
  ) && $stable(
      parity_r
  ));
`endif

endmodule
