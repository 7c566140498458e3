// Shared types, widths, states and register map of the demodulator.
package bgm_pkg;

  // Offsets and field positions serve software, the register header check and the testbench, so not
  // every constant is read by the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // DATAPATH WIDTHS
  localparam int IN_W = 12;  // input I and Q
  localparam int FE_W = 16;  // conditioning and decimator output
  localparam int RING_W = 12;  // AGC output, stored in the ring
  localparam int BB_W = 16;  // Farrow, derotator and C0 outputs
  localparam int SOFT_W = 4;  // soft decision
  localparam int INDEX_W = 40;  // absolute ring sample index
  localparam int RING_DEPTH = 65536;
  localparam int LEVEL_W = 17;  // ring fill level, 0 to RING_DEPTH

  // LOOP AND TIMING CONSTANTS
  localparam int LOOP_DELAY = 32;  // K: carrier correction from sample n lands on sample n+K
  // The timing loop closes through the NCO, the C0 filter and the detector, which take more than
  // 32 clocks at one sample per clock, so its fixed delay is longer.
  localparam int TIM_LOOP_DELAY = 64;
  localparam int LEAD_W = 3;  // delivery head start, 0 to 3 outputs plus 4 after a move by a bit
  localparam int FLAG_LAG = 256;  // bits by which a late flag may trail the bit it marks
  localparam int C0_TAPS = 21;  // C0 filter length at 4 samples per bit
  localparam int C0_COEFS = 11;  // programmable taps of the symmetric filter, centre last
  localparam int PHASE_W = 32;  // NCO phase, one turn = 2^32
  localparam int FREQ_FRAC_W = 24;  // fractional bits below the 32-bit frequency word
  localparam int FREQ_EXT_W = PHASE_W + FREQ_FRAC_W;
  localparam int RAMP_FRAC_W = 8;  // fractional bits below the 32-bit ramp word
  localparam int RAMP_EXT_W = 32 + RAMP_FRAC_W;
  localparam int GAIN_MANT_W = 8;
  localparam int GAIN_SHIFT_W = 5;
  localparam int OUT_FIFO_DEPTH = 256;  // output beats
  localparam int OUT_CREDIT_BEATS = 48;  // free beats needed before the ring may be read
  localparam int MIN_PAYLOAD_BITS = 256;  // FRAME_LEN - MARKER_LEN lower limit

  // BUS WIDTHS
  localparam int APB_AW = 12;
  localparam int APB_DW = 32;
  localparam int AXIS_DW = 32;
  localparam int AXIS_UW = 16;
  localparam int BITS_PER_BEAT = AXIS_DW / SOFT_W;

  // SAMPLE AND BIT FLAGS
  typedef struct packed {
    logic present;  // signal present at this sample, backdated by the presence latency
    logic excursion;  // carrier phase excursion near this bit
    logic parity;  // detector arm parity changed near this bit
    logic lowq;  // detector low quality
    logic arm;  // strobe sample carries an I-arm bit, set by the carrier unit
    logic strobe;  // on-time bit instant, set by the Farrow
    logic rewind;  // first sample after a ring reader jump
    logic settle;  // settle pass of a rewind, loop integrators frozen
    logic notrack;  // not in TRACK, or a lock detector low, when the ring read this sample
    logic dlv;  // bits from this sample may be delivered
    logic epoch;  // first sample of a configuration epoch
    logic gap;  // ring overrun dropped samples before this one
    logic ovr;  // overrange, clip or saturation within the filter span
  } bgm_flags_t;

  localparam int FLAGS_W = $bits(bgm_flags_t);

  typedef logic [LEAD_W-1:0] bgm_lead_t;

  // STREAM TYPES
  typedef struct packed {
    logic signed [FE_W-1:0] i;
    logic signed [FE_W-1:0] q;
    bgm_flags_t flags;
  } bgm_fe_smp_t;

  typedef struct packed {
    logic signed [RING_W-1:0] i;
    logic signed [RING_W-1:0] q;
    bgm_flags_t flags;
  } bgm_ring_smp_t;

  typedef struct packed {
    logic signed [BB_W-1:0] i;
    logic signed [BB_W-1:0] q;
    bgm_flags_t flags;
  } bgm_bb_smp_t;

  typedef struct packed {
    logic signed [SOFT_W-1:0] soft_value;  // negative means data bit 1
    bgm_flags_t flags;
  } bgm_bit_t;

  // FRAME STATUS (TUSER of a last beat)
  localparam int USER_ABORT = 0;
  localparam int USER_SLIP = 1;
  localparam int USER_MISSED = 2;
  localparam int USER_OVR = 3;
  localparam int USER_GAP = 4;
  localparam int USER_LOWQ = 5;
  localparam int USER_PARITY = 6;
  localparam int USER_EXCURSION = 7;
  localparam int USER_NOTRACK = 8;
  localparam int USER_ROT_LSB = 9;  // two bits, marker form 0 to 3
  localparam int USER_RAW = 11;
  localparam int USER_SKIP = 12;  // a search before this frame passed over more than a frame
  localparam int USER_FAULT_W = 9;  // bits 8:0
  localparam logic [AXIS_UW-1:0] USER_FLAGGED =  // bits 8:0 and SKIP flag a frame
      (AXIS_UW'(1) << USER_SKIP) | ((AXIS_UW'(1) << USER_FAULT_W) - AXIS_UW'(1));

  typedef struct packed {
    logic [AXIS_DW-1:0] data;
    logic last;
    logic [AXIS_UW-1:0] user;
  } bgm_beat_t;

  // LOOP CORRECTION FROM CARRIER TO NCO, ONE PER SAMPLE
  typedef struct packed {
    logic signed [PHASE_W-1:0] phase;  // proportional phase step, 2^-32 turn
    logic signed [47:0] dfreq;  // frequency increment, 2^-24 frequency LSB
    logic signed [39:0] dramp;  // ramp increment, 2^-8 ramp LSB
    logic coast;  // from a sample without signal in HOLD
  } bgm_car_corr_t;

  // CONTROLLER STATES
  typedef enum logic [2:0] {
    ST_IDLE      = 3'd0,
    ST_PRESENCE  = 3'd1,
    ST_ESTIMATE  = 3'd2,
    ST_PULLIN    = 3'd3,
    ST_VERIFY    = 3'd4,
    ST_TRACK     = 3'd5,
    ST_HOLD      = 3'd6,
    ST_REACQUIRE = 3'd7
  } bgm_state_e;

  // Controller state with the state it takes next, for the parts of the controller
  typedef struct packed {
    bgm_state_e state;
    bgm_state_e state_nxt;
    logic       change;     // state_nxt differs from state
  } bgm_acq_step_t;

  // CONFIGURATION TYPES
  typedef struct packed {
    logic [GAIN_MANT_W-1:0] mant;
    logic [GAIN_SHIFT_W-1:0] shift;
  } bgm_gain_t;

  typedef struct packed {
    logic [7:0] on;
    logic [7:0] off;
    logic [3:0] window;
  } bgm_lock_cfg_t;

  // Writer-side fields, applied at the commit instant
  typedef struct packed {
    logic [2:0] dlog2;
    logic replay_en;
    logic [3:0] dc_shift;
    logic dc_bypass;
    logic [15:0] burst_count;
    logic [15:0] burst_window;
    logic [11:0] agc_target;
    logic [3:0] agc_attack;
    logic [3:0] agc_decay;
    logic agc_hold;
    logic [7:0] pres_thresh;
    logic [7:0] pres_hyst;
    logic [3:0] pres_window;
    logic [3:0] pres_floor;
    logic [1:0] est_size;
    logic [15:0] est_lead;
    logic [31:0] est_shift;
    logic signed [12:0] est_bin_lo;
    logic signed [12:0] est_bin_hi;
    logic [15:0] est_thresh;
  } bgm_wcfg_t;

  // Reader-side fields, loaded by each unit as the epoch sample passes
  typedef struct packed {
    logic [31:0] farrow_ratio;
    logic [31:0] nco_scale;
    logic [31:0] rate_ratio;
    logic rate_change;
    bgm_gain_t car_kp_pull;
    bgm_gain_t car_ki_pull;
    bgm_gain_t car_kp_track;
    bgm_gain_t car_ki_track;
    bgm_gain_t car_k3;
    logic car_ramp_en;
    bgm_gain_t tim_kp_pull;
    bgm_gain_t tim_ki_pull;
    bgm_gain_t tim_kp_track;
    bgm_gain_t tim_ki_track;
    bgm_lock_cfg_t car_lock;
    bgm_lock_cfg_t tim_lock;
    logic [15:0] exc_thresh;
    logic [3:0] exc_shift;
    logic [C0_COEFS-1:0][15:0] c0_taps;
    logic [15:0] wiener_w0;
    logic [15:0] wiener_w1;
    logic [15:0] wiener_w2;
    logic [7:0] q_thresh;
    logic [3:0] ebn0_shift;
    logic soft_fixed;
    logic [7:0] qual_floor;
    logic [7:0] qual_hyst;
    logic [3:0] qual_window;
  } bgm_rcfg_t;

  // Frame-level fields, switched at a frame boundary after the epoch bit
  typedef struct packed {
    logic [63:0] marker;
    logic [6:0] marker_len;
    logic [15:0] frame_len;
    logic [5:0] tolerance;
    logic [3:0] check_count;
    logic [3:0] flywheel;
    logic raw_mode;
  } bgm_fcfg_t;

  // Controller fields, not shadowed
  typedef struct packed {
    logic [15:0] tick_div;
    logic [15:0] to_presence;
    logic [15:0] to_estimate;
    logic [15:0] to_pullin;
    logic [15:0] to_verify;
    logic [15:0] to_hold;
    logic [15:0] to_reacq;
    logic [15:0] verify_window;
    logic [31:0] false_lock_thresh;
    logic [15:0] settle_len;
    logic [31:0] est_period;
    logic est_periodic;
    logic ramp_preload;
  } bgm_acfg_t;

  // EVENTS, ONE-CYCLE PULSES INTO THE REGISTER FILE
  typedef struct packed {
    logic frame_skip;
    logic est_done;
    logic frame_loss;
    logic frame_lock;
    logic lock;
    logic ovr_burst;
    logic timeout;
    logic est_fail;
    logic false_lock;
    logic head_lost;
    logic overflow;
    logic frame_flagged;
    logic frame_good;
    logic lock_loss;
    logic slip;
  } bgm_events_t;

  // READBACKS INTO THE REGISTER FILE
  typedef struct packed {
    bgm_state_e state;
    logic presence;
    logic car_lock;
    logic tim_lock;
    logic frame_lock;
    logic [1:0] rotation;
    logic rewind_busy;
    logic burst;
    logic [31:0] freq;
    logic [FREQ_FRAC_W-1:0] freq_frac;
    logic [31:0] ramp;
    logic [31:0] tim_rate;
    logic [15:0] agc_gain;
    logic [15:0] ebn0;
    logic [31:0] est_freq;
    logic [31:0] est_peak;
    logic [31:0] est_mean;
    logic [31:0] doppler_rate;
    logic [LEVEL_W-1:0] ring_level;
  } bgm_status_t;

  // REGISTER OFFSETS
  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 12'h010;

  localparam logic [APB_AW-1:0] REG_FREQ = 12'h020;
  localparam logic [APB_AW-1:0] REG_FREQ_FRAC = 12'h024;
  localparam logic [APB_AW-1:0] REG_RAMP = 12'h028;
  localparam logic [APB_AW-1:0] REG_TIM_RATE = 12'h02C;
  localparam logic [APB_AW-1:0] REG_AGC_GAIN = 12'h030;
  localparam logic [APB_AW-1:0] REG_EBN0 = 12'h034;
  localparam logic [APB_AW-1:0] REG_EST_FREQ = 12'h038;
  localparam logic [APB_AW-1:0] REG_EST_PEAK = 12'h03C;
  localparam logic [APB_AW-1:0] REG_EST_MEAN = 12'h040;
  localparam logic [APB_AW-1:0] REG_DOPPLER_RATE = 12'h044;
  localparam logic [APB_AW-1:0] REG_RING_LEVEL = 12'h048;

  localparam logic [APB_AW-1:0] REG_CNT_SLIP = 12'h080;
  localparam logic [APB_AW-1:0] REG_CNT_LOCK_LOSS = 12'h084;
  localparam logic [APB_AW-1:0] REG_CNT_FRAME_GOOD = 12'h088;
  localparam logic [APB_AW-1:0] REG_CNT_FRAME_FLAGGED = 12'h08C;
  localparam logic [APB_AW-1:0] REG_CNT_OVERFLOW = 12'h090;
  localparam logic [APB_AW-1:0] REG_CNT_HEAD_LOST = 12'h094;
  localparam logic [APB_AW-1:0] REG_CNT_FALSE_LOCK = 12'h098;
  localparam logic [APB_AW-1:0] REG_CNT_EST_FAIL = 12'h09C;
  localparam logic [APB_AW-1:0] REG_CNT_TIMEOUT = 12'h0A0;
  localparam logic [APB_AW-1:0] REG_CNT_OVR_BURST = 12'h0A4;
  localparam logic [APB_AW-1:0] REG_CNT_FRAME_SKIP = 12'h0A8;
  localparam int NUM_COUNTERS = 11;

  localparam logic [APB_AW-1:0] REG_DECIM = 12'h100;
  localparam logic [APB_AW-1:0] REG_DC_CFG = 12'h104;
  localparam logic [APB_AW-1:0] REG_BURST_CFG = 12'h108;
  localparam logic [APB_AW-1:0] REG_AGC_TARGET = 12'h10C;
  localparam logic [APB_AW-1:0] REG_AGC_RATE = 12'h110;
  localparam logic [APB_AW-1:0] REG_PRES_CFG = 12'h114;
  localparam logic [APB_AW-1:0] REG_EST_CFG = 12'h118;
  localparam logic [APB_AW-1:0] REG_EST_SHIFT = 12'h11C;
  localparam logic [APB_AW-1:0] REG_EST_BINS = 12'h120;
  localparam logic [APB_AW-1:0] REG_EST_THRESH = 12'h124;

  localparam logic [APB_AW-1:0] REG_FARROW_RATIO = 12'h140;
  localparam logic [APB_AW-1:0] REG_NCO_SCALE = 12'h144;
  localparam logic [APB_AW-1:0] REG_RATE_RATIO = 12'h148;
  localparam logic [APB_AW-1:0] REG_CAR_GAIN_PULL = 12'h14C;
  localparam logic [APB_AW-1:0] REG_CAR_GAIN_TRACK = 12'h150;
  localparam logic [APB_AW-1:0] REG_CAR_GAIN_RAMP = 12'h154;
  localparam logic [APB_AW-1:0] REG_TIM_GAIN_PULL = 12'h158;
  localparam logic [APB_AW-1:0] REG_TIM_GAIN_TRACK = 12'h15C;
  localparam logic [APB_AW-1:0] REG_CAR_LOCK_CFG = 12'h160;
  localparam logic [APB_AW-1:0] REG_TIM_LOCK_CFG = 12'h164;
  localparam logic [APB_AW-1:0] REG_EXCURSION_CFG = 12'h168;
  localparam logic [APB_AW-1:0] REG_C0_ADDR = 12'h16C;
  localparam logic [APB_AW-1:0] REG_C0_DATA = 12'h170;
  localparam logic [APB_AW-1:0] REG_WIENER_W0 = 12'h178;
  localparam logic [APB_AW-1:0] REG_WIENER_W1 = 12'h17C;
  localparam logic [APB_AW-1:0] REG_WIENER_W2 = 12'h180;
  localparam logic [APB_AW-1:0] REG_DET_CFG = 12'h184;
  localparam logic [APB_AW-1:0] REG_QUAL_CFG = 12'h188;

  localparam logic [APB_AW-1:0] REG_MARKER_LO = 12'h1A0;
  localparam logic [APB_AW-1:0] REG_MARKER_HI = 12'h1A4;
  localparam logic [APB_AW-1:0] REG_FRAME_CFG = 12'h1A8;
  localparam logic [APB_AW-1:0] REG_FS_THRESH = 12'h1AC;
  localparam logic [APB_AW-1:0] REG_OUT_CFG = 12'h1B0;

  localparam logic [APB_AW-1:0] REG_TICK_DIV = 12'h1C0;
  localparam logic [APB_AW-1:0] REG_TO_PRESENCE = 12'h1C4;
  localparam logic [APB_AW-1:0] REG_TO_ESTIMATE = 12'h1C8;
  localparam logic [APB_AW-1:0] REG_TO_PULLIN = 12'h1CC;
  localparam logic [APB_AW-1:0] REG_TO_VERIFY = 12'h1D0;
  localparam logic [APB_AW-1:0] REG_TO_HOLD = 12'h1D4;
  localparam logic [APB_AW-1:0] REG_TO_REACQ = 12'h1D8;
  localparam logic [APB_AW-1:0] REG_VERIFY_WINDOW = 12'h1DC;
  localparam logic [APB_AW-1:0] REG_FALSE_LOCK_THRESH = 12'h1E0;
  localparam logic [APB_AW-1:0] REG_SETTLE_LEN = 12'h1E4;
  localparam logic [APB_AW-1:0] REG_EST_PERIOD = 12'h1E8;
  localparam logic [APB_AW-1:0] REG_ACQ_CFG = 12'h1EC;

  // CTRL FIELDS
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOFT_RESET = 1;
  localparam int CTRL_COMMIT = 2;
  localparam int CTRL_EST_REQUEST = 3;
  localparam int CTRL_CLEAR_COUNTERS = 4;

  // STATUS FIELDS
  localparam int STATUS_STATE_LSB = 0;  // three bits
  localparam int STATUS_PRESENCE = 3;
  localparam int STATUS_CAR_LOCK = 4;
  localparam int STATUS_TIM_LOCK = 5;
  localparam int STATUS_FRAME_LOCK = 6;
  localparam int STATUS_BUSY = 7;
  localparam int STATUS_COMMIT_BUSY = 8;
  localparam int STATUS_REWIND = 9;
  localparam int STATUS_ROT_LSB = 10;  // two bits
  localparam int STATUS_BURST = 12;

  // INTERRUPT BITS
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_LOCK_LOSS = 1;
  localparam int IRQ_SLIP = 2;
  localparam int IRQ_OVERFLOW = 3;
  localparam int IRQ_OVR_BURST = 4;
  localparam int IRQ_FRAME_LOCK = 5;
  localparam int IRQ_FRAME_LOSS = 6;
  localparam int IRQ_FALSE_LOCK = 7;
  localparam int IRQ_EST_FAIL = 8;
  localparam int IRQ_TIMEOUT = 9;
  localparam int IRQ_EST_DONE = 10;
  localparam int IRQ_HEAD_LOST = 11;
  localparam int IRQ_COMMIT_DONE = 12;
  localparam int IRQ_CLOSE_DONE = 13;
  localparam int IRQ_FRAME_SKIP = 14;
  localparam int NUM_IRQ = 15;

  localparam logic [31:0] BLOCK_ID = 32'h4247_4D4B;

  /* verilator lint_on UNUSEDPARAM */

endpackage
