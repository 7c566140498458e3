// Timing lock detector on the half-bit-rate line of the squared C0 output, with hysteresis.
module bgm_timing_lock
  import bgm_pkg::*;
  import bgm_timing_pkg::*;
#(
    // Line power against the energy of r that sets lock, in units of its mean on noise (about 1.55)
    parameter int STRENGTH_ON   = 6,
    parameter int STRENGTH_HOLD = 3   // lock falls after two windows in a row below this
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    input  logic                 i_valid,
    input  logic                 i_hold,    // level kept, window restarted
    input  logic                 i_short,   // half windows, set at the hold strength
    input  logic                 i_strobe,
    input  logic signed   [15:0] i_re,
    input  logic signed   [15:0] i_im,
    input  logic          [15:0] i_mag,     // abs(r)
    input  bgm_lock_cfg_t        i_cfg,
    output logic                 o_lock
);

  localparam int ACC_W = 40;
  localparam int RED_W = 18;  // accumulators are reduced to this width before the products
  localparam int CMP_W = 48;
  localparam logic signed [9:0] INV_SQRT2 = 10'sd181;  // 1/sqrt(2) in Q1.8

  typedef logic signed [ACC_W-1:0] acc_t;

  // LINE PHASE
  // Sample n of a bit pair is turned by exp(-j*pi*n/4) for the upper line and by its
  // conjugate for the lower one. The low bits of n are realigned at every strobe.
  logic [2:0] step_r;
  logic [2:0] step;

  assign step = i_strobe ? {step_r[2], 2'b00} : step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      step_r <= 3'd1;
    end else if (i_valid) begin
      step_r <= step + 3'd1;
    end
  end

  // ROTATION BY MULTIPLES OF 45 DEGREES
  logic signed [17:0] diag_sum;
  logic signed [17:0] diag_dif;
  logic signed [19:0] diag_sum_scaled;
  logic signed [19:0] diag_dif_scaled;
  logic signed [19:0] a_re;  // r * exp(-j*pi*n/4)
  logic signed [19:0] a_im;
  logic signed [19:0] b_re;  // r * exp(+j*pi*n/4)
  logic signed [19:0] b_im;
  logic signed [19:0] re_w;
  logic signed [19:0] im_w;
  logic signed [19:0] sum_w;
  logic signed [19:0] dif_w;

  assign diag_sum = 18'(i_re) + 18'(i_im);
  assign diag_dif = 18'(i_re) - 18'(i_im);
  assign diag_sum_scaled = 20'((28'(diag_sum) * 28'(INV_SQRT2)) >>> 8);
  assign diag_dif_scaled = 20'((28'(diag_dif) * 28'(INV_SQRT2)) >>> 8);
  assign re_w = 20'(i_re);
  assign im_w = 20'(i_im);
  assign sum_w = 20'(diag_sum_scaled);
  assign dif_w = 20'(diag_dif_scaled);

  // The lower line turns by the conjugate, which is the upper line's table read at -n.
  assign {a_re, a_im} = rotate_octant(step, re_w, im_w, sum_w, dif_w);
  assign {b_re, b_im} = rotate_octant(3'(-step), re_w, im_w, sum_w, dif_w);

  logic rot_valid_r;
  logic rot_hold_r;
  logic rot_strobe_r;
  logic [15:0] rot_mag_r;
  logic signed [19:0] a_re_r;
  logic signed [19:0] a_im_r;
  logic signed [19:0] b_re_r;
  logic signed [19:0] b_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rot_valid_r <= 1'b0;
      rot_hold_r  <= 1'b0;
    end else begin
      rot_valid_r <= i_valid;
      rot_hold_r  <= i_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    rot_strobe_r <= i_strobe;
    rot_mag_r <= i_mag;
    a_re_r <= a_re;
    a_im_r <= a_im;
    b_re_r <= b_re;
    b_im_r <= b_im;
  end

  // WINDOW ACCUMULATION
  // A hold empties the window and makes no decision, so the level is kept and the first decision
  // after the hold judges a full window of samples taken after it. A change of the window length
  // does the same, because a count past a shorter window would never end it.
  logic [3:0] window;
  logic [3:0] window_r;
  logic restart;

  assign window = (i_short && i_cfg.window != '0) ? i_cfg.window - 4'd1 : i_cfg.window;

  // Reset to a constant, so the first clock after a reset of any length may restart a window
  // that is empty then anyway.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else begin
      window_r <= window;
    end
  end

  assign restart = rot_hold_r || (window_r != window);

  acc_t up_re_r;
  acc_t up_im_r;
  acc_t low_re_r;
  acc_t low_im_r;
  acc_t mag_acc_r;
  logic [15:0] bits_r;
  logic done;
  logic [15:0] last;

  assign last = 16'((32'd1 << window) - 1);
  assign done = rot_valid_r && rot_strobe_r && !restart && (bits_r == last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      up_re_r <= '0;
      up_im_r <= '0;
      low_re_r <= '0;
      low_im_r <= '0;
      mag_acc_r <= '0;
      bits_r <= '0;
    end else if (restart) begin
      up_re_r <= '0;
      up_im_r <= '0;
      low_re_r <= '0;
      low_im_r <= '0;
      mag_acc_r <= '0;
      bits_r <= '0;
    end else if (rot_valid_r) begin
      if (done) begin
        up_re_r <= acc_t'(a_re_r);
        up_im_r <= acc_t'(a_im_r);
        low_re_r <= acc_t'(b_re_r);
        low_im_r <= acc_t'(b_im_r);
        mag_acc_r <= acc_t'(rot_mag_r);
        bits_r <= '0;
      end else begin
        up_re_r   <= up_re_r + acc_t'(a_re_r);
        up_im_r   <= up_im_r + acc_t'(a_im_r);
        low_re_r  <= low_re_r + acc_t'(b_re_r);
        low_im_r  <= low_im_r + acc_t'(b_im_r);
        mag_acc_r <= mag_acc_r + acc_t'(rot_mag_r);
        if (rot_strobe_r) begin
          bits_r <= bits_r + 16'd1;
        end
      end
    end
  end

  // REDUCE
  // The sums grow with the window, so they are shifted down by the window length before the
  // products. A window boundary sample starts the next window. The lines are carried as their
  // sum S = U + L and difference D = U - L of the reduced sums, because abs(S)^2 + abs(D)^2 is
  // twice the line power and abs(S)^2 - abs(D)^2 is four times Re{U conj(L)}. Four squares then
  // replace four squares and two products.
  localparam int PIPE = 5;
  localparam int SQ_W = RED_W + 1;
  localparam int POW_W = 2 * SQ_W;

  typedef logic signed [RED_W-1:0] red_t;
  typedef logic signed [SQ_W-1:0] line_t;

  logic [PIPE-1:0] pipe_r;
  logic [PIPE-1:0] short_r;
  logic [4:0] reduce;
  red_t up_re_red;
  red_t up_im_red;
  red_t low_re_red;
  red_t low_im_red;
  line_t sum_re_r;
  line_t sum_im_r;
  line_t dif_re_r;
  line_t dif_im_r;
  line_t mag_red_r;

  assign reduce = 5'(window) + 5'd2;
  assign up_re_red = RED_W'(up_re_r >>> reduce);
  assign up_im_red = RED_W'(up_im_r >>> reduce);
  assign low_re_red = RED_W'(low_re_r >>> reduce);
  assign low_im_red = RED_W'(low_im_r >>> reduce);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pipe_r <= '0;
    end else begin
      pipe_r <= {pipe_r[PIPE-2:0], done};
    end
  end

  always_ff @(posedge i_clk) begin
    short_r <= {short_r[PIPE-2:0], i_short};
  end

  always_ff @(posedge i_clk) begin
    if (done) begin
      sum_re_r  <= SQ_W'(up_re_red) + SQ_W'(low_re_red);
      sum_im_r  <= SQ_W'(up_im_red) + SQ_W'(low_im_red);
      dif_re_r  <= SQ_W'(up_re_red) - SQ_W'(low_re_red);
      dif_im_r  <= SQ_W'(up_im_red) - SQ_W'(low_im_red);
      mag_red_r <= SQ_W'(RED_W'(mag_acc_r >>> reduce));
    end
  end

  // SQUARES
  logic [POW_W-1:0] sum_re_sq_r;
  logic [POW_W-1:0] sum_im_sq_r;
  logic [POW_W-1:0] dif_re_sq_r;
  logic [POW_W-1:0] dif_im_sq_r;
  logic [POW_W-1:0] mag_sq_r;

  always_ff @(posedge i_clk) begin
    sum_re_sq_r <= POW_W'(square(sum_re_r));
    sum_im_sq_r <= POW_W'(square(sum_im_r));
    dif_re_sq_r <= POW_W'(square(dif_re_r));
    dif_im_sq_r <= POW_W'(square(dif_im_r));
    mag_sq_r    <= POW_W'(square(mag_red_r));
  end

  // SUMS
  logic signed [CMP_W-1:0] sum_power_r;
  logic signed [CMP_W-1:0] dif_power_r;
  logic signed [CMP_W-1:0] mag_scaled_r;

  always_ff @(posedge i_clk) begin
    sum_power_r  <= CMP_W'(sum_re_sq_r) + CMP_W'(sum_im_sq_r);
    dif_power_r  <= CMP_W'(dif_re_sq_r) + CMP_W'(dif_im_sq_r);
    mag_scaled_r <= CMP_W'(mag_sq_r) >>> reduce;
  end

  // LEVELS
  // The phase test uses 256 * Re{U conj(L)} / ((|U|^2 + |L|^2) / 2), the cosine of the strobe's
  // phase against the line. The strength test compares N * (|U|^2 + |L|^2) / 2 with the square of
  // the summed abs(r), which stays near 1.55 on noise whatever the window and grows with N on a
  // signal. Both tests are made on twice the line power. Only the phase threshold of the current
  // level is formed, which is safe because a window ends at least four clocks after the one before.
  // A window of zeros passes the phase test, so the set level is a strict bound and the hold level
  // an inclusive one. Such a window then never sets lock and counts as weak.
  logic signed [CMP_W-1:0] cross_r;  // 4 Re{U conj(L)}
  logic signed [CMP_W-1:0] power_r;  // |U|^2 + |L|^2
  logic signed [CMP_W-1:0] strong_level_r;
  logic signed [CMP_W-1:0] weak_level_r;
  logic signed [CMP_W-1:0] cross_d_r;
  logic signed [CMP_W-1:0] level_r;
  logic strong_r;
  logic weak_r;
  logic [7:0] threshold;

  assign threshold = o_lock ? i_cfg.off : i_cfg.on;

  always_ff @(posedge i_clk) begin
    cross_r        <= sum_power_r - dif_power_r;
    power_r        <= sum_power_r + dif_power_r;
    strong_level_r <= mag_scaled_r * CMP_W'(4 * STRENGTH_ON);
    weak_level_r   <= mag_scaled_r * CMP_W'(4 * STRENGTH_HOLD);
  end

  always_ff @(posedge i_clk) begin
    cross_d_r <= cross_r;
    level_r   <= power_r * $signed({1'b0, threshold});
    strong_r  <= power_r > strong_level_r;
    weak_r    <= power_r <= weak_level_r;
  end

  // DECISION
  // Lock is set by a window that passes both tests. It falls on a window that fails the phase
  // test or on the second window in a row at or below the hold strength. One weak window is let
  // through because a dropout inside it fails the strength test while the lines keep their phase.
  // A hold drops the memory of the last window.
  // A half window has half the line strength of a full one on a signal and the same on noise, so
  // it sets lock on the hold strength.
  logic phase_pass;
  logic weak_last_r;
  logic lock_nxt;

  assign phase_pass = (cross_d_r <<< 8) >= level_r;

  always_comb begin
    lock_nxt = o_lock;
    if (pipe_r[PIPE-1]) begin
      if (o_lock) begin
        lock_nxt = phase_pass && !(weak_r && weak_last_r);
      end else begin
        lock_nxt = phase_pass && (short_r[PIPE-1] ? !weak_r : strong_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || restart) begin
      weak_last_r <= 1'b0;
    end else if (pipe_r[PIPE-1]) begin
      weak_last_r <= weak_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_lock <= 1'b0;
    end else begin
      o_lock <= lock_nxt;
    end
  end

`ifndef SYNTHESIS
  // The threshold of the level that the decision will test is chosen one clock before it.
  a_window_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) done |-> pipe_r[2:0] == '0);

  a_weak_pair_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || rot_hold_r) pipe_r[PIPE-1] &&
                   weak_r && weak_last_r |=> !o_lock);

  a_bits_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) bits_r <= last || restart);
`endif

endmodule
