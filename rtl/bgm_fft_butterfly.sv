// Radix-2 decimation-in-time butterfly on two multipliers, taking b then a on consecutive clocks.
module bgm_fft_butterfly
  import bgm_est_pkg::*;
#(
    parameter int META_W = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_first,   // i_data carries b
    input  logic                       i_second,  // i_data carries a
    input  bgm_fft_cplx_t              i_data,
    input  logic signed   [  TW_W-1:0] i_cos,     // held for both beats
    input  logic signed   [  TW_W-1:0] i_sin,
    input  logic                       i_scale,   // with the second beat
    input  logic          [META_W-1:0] i_meta,    // with the second beat
    output logic                       o_valid,
    output bgm_fft_cplx_t              o_a,
    output bgm_fft_cplx_t              o_b,
    output logic          [META_W-1:0] o_meta
);

  localparam int PROD_W = FFT_DW + TW_W;
  localparam int WIDE_W = FFT_DW + 2;
  localparam int DEPTH = 4;  // second beat to outputs

  // CONTROL
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0][META_W-1:0] meta_r;
  logic [DEPTH-2:0] scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_second};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r  <= {meta_r[DEPTH-2:0], i_meta};
    scale_r <= {scale_r[DEPTH-3:0], i_scale};
  end

  // SHARED MULTIPLIERS
  // The first beat forms b.re*cos and b.im*sin, the second b.im*cos and b.re*sin.
  bgm_fft_cplx_t b_r;
  bgm_fft_cplx_t a1_r;
  logic signed [FFT_DW-1:0] cos_operand;
  logic signed [FFT_DW-1:0] sin_operand;
  logic signed [PROD_W-1:0] cos_prod_r;
  logic signed [PROD_W-1:0] sin_prod_r;

  assign cos_operand = i_second ? b_r.im : i_data.re;
  assign sin_operand = i_second ? b_r.re : i_data.im;

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      b_r <= i_data;
    end
    cos_prod_r <= cos_operand * i_cos;
    sin_prod_r <= sin_operand * i_sin;
    a1_r       <= i_data;
  end

  // ROUNDED TWIDDLE RESULT
  localparam logic signed [PROD_W:0] HALF_LSB = (PROD_W + 1)'(1 << (TW_FRAC - 1));

  logic signed [PROD_W:0] t_re_full;
  logic signed [PROD_W:0] t_im_full;
  logic signed [WIDE_W-1:0] t_re_r;
  logic signed [WIDE_W-1:0] t_im_r;
  bgm_fft_cplx_t a2_r;

  assign t_re_full = (PROD_W + 1)'(cos_prod_r) + (PROD_W + 1)'(sin_prod_r) + HALF_LSB;
  assign t_im_full = (PROD_W + 1)'(cos_prod_r) - (PROD_W + 1)'(sin_prod_r) + HALF_LSB;

  always_ff @(posedge i_clk) begin
    if (i_second) begin
      t_re_r <= WIDE_W'(t_re_full >>> TW_FRAC);
    end
    if (valid_r[0]) begin
      t_im_r <= WIDE_W'(t_im_full >>> TW_FRAC);
    end
    a2_r <= a1_r;
  end

  // SUM AND DIFFERENCE
  logic signed [WIDE_W-1:0] sum_re_r;
  logic signed [WIDE_W-1:0] sum_im_r;
  logic signed [WIDE_W-1:0] diff_re_r;
  logic signed [WIDE_W-1:0] diff_im_r;

  always_ff @(posedge i_clk) begin
    sum_re_r  <= WIDE_W'(a2_r.re) + t_re_r;
    sum_im_r  <= WIDE_W'(a2_r.im) + t_im_r;
    diff_re_r <= WIDE_W'(a2_r.re) - t_re_r;
    diff_im_r <= WIDE_W'(a2_r.im) - t_im_r;
  end

  // SCALE
  function automatic logic signed [WIDE_W-1:0] scale(input logic signed [WIDE_W-1:0] value,
                                                     input logic halve);
    scale = halve ? (value + WIDE_W'(1)) >>> 1 : value;
  endfunction

  logic signed [WIDE_W-1:0] out_a_re;
  logic signed [WIDE_W-1:0] out_a_im;
  logic signed [WIDE_W-1:0] out_b_re;
  logic signed [WIDE_W-1:0] out_b_im;
  bgm_fft_cplx_t out_a_r;
  bgm_fft_cplx_t out_b_r;

  assign out_a_re = scale(sum_re_r, scale_r[DEPTH-2]);
  assign out_a_im = scale(sum_im_r, scale_r[DEPTH-2]);
  assign out_b_re = scale(diff_re_r, scale_r[DEPTH-2]);
  assign out_b_im = scale(diff_im_r, scale_r[DEPTH-2]);

  always_ff @(posedge i_clk) begin
    out_a_r.re <= FFT_DW'(out_a_re);
    out_a_r.im <= FFT_DW'(out_a_im);
    out_b_r.re <= FFT_DW'(out_b_re);
    out_b_r.im <= FFT_DW'(out_b_im);
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_a     = out_a_r;
  assign o_b     = out_b_r;
  assign o_meta  = meta_r[DEPTH-1];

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

  function automatic logic fits(input logic signed [WIDE_W-1:0] value);
    fits = (value >= -WIDE_W'(1 << (FFT_DW - 1))) && (value < WIDE_W'(1 << (FFT_DW - 1)));
  endfunction

  a_second_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_first |=> i_second);

  a_one_beat_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(i_first && i_second));

  a_twiddle_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear || since_reset_r < 1)
      i_second |-> $stable(
      i_cos
  ) && $stable(
      i_sin
  ));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) valid_r[DEPTH-2] |-> fits(
      out_a_re
  ) && fits(
      out_a_im
  ) && fits(
      out_b_re
  ) && fits(
      out_b_im
  ));
`endif

endmodule
