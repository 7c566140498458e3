// Widths and types of the coarse frequency estimator.
package bgm_est_pkg;

  // FRONT
  localparam int EST_IW = 16;  // FFT input, per component
  localparam int SQ_SHIFT = 9;  // square scaled down to 16 bits
  localparam int CIC_W = 33;
  localparam int CIC_RATIO = 300;
  localparam int CIC_NORM = 17;  // output shift at D = 1, less dlog2
  localparam int WARMUP_DUMPS = 2;

  // FFT
  localparam int FFT_LOG2_MAX = 12;
  localparam int FFT_LOG2_MIN = 10;
  localparam int FFT_AW = FFT_LOG2_MAX;
  localparam int FFT_DW = 20;  // data word, per component
  localparam int FFT_UNSCALED = 5;  // passes before halving starts
  localparam int TW_W = 16;
  localparam int TW_FRAC = 15;
  localparam int TW_ANGLE_W = 12;  // one turn = 4,096
  localparam int NCO_ANGLE_W = 8;  // shift NCO, coarser than the twiddles

  // Butterfly bookkeeping carried along the FFT read pipeline
  typedef struct packed {
    logic valid;
    logic odd;  // second read of the butterfly
    logic src;  // bank read in this pass
    logic last;  // final pass streams out instead of writing back
    logic scale;
    logic [FFT_AW-1:0] addr0;
    logic [FFT_AW-1:0] addr1;
    logic [TW_ANGLE_W-1:0] angle;
  } bgm_fft_meta_t;

  // Results of one butterfly on their way back to RAM
  typedef struct packed {
    logic dst;
    logic last;
    logic [FFT_AW-1:0] addr0;
    logic [FFT_AW-1:0] addr1;
  } bgm_fft_wmeta_t;

  // PEAK SEARCH
  localparam int BIN_W = 13;  // signed bin index
  localparam int MAG_W = 22;
  localparam int SUM_W = 34;
  localparam int MEAN_FRAC = 4;  // fraction bits of o_peak and o_mean
  localparam int INTERP_FRAC = 16;
  localparam int THRESH_W = 16;
  localparam int DROOP_INDEX_W = 6;
  localparam int DROOP_GAIN_W = 9;
  localparam int DROOP_FRAC = 8;
  localparam int DIV_NUM_W = MAG_W + INTERP_FRAC;  // also holds the mean numerator

  typedef struct packed {
    logic signed [EST_IW-1:0] re;
    logic signed [EST_IW-1:0] im;
  } bgm_est_cplx_t;

  typedef struct packed {
    logic signed [FFT_DW-1:0] re;
    logic signed [FFT_DW-1:0] im;
  } bgm_fft_cplx_t;

  // Peak candidate: metric, then what the interpolation needs
  typedef struct packed {
    logic [MAG_W-1:0] metric;
    logic signed [BIN_W-1:0] centre;  // larger bin of the pair
    logic lower;  // the other bin of the pair lies below the centre
    logic [MAG_W-1:0] mag_centre;
    logic [MAG_W-1:0] side_metric;  // half-bin metric between the pair
  } bgm_est_cand_t;

endpackage
