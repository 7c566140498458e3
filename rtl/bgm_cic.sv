// Third-order CIC decimator with a programmable ratio of 2 to 16.
module bgm_cic
  import bgm_pkg::*;
#(
    parameter int ORDER     = 3,
    parameter int RLOG2_MAX = 4,
    parameter int ACC_W     = FE_W + ORDER * RLOG2_MAX
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic        [2:0] i_rlog2,  // 1 to RLOG2_MAX
    input  logic              i_valid,
    input  bgm_fe_smp_t       i_smp,
    output logic              o_valid,
    output bgm_fe_smp_t       o_smp
);

  localparam int SHIFT_W = $clog2(ORDER * RLOG2_MAX + 1);
  localparam int FILL_W = $clog2(ORDER + 1);
  localparam bgm_flags_t OR_MASK = '{
      ovr: 1'b1,
      gap: 1'b1,
      lowq: 1'b1,
      parity: 1'b1,
      excursion: 1'b1,
      default: 1'b0
  };

  typedef logic signed [ACC_W-1:0] acc_t;

  // INTEGRATORS
  // Each integrator adds the previous stage's registered value, so the chain has one add per
  // clock and a pure delay of ORDER-1 samples. Widths wrap modulo 2^ACC_W by design.
  acc_t integ_i_r[ORDER];
  acc_t integ_q_r[ORDER];

  always_ff @(posedge i_clk) begin
    if (i_flush) begin
      for (int k = 0; k < ORDER; k++) begin
        integ_i_r[k] <= '0;
        integ_q_r[k] <= '0;
      end
    end else if (i_valid) begin
      integ_i_r[0] <= integ_i_r[0] + ACC_W'(i_smp.i);
      integ_q_r[0] <= integ_q_r[0] + ACC_W'(i_smp.q);
      for (int k = 1; k < ORDER; k++) begin
        integ_i_r[k] <= integ_i_r[k] + integ_i_r[k-1];
        integ_q_r[k] <= integ_q_r[k] + integ_q_r[k-1];
      end
    end
  end

  // DECIMATION PHASE
  logic [RLOG2_MAX-1:0] count_r;
  logic [RLOG2_MAX-1:0] count_nxt;
  logic [RLOG2_MAX-1:0] ratio_m1;
  logic take_r;
  logic take_nxt;
  bgm_flags_t group_flags_r;
  bgm_flags_t group_flags_nxt;

  assign ratio_m1 = RLOG2_MAX'((1 << i_rlog2) - 1);

  always_comb begin
    count_nxt       = count_r;
    take_nxt        = 1'b0;
    group_flags_nxt = group_flags_r;
    if (i_valid) begin
      group_flags_nxt = group_flags_r | (i_smp.flags & OR_MASK);
      if (count_r == ratio_m1) begin
        count_nxt = '0;
        take_nxt  = 1'b1;
      end else begin
        count_nxt = count_r + 1'b1;
      end
    end
    if (take_r) begin
      group_flags_nxt = i_valid ? (i_smp.flags & OR_MASK) : '0;
    end
    if (i_flush) begin
      count_nxt       = '0;
      take_nxt        = 1'b0;
      group_flags_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      take_r        <= 1'b0;
      group_flags_r <= '0;
    end else begin
      count_r       <= count_nxt;
      take_r        <= take_nxt;
      group_flags_r <= group_flags_nxt;
    end
  end

  // COMBS
  acc_t comb_i_r[ORDER+1];
  acc_t comb_q_r[ORDER+1];
  acc_t delay_i_r[ORDER];
  acc_t delay_q_r[ORDER];
  bgm_flags_t span_r[ORDER];
  bgm_flags_t comb_flags_r[ORDER+1];
  logic [ORDER:0] comb_valid_r;
  bgm_flags_t span_flags;

  always_comb begin
    // The group register already holds the sample that completed the group.
    span_flags = group_flags_r;
    for (int k = 0; k < ORDER; k++) begin
      span_flags = span_flags | span_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r) begin
      comb_i_r[0] <= integ_i_r[ORDER-1];
      comb_q_r[0] <= integ_q_r[ORDER-1];
      span_r[0]   <= group_flags_r;
      for (int k = 1; k < ORDER; k++) begin
        span_r[k] <= span_r[k-1];
      end
      comb_flags_r[0] <= span_flags;
    end
    for (int k = 0; k < ORDER; k++) begin
      if (comb_valid_r[k]) begin
        comb_i_r[k+1]     <= comb_i_r[k] - delay_i_r[k];
        comb_q_r[k+1]     <= comb_q_r[k] - delay_q_r[k];
        delay_i_r[k]      <= comb_i_r[k];
        delay_q_r[k]      <= comb_q_r[k];
        comb_flags_r[k+1] <= comb_flags_r[k];
      end
    end
    if (i_flush) begin
      for (int k = 0; k < ORDER; k++) begin
        delay_i_r[k] <= '0;
        delay_q_r[k] <= '0;
        span_r[k]    <= '0;
      end
    end
  end

  // Outputs resume after the comb delays have been refilled.
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic out_valid_nxt;

  always_comb begin
    fill_nxt      = fill_r;
    out_valid_nxt = 1'b0;
    if (comb_valid_r[ORDER]) begin
      if (fill_r == FILL_W'(ORDER)) begin
        out_valid_nxt = 1'b1;
      end else begin
        fill_nxt = fill_r + 1'b1;
      end
    end
    if (i_flush) begin
      fill_nxt      = '0;
      out_valid_nxt = 1'b0;
    end
  end

  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r <= '0;
      fill_r       <= '0;
      out_valid_r  <= 1'b0;
    end else begin
      comb_valid_r <= i_flush ? '0 : {comb_valid_r[ORDER-1:0], take_r};
      fill_r       <= fill_nxt;
      out_valid_r  <= out_valid_nxt;
    end
  end

  assign o_valid = out_valid_r;

  // SCALE BY R^-ORDER
  logic [SHIFT_W-1:0] shift;
  // Unity gain leaves the bits above FE_W as sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  acc_t round_i;
  acc_t round_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift   = SHIFT_W'(ORDER) * SHIFT_W'(i_rlog2);
  assign round_i = (comb_i_r[ORDER] + (acc_t'(1) <<< (shift - 1'b1))) >>> shift;
  assign round_q = (comb_q_r[ORDER] + (acc_t'(1) <<< (shift - 1'b1))) >>> shift;

  bgm_fe_smp_t out_r;

  always_ff @(posedge i_clk) begin
    out_r.i     <= round_i[FE_W-1:0];
    out_r.q     <= round_q[FE_W-1:0];
    out_r.flags <= comb_flags_r[ORDER];
  end

  assign o_smp = out_r;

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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rlog2 >= 3'd1 && i_rlog2 <= 3'(RLOG2_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r |=> !take_r);
  // A new ratio arrives together with the flush, and the count from the old ratio is only
  // cleared at the end of that clock, so the range check skips the flush clock.
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1)
                   $stable(i_rlog2) || i_flush);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush || count_r <= ratio_m1);
`endif

endmodule
