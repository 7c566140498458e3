// Timing error detectors on the C0 output: square-law Gardner and active-arm Gardner.
module bgm_ted
  import bgm_pkg::*;
  import bgm_timing_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_valid,
    input  bgm_bb_smp_t        i_smp,
    input  logic               i_track,       // active-arm detector for this sample
    output logic               o_valid,       // one per input sample, fixed latency
    output logic               o_strobe,      // o_err holds a bit's error
    output logic               o_settle,
    output logic               o_present,
    output logic               o_track,       // o_err comes from the active-arm detector
    output logic signed [15:0] o_err,
    output logic               o_sq_valid,    // squared sample r[n] for the lock detector
    output logic               o_sq_strobe,
    output logic               o_sq_present,
    output logic signed [15:0] o_sq_re,
    output logic signed [15:0] o_sq_im,
    output logic        [15:0] o_sq_mag,      // abs(r[n])
    output logic               o_sq_bad       // r[n] overdriven or near the clip level
);

  localparam int SQ_SHIFT = 15;  // squared sample scaled back to 16 bits
  localparam int ERR_SHIFT = 8;
  localparam int R_W = 16;
  localparam int HIST = 4;  // squared samples kept before the newest
  localparam int TERM_LEN = HIST + 1;
  localparam int LAT = 6;
  localparam int SPB = 4;  // samples per bit
  // A squared sample with |re| + |im| this large comes from a C0 output at about twice its normal
  // peak, which only an AGC transient produces. A clean signal at the AGC target stays below 6,600.
  localparam int HOT_LEVEL = 2 ** 14;

  typedef struct packed {
    logic signed [R_W-1:0] re;
    logic signed [R_W-1:0] im;
  } sq_t;

  // VALID AND FLAG PIPE
  logic [LAT-1:0] valid_r;
  logic [1:0] strobe_r;
  logic [LAT-1:0] settle_r;
  logic [LAT-1:0] present_r;
  logic [LAT-1:0] rewind_r;
  logic [1:0] ovr_r;
  logic [LAT-1:0] track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    strobe_r <= {strobe_r[0], i_smp.flags.strobe};
    settle_r <= {settle_r[LAT-2:0], i_smp.flags.settle};
    present_r <= {present_r[LAT-2:0], i_smp.flags.present};
    rewind_r <= {rewind_r[LAT-2:0], i_smp.flags.rewind};
    ovr_r    <= {ovr_r[0], i_smp.flags.ovr};
    track_r  <= {track_r[LAT-2:0], i_track};
  end

  // SQUARE
  logic signed [2*BB_W-1:0] ii_r;
  logic signed [2*BB_W-1:0] qq_r;
  logic signed [2*BB_W-1:0] iq_r;
  logic signed [2*BB_W+1:0] sq_re;
  logic signed [2*BB_W+1:0] sq_im;
  sq_t sq_r;

  always_ff @(posedge i_clk) begin
    ii_r <= (2 * BB_W)'(square(square_in_t'(i_smp.i)));
    qq_r <= (2 * BB_W)'(square(square_in_t'(i_smp.q)));
    iq_r <= i_smp.i * i_smp.q;
  end

  assign sq_re = ((2 * BB_W + 2)'(ii_r) - (2 * BB_W + 2)'(qq_r)) >>> SQ_SHIFT;
  assign sq_im = (2 * BB_W + 2)'(iq_r) >>> (SQ_SHIFT - 1);

  function automatic logic signed [R_W-1:0] sat(input logic signed [2*BB_W+1:0] value);
    if (value > (2 * BB_W + 2)'(2 ** (R_W - 1) - 1)) begin
      return R_W'(2 ** (R_W - 1) - 1);
    end else if (value < -(2 * BB_W + 2)'(2 ** (R_W - 1))) begin
      return -R_W'(2 ** (R_W - 1));
    end
    return R_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    sq_r.re <= sat(sq_re);
    sq_r.im <= sat(sq_im);
  end

  // abs(r) is abs(y)^2 scaled like r, so the lock detector can normalize its line power.
  logic [2*BB_W:0] sq_mag;
  logic [ R_W-1:0] sq_mag_r;

  assign sq_mag = ((2 * BB_W + 1)'(unsigned'(ii_r)) + (2 * BB_W + 1)'(unsigned'(qq_r))) >> SQ_SHIFT;

  always_ff @(posedge i_clk) begin
    sq_mag_r <= (sq_mag > (2 * BB_W + 1)'(2 ** R_W - 1)) ? '1 : R_W'(sq_mag);
  end

  // SQUARED STREAM FOR THE LOCK DETECTOR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_sq_valid <= 1'b0;
    end else begin
      o_sq_valid <= valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_sq_strobe  <= strobe_r[1];
    o_sq_present <= present_r[1];
    o_sq_re      <= sq_r.re;
    o_sq_im      <= sq_r.im;
    o_sq_mag     <= sq_mag_r;
  end

  // SAMPLE HISTORY
  // The history restarts at a rewind sample, so no error is formed across a ring jump.
  sq_t hist_r[HIST];
  logic [HIST-1:0] hist_ovr_r;
  logic signed [R_W:0] mag_re;
  logic signed [R_W:0] mag_im;
  logic hot;
  logic [2:0] fill_r;
  logic [2:0] fill_nxt;

  always_comb begin
    fill_nxt = fill_r;
    if (valid_r[1]) begin
      if (rewind_r[1]) begin
        fill_nxt = 3'd1;
      end else if (fill_r != 3'(TERM_LEN)) begin
        fill_nxt = fill_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      fill_r <= '0;
    end else begin
      fill_r <= fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      hist_r[0] <= sq_r;
      for (int k = 1; k < HIST; k++) begin
        hist_r[k] <= hist_r[k-1];
      end
      hist_ovr_r <= {hist_ovr_r[HIST-2:0], ovr_r[1] || hot};
    end
  end

  assign mag_re = sq_r.re[R_W-1] ? -(R_W + 1)'(sq_r.re) : (R_W + 1)'(sq_r.re);
  assign mag_im = sq_r.im[R_W-1] ? -(R_W + 1)'(sq_r.im) : (R_W + 1)'(sq_r.im);
  assign hot = (R_W + 2)'(mag_re) + (R_W + 2)'(mag_im) >= (R_W + 2)'(HOT_LEVEL);

  always_ff @(posedge i_clk) begin
    o_sq_bad <= ovr_r[1] || hot;
  end

  // GARDNER TERMS
  // A term that touches a clipped or overdriven sample is set to zero. The AGC overshoots at a
  // signal onset, and the error grows with the fourth power of the level, so a few such terms
  // would drive the average to full scale in one direction. The operands are taken from the
  // history as the strobe sample enters it and are kept for the two products of the term.
  logic clipped;
  logic term_load;
  logic signed [R_W:0] diff_re_r;
  logic signed [R_W:0] diff_im_r;
  sq_t mid_r;
  logic use_r;
  logic use_c_r;

  assign clipped   = ovr_r[1] || hot || hist_ovr_r[1] || hist_ovr_r[3];
  assign term_load = valid_r[1] && strobe_r[1];

  always_ff @(posedge i_clk) begin
    if (term_load) begin
      diff_re_r <= (R_W + 1)'(sq_r.re) - (R_W + 1)'(hist_r[3].re);
      diff_im_r <= (R_W + 1)'(sq_r.im) - (R_W + 1)'(hist_r[3].im);
      mid_r <= clipped ? '0 : hist_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    use_r   <= (fill_nxt == 3'(TERM_LEN)) && strobe_r[1];
    use_c_r <= use_r;
  end

  // ACTIVE-ARM HISTORY
  // Once the carrier is locked, the bit at a strobe sits on the arm named by flags.arm. The
  // Gardner term on that arm uses the samples one and two bits back on the same arm. A term at a
  // bit flagged parity is zeroed, because the arm was wrong just before a parity change and a
  // term on the wrong arm pushes the strobe away from the peak.
  localparam int ARM_HIST = 2 * SPB;
  localparam int ARM_SHIFT = 15;
  // A C0 sample this large is about twice the normal peak, which only an AGC transient gives.
  localparam int ARM_HOT = 24576;

  typedef struct packed {
    logic signed [BB_W-1:0] i;
    logic signed [BB_W-1:0] q;
    logic bad;  // overrange or overdriven
  } arm_smp_t;

  arm_smp_t arm_now;
  arm_smp_t arm_hist_r[ARM_HIST];
  logic [3:0] arm_fill_r;
  logic arm_ready;

  function automatic logic hot_value(input logic signed [BB_W-1:0] value);
    return value >= BB_W'(ARM_HOT) || value <= -BB_W'(ARM_HOT);
  endfunction

  assign arm_now.i   = i_smp.i;
  assign arm_now.q   = i_smp.q;
  assign arm_now.bad = i_smp.flags.ovr || hot_value(i_smp.i) || hot_value(i_smp.q);
  assign arm_ready   = arm_fill_r == 4'(ARM_HIST) && !i_smp.flags.rewind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      arm_fill_r <= '0;
    end else if (i_valid) begin
      if (i_smp.flags.rewind) begin
        arm_fill_r <= 4'd1;
      end else if (arm_fill_r != 4'(ARM_HIST)) begin
        arm_fill_r <= arm_fill_r + 4'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      arm_hist_r[0] <= arm_now;
      for (int k = 1; k < ARM_HIST; k++) begin
        arm_hist_r[k] <= arm_hist_r[k-1];
      end
    end
  end

  // ACTIVE-ARM TERM
  logic signed [BB_W-1:0] arm_x0;
  logic signed [BB_W-1:0] arm_mid;
  logic signed [BB_W-1:0] arm_x8;
  logic arm_bad;
  logic signed [BB_W:0] arm_diff_r;
  logic signed [BB_W-1:0] arm_mid_r;
  logic arm_use_r;

  always_comb begin
    arm_x0 = i_smp.flags.arm ? i_smp.i : i_smp.q;
    arm_mid = i_smp.flags.arm ? arm_hist_r[SPB-1].i : arm_hist_r[SPB-1].q;
    arm_x8 = i_smp.flags.arm ? arm_hist_r[ARM_HIST-1].i : arm_hist_r[ARM_HIST-1].q;
    arm_bad = arm_now.bad || arm_hist_r[SPB-1].bad || arm_hist_r[ARM_HIST-1].bad
        || i_smp.flags.parity;
  end

  always_ff @(posedge i_clk) begin
    arm_diff_r <= (BB_W + 1)'(arm_x0) - (BB_W + 1)'(arm_x8);
    arm_mid_r  <= arm_bad ? '0 : arm_mid;
  end

  // SHARED PRODUCT
  // The three products of a bit (active-arm term, then the real and imaginary parts of the
  // square-law term) fall one, three and four clocks after the strobe sample enters. Strobes are
  // at least four clocks apart, so one multiplier serves all three.
  logic term_re_r;
  logic term_im_r;
  logic signed [BB_W:0] prod_diff;
  logic signed [BB_W-1:0] prod_mid;
  logic signed [2*BB_W:0] prod_r;
  logic signed [2*R_W:0] err_re_r;
  logic use_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      term_re_r <= 1'b0;
      term_im_r <= 1'b0;
    end else begin
      term_re_r <= term_load;
      term_im_r <= term_re_r;
    end
  end

  always_comb begin
    if (arm_use_r) begin
      prod_diff = arm_diff_r;
      prod_mid  = arm_mid_r;
    end else if (term_im_r) begin
      prod_diff = diff_im_r;
      prod_mid  = mid_r.im;
    end else begin
      prod_diff = diff_re_r;
      prod_mid  = mid_r.re;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r   <= prod_mid * prod_diff;
    err_re_r <= prod_r;
    use_d_r  <= use_c_r;
  end

  // ERROR AND METRIC OUTPUT
  // g is not clipped before the average. At the AGC target a 16-bit clip hits most bits, and the
  // clipped pattern noise turns the S-curve over, so only e is saturated.
  localparam int G_W = 2 * R_W + 2 - ERR_SHIFT;
  logic signed [2*R_W+1:0] err_sum;

  assign err_sum = (2 * R_W + 2)'(err_re_r) + (2 * R_W + 2)'(prod_r);

  // SELF-NOISE SMOOTHING
  // The square-law error carries strong pattern noise with a zero at DC, so it is averaged
  // over the last eight bits before the loop filter, which removes most of it.
  localparam int AVG_LEN = 8;
  localparam int AVG_W = G_W + $clog2(AVG_LEN);
  logic signed [G_W-1:0] err_now;
  logic signed [G_W-1:0] err_now_r;
  logic use_e_r;
  logic signed [G_W-1:0] err_hist_r[AVG_LEN];
  logic signed [AVG_W-1:0] err_acc_r;
  logic signed [AVG_W-1:0] err_acc_nxt;
  logic signed [AVG_W-1:0] err_avg;
  logic restart_r;

  assign err_now = G_W'(err_sum >>> ERR_SHIFT);

  always_ff @(posedge i_clk) begin
    err_now_r <= err_now;
    use_e_r   <= use_d_r;
  end

  assign err_acc_nxt = err_acc_r + AVG_W'(err_now_r) - AVG_W'(err_hist_r[AVG_LEN-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      restart_r <= 1'b1;
    end else if (valid_r[LAT-1] && rewind_r[LAT-1]) begin
      restart_r <= 1'b1;
    end else if (use_e_r && valid_r[LAT-1]) begin
      restart_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (use_e_r && valid_r[LAT-1]) begin
      if (restart_r) begin
        err_hist_r[0] <= err_now_r;
        for (int k = 1; k < AVG_LEN; k++) begin
          err_hist_r[k] <= '0;
        end
        err_acc_r <= AVG_W'(err_now_r);
      end else begin
        err_hist_r[0] <= err_now_r;
        for (int k = 1; k < AVG_LEN; k++) begin
          err_hist_r[k] <= err_hist_r[k-1];
        end
        err_acc_r <= err_acc_nxt;
      end
    end
  end

  // ACTIVE-ARM ERROR
  logic signed [2*BB_W:0] arm_scaled;
  logic arm_use_d_r;
  logic signed [15:0] arm_err_r;
  logic arm_use_e_r;

  assign arm_scaled = prod_r >>> ARM_SHIFT;

  always_ff @(posedge i_clk) begin
    if (arm_scaled > (2 * BB_W + 1)'(32767)) begin
      arm_err_r <= 16'sd32767;
    end else if (arm_scaled < -(2 * BB_W + 1)'(32768)) begin
      arm_err_r <= -16'sd32768;
    end else begin
      arm_err_r <= 16'(arm_scaled);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      arm_use_r   <= 1'b0;
      arm_use_d_r <= 1'b0;
      arm_use_e_r <= 1'b0;
    end else begin
      arm_use_r   <= i_valid && i_smp.flags.strobe && arm_ready;
      arm_use_d_r <= arm_use_r;
      arm_use_e_r <= arm_use_d_r;
    end
  end

  // Both detectors run on every sample, so the square-law average stays current in track and a
  // change of detector moves neither the integrator nor the fraction.
  localparam int ARM_ALIGN = LAT - 3;
  logic signed [15:0] arm_err_d_r[ARM_ALIGN];
  logic [ARM_ALIGN-1:0] arm_use_q_r;

  always_ff @(posedge i_clk) begin
    arm_err_d_r[0] <= arm_err_r;
    for (int k = 1; k < ARM_ALIGN; k++) begin
      arm_err_d_r[k] <= arm_err_d_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      arm_use_q_r <= '0;
    end else begin
      arm_use_q_r <= {arm_use_q_r[ARM_ALIGN-2:0], arm_use_e_r};
    end
  end

  // OUTPUTS
  logic track_now;
  logic signed [15:0] sq_err;

  assign track_now = track_r[LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_valid  <= 1'b0;
      o_strobe <= 1'b0;
    end else begin
      o_valid  <= valid_r[LAT-1];
      o_strobe <= valid_r[LAT-1] && (track_now ? arm_use_q_r[ARM_ALIGN-1] : use_e_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_settle  <= settle_r[LAT-1];
    o_present <= present_r[LAT-1];
    o_track   <= track_now;
  end

  assign err_avg = (restart_r ? AVG_W'(err_now_r) : err_acc_nxt) >>> $clog2(AVG_LEN);

  always_comb begin
    if (err_avg > AVG_W'(32767)) begin
      sq_err = 16'sd32767;
    end else if (err_avg < -AVG_W'(32768)) begin
      sq_err = -16'sd32768;
    end else begin
      sq_err = 16'(err_avg);
    end
  end

  always_ff @(posedge i_clk) begin
    o_err <= track_now ? arm_err_d_r[ARM_ALIGN-1] : sq_err;
  end

`ifndef SYNTHESIS
  a_strobe_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_strobe |-> o_valid);

  a_one_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      !(arm_use_r && (term_re_r || term_im_r)) && !(term_re_r && term_im_r));

  a_arm_use_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      arm_use_q_r[ARM_ALIGN-1] |-> valid_r[LAT-1]);
`endif

endmodule
