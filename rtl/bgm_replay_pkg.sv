// Ring word format and index arithmetic of the replay ring.
package bgm_replay_pkg;

  import bgm_pkg::*;

  localparam int SAMPLES_PER_WORD = 4;
  localparam int WORD_INDEX_W = INDEX_W - 2;  // absolute RAM word index
  localparam int QUEUE_DEPTH = 4;  // fetched RAM words
  localparam int QCOUNT_W = 3;
  // The delivery pass places its first strobe up to 38.5 samples past its target, so a rewind
  // starts this far ahead of the first undelivered sample to rebuild the bit that straddles it.
  localparam int REPLAY_LEAD = 40;

  // One stored sample
  typedef struct packed {
    logic ovr;
    logic epoch;
    logic signed [RING_W-1:0] q;
    logic signed [RING_W-1:0] i;
  } bgm_ring_slot_t;

  typedef bgm_ring_slot_t [SAMPLES_PER_WORD-1:0] bgm_ring_word_t;

  localparam int WORD_W = $bits(bgm_ring_word_t);

  // Writer pointers seen by the reader and the rewind control
  typedef struct packed {
    logic [INDEX_W-1:0]      wr_index;
    logic [WORD_INDEX_W-1:0] commit;     // next word to be written
    logic [WORD_INDEX_W-1:0] lap;        // oldest word, destroyed by the next write once filled
    logic [WORD_INDEX_W-1:0] restart;    // reader restart word after an overrun
    logic [WORD_INDEX_W-1:0] floor;      // oldest word plus the margin
    logic                    filled;
    logic                    near_full;  // the floor has passed word zero
    logic                    wpend;      // word commit is written this clock
  } bgm_ring_writer_t;

  typedef enum logic [2:0] {
    RW_IDLE   = 3'd0,
    RW_MERGE  = 3'd1,  // target from mark and first undelivered sample
    RW_CLAMP  = 3'd2,  // clamp to the ring and jump
    RW_SIZE   = 3'd3,  // settle length from the clamped target
    RW_SETTLE = 3'd4   // settle pass
  } bgm_rewind_state_e;

  // Largest distance from the reader to the writer
  function automatic int level_limit(input int depth);
    return depth + (QUEUE_DEPTH + 2) * SAMPLES_PER_WORD;
  endfunction

  // Indices are compared modulo 2^INDEX_W, so a wrap of the counters is harmless while every
  // distance in play stays below 2^(INDEX_W-1).
  function automatic logic index_before(input logic [INDEX_W-1:0] a, input logic [INDEX_W-1:0] b);
    logic [INDEX_W-1:0] diff;
    diff = a - b;
    return diff[INDEX_W-1];
  endfunction

  function automatic logic word_before(input logic [WORD_INDEX_W-1:0] a,
                                       input logic [WORD_INDEX_W-1:0] b);
    logic [WORD_INDEX_W-1:0] diff;
    diff = a - b;
    return diff[WORD_INDEX_W-1];
  endfunction

  function automatic logic [INDEX_W-1:0] index_later(input logic [INDEX_W-1:0] a,
                                                     input logic [INDEX_W-1:0] b);
    return index_before(a, b) ? b : a;
  endfunction

  function automatic bgm_ring_slot_t to_slot(input bgm_ring_smp_t smp);
    bgm_ring_slot_t slot;
    slot.i = smp.i;
    slot.q = smp.q;
    slot.epoch = smp.flags.epoch;
    slot.ovr = smp.flags.ovr;
    return slot;
  endfunction

endpackage
