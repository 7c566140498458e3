// Squares the AGC output, shifts it by half the bit rate and decimates it to 1.2 MS/s.
module bgm_est_front
  import bgm_pkg::*;
  import bgm_est_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic          [      31:0] i_shift,
    input  logic          [       2:0] i_dlog2,
    input  logic                       i_valid,
    input  logic signed   [RING_W-1:0] i_i,
    input  logic signed   [RING_W-1:0] i_q,
    output logic                       o_valid,
    output bgm_est_cplx_t              o_data
);

  localparam int PROD_W = 2 * RING_W;
  localparam int SQ_W = EST_IW;
  localparam int MIX_W = SQ_W + TW_W;
  localparam int CNT_W = $clog2(CIC_RATIO);
  localparam int DUMP_DELAY = 6;  // input cycle to the cycle acc2 holds that input
  localparam int WARM_W = $clog2(WARMUP_DUMPS + 1);

  // CONTROL
  logic [31:0] phase_r;
  logic [CNT_W-1:0] count_r;
  logic [2:0] valid_r;  // square, scale, mix
  logic [DUMP_DELAY-1:0] dump_r;
  logic comb1_r;
  logic [2:0] comb_valid_r;
  logic [WARM_W-1:0] warm_r;
  logic [WARM_W-1:0] warm_nxt;
  logic dump_in;

  assign dump_in = (count_r == CNT_W'(CIC_RATIO - 1));

  always_comb begin
    warm_nxt = warm_r;
    if (dump_r[DUMP_DELAY-1] && (warm_r != WARM_W'(WARMUP_DUMPS))) begin
      warm_nxt = warm_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_r      <= '0;
      count_r      <= '0;
      valid_r      <= '0;
      dump_r       <= '0;
      comb1_r      <= 1'b0;
      comb_valid_r <= '0;
      warm_r       <= '0;
    end else begin
      phase_r <= phase_r + i_shift;
      count_r <= dump_in ? '0 : count_r + 1'b1;
      valid_r <= {valid_r[1:0], i_valid};
      dump_r <= {dump_r[DUMP_DELAY-2:0], dump_in};
      comb1_r <= dump_r[DUMP_DELAY-1];
      comb_valid_r <= {
        comb_valid_r[1:0], dump_r[DUMP_DELAY-1] && (warm_r == WARM_W'(WARMUP_DUMPS))
      };
      warm_r <= warm_nxt;
    end
  end

  // SQUARE
  logic signed [PROD_W-1:0] ii_r;
  logic signed [PROD_W-1:0] qq_r;
  logic signed [PROD_W-1:0] iq_r;
  logic signed [  PROD_W:0] sq_re_full;
  logic signed [  SQ_W-1:0] sq_re_r;
  logic signed [  SQ_W-1:0] sq_im_r;

  always_ff @(posedge i_clk) begin
    ii_r <= i_i * i_i;
    qq_r <= i_q * i_q;
    iq_r <= i_i * i_q;
  end

  assign sq_re_full = (PROD_W + 1)'(ii_r) - (PROD_W + 1)'(qq_r);

  // The I*Q term is doubled, so it drops one bit less than the real part.
  always_ff @(posedge i_clk) begin
    sq_re_r <= SQ_W'(sq_re_full >>> SQ_SHIFT);
    sq_im_r <= SQ_W'(iq_r >>> (SQ_SHIFT - 1));
  end

  // SHIFT NCO
  // Only the top bits of the phase address the table, so synthesis keeps a 65-entry slice of it.
  logic signed [TW_W-1:0] cos_w;
  logic signed [TW_W-1:0] sin_w;

  bgm_twiddle_rom u_rom (
      .i_clk  (i_clk),
      .i_angle({phase_r[31-:NCO_ANGLE_W], (TW_ANGLE_W - NCO_ANGLE_W)'(0)}),
      .o_cos  (cos_w),
      .o_sin  (sin_w)
  );

  // MIX
  logic signed [MIX_W-1:0] re_cos_r;
  logic signed [MIX_W-1:0] im_sin_r;
  logic signed [MIX_W-1:0] im_cos_r;
  logic signed [MIX_W-1:0] re_sin_r;
  logic signed [  MIX_W:0] mix_re;
  logic signed [  MIX_W:0] mix_im;
  logic signed [CIC_W-1:0] mix_re_r;
  logic signed [CIC_W-1:0] mix_im_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= sq_re_r * cos_w;
    im_sin_r <= sq_im_r * sin_w;
    im_cos_r <= sq_im_r * cos_w;
    re_sin_r <= sq_re_r * sin_w;
  end

  assign mix_re = (MIX_W + 1)'(re_cos_r) + (MIX_W + 1)'(im_sin_r);
  assign mix_im = (MIX_W + 1)'(im_cos_r) - (MIX_W + 1)'(re_sin_r);

  // Samples between valids enter the integrators as zeros, so the CIC runs on the clock grid.
  always_ff @(posedge i_clk) begin
    mix_re_r <= valid_r[2] ? CIC_W'(mix_re >>> TW_FRAC) : '0;
    mix_im_r <= valid_r[2] ? CIC_W'(mix_im >>> TW_FRAC) : '0;
  end

  // INTEGRATORS
  // They are never cleared. The two comb differences cancel any start value, and the
  // warm-up dumps that carry it are dropped.
  logic signed [CIC_W-1:0] acc1_re_r;
  logic signed [CIC_W-1:0] acc1_im_r;
  logic signed [CIC_W-1:0] acc2_re_r;
  logic signed [CIC_W-1:0] acc2_im_r;

  always_ff @(posedge i_clk) begin
    acc1_re_r <= acc1_re_r + mix_re_r;
    acc1_im_r <= acc1_im_r + mix_im_r;
    acc2_re_r <= acc2_re_r + acc1_re_r;
    acc2_im_r <= acc2_im_r + acc1_im_r;
  end

  // COMBS
  logic signed [CIC_W-1:0] z1_re_r;
  logic signed [CIC_W-1:0] z1_im_r;
  logic signed [CIC_W-1:0] c1_re_r;
  logic signed [CIC_W-1:0] c1_im_r;
  logic signed [CIC_W-1:0] z2_re_r;
  logic signed [CIC_W-1:0] z2_im_r;
  logic signed [CIC_W-1:0] c2_re_r;
  logic signed [CIC_W-1:0] c2_im_r;

  always_ff @(posedge i_clk) begin
    if (dump_r[DUMP_DELAY-1]) begin
      z1_re_r <= acc2_re_r;
      z1_im_r <= acc2_im_r;
      c1_re_r <= acc2_re_r - z1_re_r;
      c1_im_r <= acc2_im_r - z1_im_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comb1_r) begin
      z2_re_r <= c1_re_r;
      z2_im_r <= c1_im_r;
      c2_re_r <= c1_re_r - z2_re_r;
      c2_im_r <= c1_im_r - z2_im_r;
    end
  end

  // NORMALIZE
  function automatic logic signed [EST_IW-1:0] normalize(input logic signed [CIC_W-1:0] value,
                                                         input logic [2:0] dlog2);
    logic signed [CIC_W-1:0] shifted;
    shifted = value >>> (CIC_NORM - int'(dlog2));
    if (shifted > CIC_W'((1 << (EST_IW - 1)) - 1)) begin
      normalize = EST_IW'((1 << (EST_IW - 1)) - 1);
    end else if (shifted < -CIC_W'(1 << (EST_IW - 1))) begin
      normalize = EST_IW'(-(1 << (EST_IW - 1)));
    end else begin
      normalize = EST_IW'(shifted);
    end
  endfunction

  bgm_est_cplx_t data_r;

  always_ff @(posedge i_clk) begin
    if (comb_valid_r[1]) begin
      data_r.re <= normalize(c2_re_r, i_dlog2);
      data_r.im <= normalize(c2_im_r, i_dlog2);
    end
  end

  assign o_valid = comb_valid_r[2];
  assign o_data  = data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dump_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_valid |=> !o_valid [* (CIC_RATIO - 1)]);
`endif

endmodule
