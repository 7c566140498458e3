// Farrow resampler control: ring intake, output instants, rate integrator and rewind.
module bgm_farrow_control
  import bgm_pkg::*;
#(
    parameter int FRAC_W = 30,  // fraction bits of positions and rates
    parameter int NU_W   = 40   // rate integrator, FRAC_W + 8 fraction bits
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [31:0] i_ratio,  // active FARROW_RATIO, UQ2.30
    input logic i_rate_reset,  // integrator back to zero
    input logic i_nu_load,  // integrator set to i_nu
    input logic signed [NU_W-1:0] i_nu,
    input logic [1:0] i_rd_count,
    input bgm_ring_smp_t i_rd_smp0,
    input bgm_ring_smp_t i_rd_smp1,
    output logic [1:0] o_rd_take,
    output logic o_epoch_take,
    output logic o_issue,  // one output instant, pops one correction
    input logic signed [31:0] i_corr_step,  // position step, 2^-30 input samples
    input logic signed [31:0] i_corr_rate,  // rate step, 2^-38 input samples per output
    output logic signed [3:0][RING_W-1:0] o_tap_i,
    output logic signed [3:0][RING_W-1:0] o_tap_q,
    output logic [15:0] o_tap_frac,
    output bgm_flags_t o_tap_flags,
    output logic [31:0] o_rate,
    output bgm_lead_t o_lead,  // outputs the delivery pass starts into the settle pass
    output logic o_probe_strobe,  // strobe instant issued, mu in o_probe_mu
    output logic signed [33:0] o_probe_mu
);

  localparam int POS_W = FRAC_W + 4;  // signed, integer part -8..7
  localparam int HIST = 6;  // samples b-2 to b+3 around the base index
  localparam int FILL = 8;  // samples taken after a restart before the first output
  localparam int NEED_W = 5;
  localparam int RESTART_W = POS_W + 2;  // signed, integer part -32..31
  localparam int SHIFT_W = RESTART_W - FRAC_W;
  localparam int SHIFT_MAX = (1 << NEED_W) - 1 - FILL;  // largest delivery restart shift need holds
  localparam int TAP_FRAC_W = 16;
  localparam int NU_SHIFT = NU_W - FRAC_W - 2;  // integrator fraction bits below FRAC_W
  localparam logic signed [POS_W-1:0] ONE = POS_W'(1) <<< FRAC_W;
  localparam logic signed [POS_W-1:0] HALF = POS_W'(1) <<< (FRAC_W - 1);
  localparam logic signed [RESTART_W-1:0] EARLIEST = -(RESTART_W'(9) <<< (FRAC_W - 1));  // -4.5
  localparam bgm_lead_t LEAD_BIT = LEAD_W'(4);  // outputs per bit

  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic signed [RESTART_W-1:0] restart_t;

  // STATE
  bgm_ring_smp_t hist_r[HIST];
  bgm_ring_smp_t hist_nxt[HIST];
  logic [NEED_W-1:0] need_r;
  logic [NEED_W-1:0] need_nxt;
  pos_t mu_r;  // next output instant relative to hist_r[2]
  pos_t mu_nxt;
  pos_t rate_r;
  pos_t rate_nxt;
  logic [2:0] round_r;  // rate rounded to whole samples
  logic [2:0] round_nxt;
  logic signed [NU_W-1:0] nu_r;
  logic signed [NU_W-1:0] nu_nxt;
  logic [1:0] bit_phase_r;
  logic [1:0] bit_phase_nxt;
  logic rewind_pend_r;
  logic rewind_pend_nxt;
  logic epoch_pend_r;
  logic epoch_pend_nxt;
  logic gap_pend_r;  // gap taken since the last output
  logic gap_pend_nxt;
  logic prev_settle_r;
  logic prev_settle_nxt;
  logic pass1_r;
  logic pass1_nxt;
  logic [1:0] bit_phase_start_r;
  logic [1:0] bit_phase_start_nxt;
  restart_t rate3_r;  // three times the rate, for the delivery restart
  pos_t rate_start_r;
  pos_t rate_start_nxt;
  // The settle pass start, its net correction and the lead together can pass 8 samples, so the
  // restart position is kept two integer bits wider than mu.
  restart_t replay_r;  // settle pass start plus its net correction
  restart_t replay_nxt;
  bgm_lead_t lead_r;
  bgm_lead_t lead_nxt;

  // INTAKE
  logic smp1_plain;
  logic restart;
  logic pass2;
  logic [1:0] take;
  logic [1:0] cap;
  logic issue;
  logic taken_gap;

  assign smp1_plain = !i_rd_smp1.flags.rewind && !i_rd_smp1.flags.epoch;
  assign cap = (i_rd_count == 2'd2 && smp1_plain) ? 2'd2 : ((i_rd_count != 2'd0) ? 2'd1 : 2'd0);
  assign restart = (i_rd_count != 2'd0) && i_rd_smp0.flags.rewind && (need_r != '0);
  assign pass2 = restart && prev_settle_r;

  always_comb begin
    if (restart) begin
      take = cap;
    end else if (need_r < NEED_W'(cap)) begin
      take = need_r[1:0];
    end else begin
      take = cap;
    end
  end

  assign issue = !restart && (need_r == NEED_W'(take));

  // A gap taken since the last output is held for the next one. A restart takes several samples
  // before its first output, and the first of them, which carries the gap of a lost replay head,
  // leaves the window unread.
  assign taken_gap = ((take != 2'd0) && i_rd_smp0.flags.gap) ||
      ((take == 2'd2) && i_rd_smp1.flags.gap);

  // WINDOW AFTER THIS CLOCK'S INTAKE
  bgm_ring_smp_t win[HIST];

  always_comb begin
    for (int k = 0; k < HIST; k++) begin
      win[k] = hist_r[k];
    end
    if (take == 2'd1) begin
      for (int k = 0; k < HIST - 1; k++) begin
        win[k] = hist_r[k+1];
      end
      win[HIST-1] = i_rd_smp0;
    end else if (take == 2'd2) begin
      for (int k = 0; k < HIST - 2; k++) begin
        win[k] = hist_r[k+2];
      end
      win[HIST-2] = i_rd_smp0;
      win[HIST-1] = i_rd_smp1;
    end
  end

  // NEXT OUTPUT INSTANT
  // The base index has one sample of hysteresis: mu stays anywhere in [-0.5, 1.5) and the
  // base moves only when mu leaves that range, so jitter near a sample boundary does not
  // toggle between double takes and stalls.
  pos_t sum;
  pos_t moved;
  logic signed [3:0] moved_int;
  logic up;
  logic down;
  logic [NEED_W-1:0] advance;

  assign sum = mu_r + rate_r + pos_t'(i_corr_step);
  assign moved = sum - (pos_t'(round_r) <<< FRAC_W);
  assign moved_int = moved[POS_W-1:FRAC_W];
  assign up = (moved_int > 4'sd1) || (moved_int == 4'sd1 && moved[FRAC_W-1]);
  assign down = (moved_int < -4'sd1) || (moved_int == -4'sd1 && !moved[FRAC_W-1]);
  assign advance = NEED_W'(round_r) + NEED_W'(up) - NEED_W'(down);

  // RESTART POSITION FOR THE DELIVERY PASS
  // The bit counter runs on across both restarts, so strobes stay at least four outputs
  // apart. The delivery pass therefore starts k outputs into the settle pass timing, k being
  // how far the counter has moved on, which puts its strobes on the same instants.
  logic [1:0] lead;
  restart_t lead_offset;
  restart_t target_lead;
  logic before_mark;
  restart_t target;
  logic signed [SHIFT_W-1:0] shift_int;
  logic signed [SHIFT_W-1:0] shift_clamp;

  assign lead = bit_phase_r - bit_phase_start_r;

  always_comb begin
    unique case (lead)
      2'd0: lead_offset = '0;
      2'd1: lead_offset = restart_t'(rate_r);
      2'd2: lead_offset = restart_t'(rate_r) <<< 1;
      default: lead_offset = rate3_r;
    endcase
  end

  // A settle pass that slid back by more than four samples would put the first output before
  // the mark, where the window holds no samples of this pass. The start then moves on by four
  // outputs, one bit, so the strobes stay on the settle pass instants. The lead reported to
  // the NCO includes those four outputs.
  bgm_lead_t lead_total;

  assign target_lead = replay_r + lead_offset;
  assign before_mark = target_lead < EARLIEST;
  assign target = before_mark ? target_lead + (restart_t'(rate_r) <<< 2) : target_lead;
  assign lead_total = LEAD_W'(lead) + (before_mark ? LEAD_BIT : '0);
  assign shift_int = SHIFT_W'((target + restart_t'(HALF)) >>> FRAC_W);

  always_comb begin
    shift_clamp = shift_int;
    if (shift_int < -SHIFT_W'(4)) begin
      shift_clamp = -SHIFT_W'(4);
    end else if (shift_int > SHIFT_W'(SHIFT_MAX)) begin
      shift_clamp = SHIFT_W'(SHIFT_MAX);
    end
  end

  // TAPS AROUND THE OUTPUT INSTANT
  logic signed [3:0] mu_int;
  logic signed [3:0][RING_W-1:0] tap_i;
  logic signed [3:0][RING_W-1:0] tap_q;
  logic [TAP_FRAC_W-1:0] tap_frac;
  bgm_flags_t out_flags;
  int base;

  assign mu_int   = mu_r[POS_W-1:FRAC_W];
  assign tap_frac = mu_r[FRAC_W-1-:TAP_FRAC_W];

  always_comb begin
    base = 1;
    if (mu_int < 4'sd0) begin
      base = 0;
    end else if (mu_int > 4'sd0) begin
      base = 2;
    end

    for (int k = 0; k < 4; k++) begin
      tap_i[k] = win[base+k].i;
      tap_q[k] = win[base+k].q;
    end

    out_flags = tap_frac[TAP_FRAC_W-1] ? win[base+2].flags : win[base+1].flags;
    for (int k = 0; k < 4; k++) begin
      out_flags.ovr = out_flags.ovr | win[base+k].flags.ovr;
      out_flags.gap = out_flags.gap | win[base+k].flags.gap;
      out_flags.lowq = out_flags.lowq | win[base+k].flags.lowq;
      out_flags.parity = out_flags.parity | win[base+k].flags.parity;
      out_flags.excursion = out_flags.excursion | win[base+k].flags.excursion;
    end
    out_flags.gap = out_flags.gap | gap_pend_r | taken_gap;
    out_flags.strobe = (bit_phase_r == 2'd0);
    out_flags.rewind = rewind_pend_r;
    out_flags.epoch = epoch_pend_r || o_epoch_take;
    out_flags.arm = 1'b0;
  end

  // EPOCH AND SETTLE TRACKING OF TAKEN SAMPLES
  always_comb begin
    o_epoch_take = 1'b0;
    prev_settle_nxt = prev_settle_r;
    if (take != 2'd0) begin
      o_epoch_take = i_rd_smp0.flags.epoch;
      prev_settle_nxt = i_rd_smp0.flags.settle;
    end
    if (take == 2'd2) begin
      prev_settle_nxt = i_rd_smp1.flags.settle;
    end
  end

  // STATE UPDATE
  logic signed [NU_W-1:0] nu_base;

  assign nu_base = i_nu_load ? i_nu : nu_r;

  always_comb begin
    for (int k = 0; k < HIST; k++) begin
      hist_nxt[k] = win[k];
    end
    need_nxt = need_r - NEED_W'(take);
    mu_nxt = mu_r;
    nu_nxt = nu_base;
    bit_phase_nxt = bit_phase_r;
    rewind_pend_nxt = rewind_pend_r;
    epoch_pend_nxt = epoch_pend_r || o_epoch_take;
    gap_pend_nxt = gap_pend_r || taken_gap;
    pass1_nxt = pass1_r;
    bit_phase_start_nxt = bit_phase_start_r;
    rate_start_nxt = rate_start_r;
    replay_nxt = replay_r;
    lead_nxt = lead_r;

    if (issue) begin
      need_nxt = advance;
      mu_nxt   = moved;
      if (up) begin
        mu_nxt = moved - ONE;
      end else if (down) begin
        mu_nxt = moved + ONE;
      end
      nu_nxt = nu_base + NU_W'(i_corr_rate);
      bit_phase_nxt = bit_phase_r + 2'd1;
      rewind_pend_nxt = 1'b0;
      epoch_pend_nxt = 1'b0;
      gap_pend_nxt = 1'b0;
      if (pass1_r) begin
        replay_nxt = replay_r + restart_t'(i_corr_step) + restart_t'(pos_t'(rate_r - rate_start_r));
      end
    end

    if (i_rate_reset) begin
      nu_nxt = '0;
    end

    if (restart) begin
      rewind_pend_nxt = 1'b1;
      if (pass2) begin
        need_nxt = NEED_W'(FILL + int'(shift_clamp)) - NEED_W'(take);
        mu_nxt = pos_t'(target - (restart_t'(shift_clamp) <<< FRAC_W));
        pass1_nxt = 1'b0;
        lead_nxt = lead_total;
      end else begin
        need_nxt = NEED_W'(FILL) - NEED_W'(take);
        bit_phase_start_nxt = bit_phase_r;
        rate_start_nxt = rate_r;
        replay_nxt = restart_t'(mu_r);
        pass1_nxt = 1'b1;
      end
    end

    // The rounding bit is widened by concatenation because the synthesis front end
    // sign-extends a size cast of a select from a signed variable.
    rate_nxt  = pos_t'({1'b0, i_ratio}) + pos_t'(nu_nxt >>> NU_SHIFT);
    round_nxt = rate_nxt[FRAC_W+2:FRAC_W] + {2'b00, rate_nxt[FRAC_W-1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      need_r            <= NEED_W'(FILL);
      mu_r              <= '0;
      nu_r              <= '0;
      rate_r            <= pos_t'({1'b0, i_ratio});
      round_r           <= 3'(i_ratio[31:30]) + 3'(i_ratio[29]);
      bit_phase_r       <= '0;
      rewind_pend_r     <= 1'b0;
      epoch_pend_r      <= 1'b0;
      gap_pend_r        <= 1'b0;
      prev_settle_r     <= 1'b0;
      pass1_r           <= 1'b0;
      bit_phase_start_r <= '0;
      rate_start_r      <= '0;
      replay_r          <= '0;
      lead_r            <= '0;
    end else begin
      need_r            <= need_nxt;
      mu_r              <= mu_nxt;
      nu_r              <= nu_nxt;
      rate_r            <= rate_nxt;
      round_r           <= round_nxt;
      bit_phase_r       <= bit_phase_nxt;
      rewind_pend_r     <= rewind_pend_nxt;
      epoch_pend_r      <= epoch_pend_nxt;
      gap_pend_r        <= gap_pend_nxt;
      prev_settle_r     <= prev_settle_nxt;
      pass1_r           <= pass1_nxt;
      bit_phase_start_r <= bit_phase_start_nxt;
      rate_start_r      <= rate_start_nxt;
      replay_r          <= replay_nxt;
      lead_r            <= lead_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HIST; k++) begin
      hist_r[k] <= hist_nxt[k];
    end
    rate3_r <= restart_t'(rate_nxt) + (restart_t'(rate_nxt) <<< 1);
  end

  assign o_rd_take = take;
  assign o_issue = issue;
  assign o_rate = rate_r[POS_W-1] ? '0 : rate_r[31:0];
  assign o_lead = lead_r;
  assign o_probe_strobe = issue && (bit_phase_r == 2'd0);
  assign o_probe_mu = 34'(mu_r);

  assign o_tap_i = tap_i;
  assign o_tap_q = tap_q;
  assign o_tap_frac = tap_frac;
  assign o_tap_flags = out_flags;

`ifndef SYNTHESIS
  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  a_take_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_take <= i_rd_count);

  a_mu_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pass1_r && need_r < NEED_W'(4)
    |-> (mu_r >= -HALF) && (mu_r < ONE + HALF));

  a_advance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> advance <= NEED_W'(3));

  // The lead goes out with the four outputs of a move added, and only with a move.
  logic chk_restart_r;
  logic chk_moved_r;
  logic [1:0] chk_lead_r;

  always_ff @(posedge i_clk) begin
    chk_restart_r <= pass2 && !i_clear;
    chk_moved_r   <= before_mark;
    chk_lead_r    <= lead;
  end

  a_lead_moved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1) chk_restart_r
    |-> (o_lead >= LEAD_BIT) == chk_moved_r && o_lead[1:0] == chk_lead_r);
`endif

endmodule
