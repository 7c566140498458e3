// Register map tables, reset values and field unpacking of the register file.
package bgm_regs_pkg;
  import bgm_pkg::*;

  // PLAIN READ-WRITE WORDS
  // Shadowed configuration, controller settings, IRQ_ENABLE and C0_ADDR are held as one word each.
  // Bits outside a word's mask are never written and read as 0.
  localparam int W_IRQ_ENABLE = 0;
  localparam int W_DECIM = 1;
  localparam int W_DC_CFG = 2;
  localparam int W_BURST_CFG = 3;
  localparam int W_AGC_TARGET = 4;
  localparam int W_AGC_RATE = 5;
  localparam int W_PRES_CFG = 6;
  localparam int W_EST_CFG = 7;
  localparam int W_EST_SHIFT = 8;
  localparam int W_EST_BINS = 9;
  localparam int W_EST_THRESH = 10;
  localparam int W_FARROW_RATIO = 11;
  localparam int W_NCO_SCALE = 12;
  localparam int W_RATE_RATIO = 13;
  localparam int W_CAR_GAIN_PULL = 14;
  localparam int W_CAR_GAIN_TRACK = 15;
  localparam int W_CAR_GAIN_RAMP = 16;
  localparam int W_TIM_GAIN_PULL = 17;
  localparam int W_TIM_GAIN_TRACK = 18;
  localparam int W_CAR_LOCK_CFG = 19;
  localparam int W_TIM_LOCK_CFG = 20;
  localparam int W_EXCURSION_CFG = 21;
  localparam int W_C0_ADDR = 22;
  localparam int W_WIENER_W0 = 23;
  localparam int W_WIENER_W1 = 24;
  localparam int W_WIENER_W2 = 25;
  localparam int W_DET_CFG = 26;
  localparam int W_MARKER_LO = 27;
  localparam int W_MARKER_HI = 28;
  localparam int W_FRAME_CFG = 29;
  localparam int W_FS_THRESH = 30;
  localparam int W_OUT_CFG = 31;
  localparam int W_TICK_DIV = 32;
  localparam int W_TO_PRESENCE = 33;
  localparam int W_TO_ESTIMATE = 34;
  localparam int W_TO_PULLIN = 35;
  localparam int W_TO_VERIFY = 36;
  localparam int W_TO_HOLD = 37;
  localparam int W_TO_REACQ = 38;
  localparam int W_VERIFY_WINDOW = 39;
  localparam int W_FALSE_LOCK_THRESH = 40;
  localparam int W_SETTLE_LEN = 41;
  localparam int W_EST_PERIOD = 42;
  localparam int W_ACQ_CFG = 43;
  localparam int W_QUAL_CFG = 44;
  localparam int NUM_WORDS = 45;

  typedef logic [NUM_WORDS-1:0][31:0] bgm_words_t;
  typedef logic [NUM_WORDS-1:0][APB_AW-1:0] bgm_addrs_t;
  typedef logic [C0_COEFS-1:0][15:0] bgm_taps_t;

  localparam bgm_addrs_t WORD_ADDR = {
    REG_QUAL_CFG,
    REG_ACQ_CFG,
    REG_EST_PERIOD,
    REG_SETTLE_LEN,
    REG_FALSE_LOCK_THRESH,
    REG_VERIFY_WINDOW,
    REG_TO_REACQ,
    REG_TO_HOLD,
    REG_TO_VERIFY,
    REG_TO_PULLIN,
    REG_TO_ESTIMATE,
    REG_TO_PRESENCE,
    REG_TICK_DIV,
    REG_OUT_CFG,
    REG_FS_THRESH,
    REG_FRAME_CFG,
    REG_MARKER_HI,
    REG_MARKER_LO,
    REG_DET_CFG,
    REG_WIENER_W2,
    REG_WIENER_W1,
    REG_WIENER_W0,
    REG_C0_ADDR,
    REG_EXCURSION_CFG,
    REG_TIM_LOCK_CFG,
    REG_CAR_LOCK_CFG,
    REG_TIM_GAIN_TRACK,
    REG_TIM_GAIN_PULL,
    REG_CAR_GAIN_RAMP,
    REG_CAR_GAIN_TRACK,
    REG_CAR_GAIN_PULL,
    REG_RATE_RATIO,
    REG_NCO_SCALE,
    REG_FARROW_RATIO,
    REG_EST_THRESH,
    REG_EST_BINS,
    REG_EST_SHIFT,
    REG_EST_CFG,
    REG_PRES_CFG,
    REG_AGC_RATE,
    REG_AGC_TARGET,
    REG_BURST_CFG,
    REG_DC_CFG,
    REG_DECIM,
    REG_IRQ_ENABLE
  };

  localparam bgm_words_t WORD_MASK = {
    32'h000F_FFFF,  // QUAL_CFG
    32'h0000_0003,  // ACQ_CFG
    32'hFFFF_FFFF,  // EST_PERIOD
    32'h0000_FFFF,  // SETTLE_LEN
    32'hFFFF_FFFF,  // FALSE_LOCK_THRESH
    32'h0000_FFFF,  // VERIFY_WINDOW
    32'h0000_FFFF,  // TO_REACQ
    32'h0000_FFFF,  // TO_HOLD
    32'h0000_FFFF,  // TO_VERIFY
    32'h0000_FFFF,  // TO_PULLIN
    32'h0000_FFFF,  // TO_ESTIMATE
    32'h0000_FFFF,  // TO_PRESENCE
    32'h0000_FFFF,  // TICK_DIV
    32'h0000_0001,  // OUT_CFG
    32'h0000_FF3F,  // FS_THRESH
    32'hFFFF_007F,  // FRAME_CFG
    32'hFFFF_FFFF,  // MARKER_HI
    32'hFFFF_FFFF,  // MARKER_LO
    32'h0001_0FFF,  // DET_CFG
    32'h0000_FFFF,  // WIENER_W2
    32'h0000_FFFF,  // WIENER_W1
    32'h0000_FFFF,  // WIENER_W0
    32'h0000_001F,  // C0_ADDR
    32'h000F_FFFF,  // EXCURSION_CFG
    32'h000F_FFFF,  // TIM_LOCK_CFG
    32'h000F_FFFF,  // CAR_LOCK_CFG
    32'h1FFF_1FFF,  // TIM_GAIN_TRACK
    32'h1FFF_1FFF,  // TIM_GAIN_PULL
    32'h0001_1FFF,  // CAR_GAIN_RAMP
    32'h1FFF_1FFF,  // CAR_GAIN_TRACK
    32'h1FFF_1FFF,  // CAR_GAIN_PULL
    32'hFFFF_FFFF,  // RATE_RATIO
    32'hFFFF_FFFF,  // NCO_SCALE
    32'hFFFF_FFFF,  // FARROW_RATIO
    32'h0000_FFFF,  // EST_THRESH
    32'h1FFF_1FFF,  // EST_BINS
    32'hFFFF_FFFF,  // EST_SHIFT
    32'hFFFF_0003,  // EST_CFG
    32'h0F0F_FFFF,  // PRES_CFG
    32'h0001_0F0F,  // AGC_RATE
    32'h0000_0FFF,  // AGC_TARGET
    32'hFFFF_FFFF,  // BURST_CFG
    32'h0000_010F,  // DC_CFG
    32'h0000_0107,  // DECIM
    32'h0000_7FFF  // IRQ_ENABLE
  };

  // Reset values are set for 10 Mbps at D = 8 (4.5 samples per bit into the Farrow).
  localparam bgm_words_t WORD_RESET = {
    32'h0006_1843,  // QUAL_CFG, floor 67/32, leave at 91/32, 64 bits
    32'h0000_0000,  // ACQ_CFG
    32'h0000_2000,  // EST_PERIOD, 8192 us
    32'h0000_1194,  // SETTLE_LEN, 4500 ring samples
    32'h0020_C49C,  // FALSE_LOCK_THRESH, 20 kHz
    32'h0000_0064,  // VERIFY_WINDOW, 100 us
    32'h0000_01F4,  // TO_REACQ, 500 us
    32'h0000_012C,  // TO_HOLD, 300 us
    32'h0000_01F4,  // TO_VERIFY, 500 us
    32'h0000_03E8,  // TO_PULLIN, 1000 us
    32'h0000_0FA0,  // TO_ESTIMATE, 4000 us
    32'h0000_1388,  // TO_PRESENCE, 5000 us
    32'h0000_0168,  // TICK_DIV, 360
    32'h0000_0000,  // OUT_CFG
    32'h0000_3203,  // FS_THRESH
    32'h22F8_0020,  // FRAME_CFG, 8952 and 32 bits
    32'h0000_0000,  // MARKER_HI
    32'h1ACF_FC1D,  // MARKER_LO
    32'h0000_089A,  // DET_CFG
    32'h0000_FA7F,  // WIENER_W2, -0.0859984
    32'h0000_40BF,  // WIENER_W1, 1.0116342
    32'h0000_FA7F,  // WIENER_W0, -0.0859984
    32'h0000_0000,  // C0_ADDR
    32'h000C_1B00,  // EXCURSION_CFG
    32'h0008_80C0,  // TIM_LOCK_CFG
    32'h0006_1020,  // CAR_LOCK_CFG
    32'h1680_0C80,  // TIM_GAIN_TRACK
    32'h1280_0A80,  // TIM_GAIN_PULL
    32'h0000_0000,  // CAR_GAIN_RAMP
    32'h07D5_16FA,  // CAR_GAIN_TRACK, B_L*T = 0.005 per bit
    32'h07A4_16C9,  // CAR_GAIN_PULL, B_L*T = 0.008 every sample
    32'h4000_0000,  // RATE_RATIO, 1.0
    32'h0003_D70A,  // NCO_SCALE
    32'h4800_0000,  // FARROW_RATIO, 1.125
    32'h0000_0503,  // EST_THRESH, 14.0 dB
    32'h02AB_1D55,  // EST_BINS, -683 to +683
    32'h038E_38E4,  // EST_SHIFT
    32'h0080_0001,  // EST_CFG
    32'h040A_0316,  // PRES_CFG
    32'h0000_0402,  // AGC_RATE
    32'h0000_0200,  // AGC_TARGET
    32'h0100_0040,  // BURST_CFG
    32'h0000_000E,  // DC_CFG
    32'h0000_0103,  // DECIM
    32'h0000_0000  // IRQ_ENABLE
  };

  // Laurent C0 pulse for BT = 0.25 at 4 samples per bit, Q1.15 with a centre tap of 0.5. The
  // filter mirrors taps 0 to 9 onto taps 20 to 11.
  localparam bgm_taps_t C0_RESET = {
    16'h4000,
    16'h3C4E,
    16'h3207,
    16'h23C3,
    16'h1564,
    16'h0A4F,
    16'h03D2,
    16'h0109,
    16'h0031,
    16'h0005,
    16'h0000
  };

  // FIELD UNPACKING
  function automatic bgm_gain_t gain(input logic [12:0] bits);
    return '{mant: bits[7:0], shift: bits[12:8]};
  endfunction

  function automatic bgm_lock_cfg_t lock_cfg(input logic [19:0] bits);
    return '{on: bits[7:0], off: bits[15:8], window: bits[19:16]};
  endfunction

  function automatic bgm_wcfg_t to_wcfg(input bgm_words_t words);
    bgm_wcfg_t cfg;
    cfg.dlog2        = words[W_DECIM][2:0];
    cfg.replay_en    = words[W_DECIM][8];
    cfg.dc_shift     = words[W_DC_CFG][3:0];
    cfg.dc_bypass    = words[W_DC_CFG][8];
    cfg.burst_count  = words[W_BURST_CFG][15:0];
    cfg.burst_window = words[W_BURST_CFG][31:16];
    cfg.agc_target   = words[W_AGC_TARGET][11:0];
    cfg.agc_attack   = words[W_AGC_RATE][3:0];
    cfg.agc_decay    = words[W_AGC_RATE][11:8];
    cfg.agc_hold     = words[W_AGC_RATE][16];
    cfg.pres_thresh  = words[W_PRES_CFG][7:0];
    cfg.pres_hyst    = words[W_PRES_CFG][15:8];
    cfg.pres_window  = words[W_PRES_CFG][19:16];
    cfg.pres_floor   = words[W_PRES_CFG][27:24];
    cfg.est_size     = words[W_EST_CFG][1:0];
    cfg.est_lead     = words[W_EST_CFG][31:16];
    cfg.est_shift    = words[W_EST_SHIFT];
    cfg.est_bin_lo   = words[W_EST_BINS][12:0];
    cfg.est_bin_hi   = words[W_EST_BINS][28:16];
    cfg.est_thresh   = words[W_EST_THRESH][15:0];
    return cfg;
  endfunction

  function automatic bgm_rcfg_t to_rcfg(input bgm_words_t words, input bgm_taps_t taps,
                                        input logic rate_change);
    bgm_rcfg_t cfg;
    cfg.farrow_ratio = words[W_FARROW_RATIO];
    cfg.nco_scale    = words[W_NCO_SCALE];
    cfg.rate_ratio   = words[W_RATE_RATIO];
    cfg.rate_change  = rate_change;
    cfg.car_kp_pull  = gain(words[W_CAR_GAIN_PULL][12:0]);
    cfg.car_ki_pull  = gain(words[W_CAR_GAIN_PULL][28:16]);
    cfg.car_kp_track = gain(words[W_CAR_GAIN_TRACK][12:0]);
    cfg.car_ki_track = gain(words[W_CAR_GAIN_TRACK][28:16]);
    cfg.car_k3       = gain(words[W_CAR_GAIN_RAMP][12:0]);
    cfg.car_ramp_en  = words[W_CAR_GAIN_RAMP][16];
    cfg.tim_kp_pull  = gain(words[W_TIM_GAIN_PULL][12:0]);
    cfg.tim_ki_pull  = gain(words[W_TIM_GAIN_PULL][28:16]);
    cfg.tim_kp_track = gain(words[W_TIM_GAIN_TRACK][12:0]);
    cfg.tim_ki_track = gain(words[W_TIM_GAIN_TRACK][28:16]);
    cfg.car_lock     = lock_cfg(words[W_CAR_LOCK_CFG][19:0]);
    cfg.tim_lock     = lock_cfg(words[W_TIM_LOCK_CFG][19:0]);
    cfg.exc_thresh   = words[W_EXCURSION_CFG][15:0];
    cfg.exc_shift    = words[W_EXCURSION_CFG][19:16];
    cfg.c0_taps      = taps;
    cfg.wiener_w0    = words[W_WIENER_W0][15:0];
    cfg.wiener_w1    = words[W_WIENER_W1][15:0];
    cfg.wiener_w2    = words[W_WIENER_W2][15:0];
    cfg.q_thresh     = words[W_DET_CFG][7:0];
    cfg.ebn0_shift   = words[W_DET_CFG][11:8];
    cfg.soft_fixed   = words[W_DET_CFG][16];
    cfg.qual_floor   = words[W_QUAL_CFG][7:0];
    cfg.qual_hyst    = words[W_QUAL_CFG][15:8];
    cfg.qual_window  = words[W_QUAL_CFG][19:16];
    return cfg;
  endfunction

  function automatic bgm_fcfg_t to_fcfg(input bgm_words_t words);
    bgm_fcfg_t cfg;
    cfg.marker      = {words[W_MARKER_HI], words[W_MARKER_LO]};
    cfg.marker_len  = words[W_FRAME_CFG][6:0];
    cfg.frame_len   = words[W_FRAME_CFG][31:16];
    cfg.tolerance   = words[W_FS_THRESH][5:0];
    cfg.check_count = words[W_FS_THRESH][11:8];
    cfg.flywheel    = words[W_FS_THRESH][15:12];
    cfg.raw_mode    = words[W_OUT_CFG][0];
    return cfg;
  endfunction

  function automatic bgm_acfg_t to_acfg(input bgm_words_t words);
    bgm_acfg_t cfg;
    cfg.tick_div          = words[W_TICK_DIV][15:0];
    cfg.to_presence       = words[W_TO_PRESENCE][15:0];
    cfg.to_estimate       = words[W_TO_ESTIMATE][15:0];
    cfg.to_pullin         = words[W_TO_PULLIN][15:0];
    cfg.to_verify         = words[W_TO_VERIFY][15:0];
    cfg.to_hold           = words[W_TO_HOLD][15:0];
    cfg.to_reacq          = words[W_TO_REACQ][15:0];
    cfg.verify_window     = words[W_VERIFY_WINDOW][15:0];
    cfg.false_lock_thresh = words[W_FALSE_LOCK_THRESH];
    cfg.settle_len        = words[W_SETTLE_LEN][15:0];
    cfg.est_period        = words[W_EST_PERIOD];
    cfg.est_periodic      = words[W_ACQ_CFG][0];
    cfg.ramp_preload      = words[W_ACQ_CFG][1];
    return cfg;
  endfunction

endpackage
