// Epoch carry of the replay ring: finds an epoch sample inside the range an overrun drops.
module bgm_replay_epoch
  import bgm_pkg::*;
#(
    parameter int INDEX_WIDTH = INDEX_W,  // reduced only by the formal harness
    parameter int AGE_LIMIT   = 131072    // writes after which an epoch sample is forgotten
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_wr_valid,
    input  logic                   i_wr_epoch,
    input  logic [INDEX_WIDTH-1:0] i_wr_index,
    input  logic                   i_check,
    input  logic [INDEX_WIDTH-1:0] i_check_lo,
    input  logic [INDEX_WIDTH-1:0] i_check_hi,
    output logic                   o_hit
);

  localparam int SLOTS = 2;
  localparam int AGE_W = $clog2(AGE_LIMIT + 1);
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(AGE_LIMIT - 1);

  if (AGE_W > INDEX_WIDTH - 2) begin : g_age_check
    $error("bgm_replay_epoch AGE_LIMIT must stay well below the index range");
  end

  // STATE
  logic [SLOTS-1:0][INDEX_WIDTH-1:0] index_r;
  logic [SLOTS-1:0][INDEX_WIDTH-1:0] index_nxt;
  logic [SLOTS-1:0][AGE_W-1:0] age_r;  // samples written since the epoch sample
  logic [SLOTS-1:0][AGE_W-1:0] age_nxt;
  logic [SLOTS-1:0] valid_r;
  logic [SLOTS-1:0] valid_nxt;
  logic check_r;
  logic check2_r;
  logic [INDEX_WIDTH-1:0] lo_r;
  logic [INDEX_WIDTH-1:0] hi_r;
  logic [SLOTS-1:0][INDEX_WIDTH-1:0] dist_r;
  logic [SLOTS-1:0] dvalid_r;
  logic [INDEX_WIDTH-1:0] span_r;
  logic hit;

  // SLOTS AND AGES
  // An epoch sample is dropped from the compare once it is older than any sample a dropped range
  // can start at. The modulo compare below then never sees an age near the index wrap, which
  // would place a sample of 2^INDEX_WIDTH writes ago back inside the range.
  always_comb begin
    index_nxt = index_r;
    age_nxt   = age_r;
    valid_nxt = valid_r;

    if (i_wr_valid) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (age_r[k] == AGE_LAST) begin
          valid_nxt[k] = 1'b0;
        end else begin
          age_nxt[k] = age_r[k] + AGE_W'(1);
        end
      end
    end

    if (i_wr_valid && i_wr_epoch) begin
      index_nxt = {index_r[0], i_wr_index};
      age_nxt   = {age_nxt[0], AGE_W'(0)};
      valid_nxt = {valid_nxt[0], 1'b1};
    end
  end

  // RANGE TEST
  // Spread over two clocks. The first sample after an overrun jump is presented three clocks
  // later at the soonest.
  always_comb begin
    hit = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (dvalid_r[k] && (dist_r[k] < span_r)) begin
        hit = 1'b1;
      end
    end
    o_hit = check2_r && !span_r[INDEX_WIDTH-1] && hit;
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r  <= '0;
      age_r    <= '0;
      index_r  <= '0;
      check_r  <= 1'b0;
      check2_r <= 1'b0;
    end else begin
      valid_r  <= valid_nxt;
      age_r    <= age_nxt;
      index_r  <= index_nxt;
      check_r  <= i_check;
      check2_r <= check_r;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge i_clk) begin
    if (i_check) begin
      lo_r <= i_check_lo;
      hi_r <= i_check_hi;
    end
    for (int k = 0; k < SLOTS; k++) begin
      dist_r[k]   <= index_r[k] - lo_r;
      dvalid_r[k] <= valid_r[k];
    end
    span_r <= hi_r - lo_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_age_bound :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (!valid_r[0] || (age_r[0] < AGE_W'(AGE_LIMIT))) &&
                   (!valid_r[1] || (age_r[1] < AGE_W'(AGE_LIMIT))));

  a_slots_ordered :
  assert property (@(posedge i_clk) !i_rst_n || !(valid_r[0] && valid_r[1]) ||
                   (age_r[0] < age_r[1]));

  a_slot_index_age :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (!valid_r[0] || ((i_wr_index - index_r[0] - INDEX_WIDTH'(1)) ==
                                    INDEX_WIDTH'(age_r[0]))) &&
                   (!valid_r[1] || ((i_wr_index - index_r[1] - INDEX_WIDTH'(1)) ==
                                    INDEX_WIDTH'(age_r[1]))));
`endif

endmodule
