// Presence record of the replay ring: marks each sample offered to the Farrow as present or not.
module bgm_replay_record
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_presence,
    input  logic [INDEX_W-1:0] i_backdated,     // index a change of presence applies from
    input  logic [INDEX_W-1:0] i_rd_index,
    input  logic [INDEX_W-1:0] i_earliest,
    input  logic [INDEX_W-1:0] i_oldest_index,
    output logic               o_present0,
    output logic               o_present1
);

  localparam int RECORD_DEPTH = 4;  // presence transitions kept for a lagging reader
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  // PRESENCE RECORD STATE
  logic presence_seen_r;  // level last recorded
  logic presence_edge_r;
  logic presence_edge_nxt;
  logic [INDEX_W-1:0] presence_index_r;  // backdated index of that change
  logic [RECORD_DEPTH-1:0][INDEX_W-1:0] record_r;
  logic [RECORD_DEPTH-1:0][INDEX_W-1:0] record_nxt;
  logic [RECORD_COUNT_W-1:0] record_count_r;
  logic [RECORD_COUNT_W-1:0] record_count_nxt;
  logic record_base_r;  // level below the oldest kept change
  logic record_base_nxt;
  logic [RECORD_DEPTH-1:0][INDEX_W-1:0] record_dist;
  logic [RECORD_DEPTH-1:0] record_kept;
  logic [RECORD_DEPTH-1:0] record_at0;
  logic [RECORD_DEPTH-1:0] record_at1;
  logic record_retire;
  logic record_drop;
  logic present0;
  logic present1;

  // PRESENCE RECORD
  // Each change of presence is kept at its backdated index until every sample the reader can
  // still reach lies past it, which is once the reader has passed it and either the earliest
  // rewind target or the oldest sample has as well. A sample is present when an odd number
  // of kept changes lie at or before it, counted from the level below the oldest of them.
  assign presence_edge_nxt = i_presence != presence_seen_r;

  always_comb begin
    for (int k = 0; k < RECORD_DEPTH; k++) begin
      record_dist[k] = record_r[k] - i_rd_index;
      record_kept[k] = RECORD_COUNT_W'(k) < record_count_r;
      record_at0[k] = record_kept[k] && (record_dist[k][INDEX_W-1] || (record_dist[k] == '0));
      record_at1[k] = record_kept[k] && (record_dist[k][INDEX_W-1] ||
                                         (record_dist[k][INDEX_W-1:1] == '0));
    end
    present0 = record_base_r ^ (^record_at0);
    present1 = record_base_r ^ (^record_at1);

    // A full record drops its oldest change, which then applies from the read index on
    record_retire = record_at0[0] &&
        (!index_before(i_earliest, record_r[0]) || !index_before(i_oldest_index, record_r[0]));
    record_drop = presence_edge_r && (record_count_r == RECORD_COUNT_W'(RECORD_DEPTH)) &&
        !record_retire;

    record_nxt = record_r;
    record_count_nxt = record_count_r;
    record_base_nxt = record_base_r;
    if (record_retire || record_drop) begin
      for (int k = 0; k < RECORD_DEPTH - 1; k++) begin
        record_nxt[k] = record_r[k+1];
      end
      record_count_nxt = record_count_nxt - RECORD_COUNT_W'(1);
      record_base_nxt  = !record_base_r;
    end
    if (presence_edge_r) begin
      record_nxt[record_count_nxt[$clog2(RECORD_DEPTH)-1:0]] = presence_index_r;
      record_count_nxt = record_count_nxt + RECORD_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      presence_seen_r <= 1'b0;
      presence_edge_r <= 1'b0;
      presence_index_r <= '0;
      record_count_r <= '0;
      record_base_r <= 1'b0;
    end else begin
      presence_seen_r <= i_presence;
      presence_edge_r <= presence_edge_nxt;
      presence_index_r <= i_backdated;
      record_count_r <= record_count_nxt;
      record_base_r <= record_base_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    record_r <= record_nxt;
  end

  // OUTPUTS
  assign o_present0 = present0;
  assign o_present1 = present1;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_record_bound :
  assert property (@(posedge i_clk) !i_rst_n || (32'(record_count_r) <= RECORD_DEPTH));
`endif

endmodule
