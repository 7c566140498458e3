// Marker correlator over the four rotation forms, pipelined for one bit per clock.
module bgm_framesync_corr
  import bgm_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_clear,
    input  logic     [63:0] i_marker,
    input  logic     [ 7:0] i_byte_en,
    input  logic     [ 6:0] i_marker_len,
    input  logic     [ 5:0] i_tolerance,
    input  logic            i_valid,
    input  bgm_bit_t        i_bit,
    output logic            o_valid,
    output bgm_bit_t        o_bit,
    output logic            o_match,
    output logic     [ 1:0] o_form
);

  localparam int STAGES = 6;
  localparam int BYTES = 8;
  localparam int COUNT_W = 3;  // mismatches in four bit positions
  localparam int HALF_W = 5;  // mismatches over four bytes
  localparam int SUM_W = 6;  // mismatches over eight bytes
  localparam int DIST_W = 8;  // signed distance terms

  // BIT PIPELINE
  logic     [STAGES-1:0] valid_r;
  bgm_bit_t [STAGES-1:0] bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    bit_r <= {bit_r[STAGES-2:0], i_bit};
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_bit   = bit_r[STAGES-1];

  // HARD BIT HISTORY
  // Newest bit at index 0, so a marker ending on this bit lines up with marker[0].
  logic [63:0] history_r;
  logic [63:0] history_nxt;

  always_comb begin
    history_nxt = history_r;
    if (i_valid && i_bit.flags.dlv) begin
      history_nxt = {history_r[62:0], i_bit.soft_value[SOFT_W-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    history_r <= history_nxt;
  end

  // MISMATCH COUNT PER BYTE
  // Even and odd positions are counted apart. Every rotation form then follows from the two
  // sums, because form 2 inverts the even positions of the history and form 3 the odd ones.
  logic [BYTES-1:0][COUNT_W-1:0] even_count_nxt;
  logic [BYTES-1:0][COUNT_W-1:0] odd_count_nxt;
  logic [BYTES-1:0][COUNT_W-1:0] even_count_r;
  logic [BYTES-1:0][COUNT_W-1:0] odd_count_r;
  logic [63:0] diff;

  always_comb begin
    diff = history_r ^ i_marker;
    for (int b = 0; b < BYTES; b++) begin
      even_count_nxt[b] = '0;
      odd_count_nxt[b]  = '0;
      if (i_byte_en[b]) begin
        for (int k = 0; k < 4; k++) begin
          even_count_nxt[b] = even_count_nxt[b] + COUNT_W'(diff[8*b+2*k]);
          odd_count_nxt[b]  = odd_count_nxt[b] + COUNT_W'(diff[8*b+2*k+1]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    even_count_r <= even_count_nxt;
    odd_count_r  <= odd_count_nxt;
  end

  // HALF SUMS
  logic [1:0][HALF_W-1:0] even_half_nxt;
  logic [1:0][HALF_W-1:0] odd_half_nxt;
  logic [1:0][HALF_W-1:0] even_half_r;
  logic [1:0][HALF_W-1:0] odd_half_r;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      even_half_nxt[h] = (HALF_W'(even_count_r[4*h]) + HALF_W'(even_count_r[4*h+1]))
                       + (HALF_W'(even_count_r[4*h+2]) + HALF_W'(even_count_r[4*h+3]));
      odd_half_nxt[h]  = (HALF_W'(odd_count_r[4*h]) + HALF_W'(odd_count_r[4*h+1]))
                       + (HALF_W'(odd_count_r[4*h+2]) + HALF_W'(odd_count_r[4*h+3]));
    end
  end

  always_ff @(posedge i_clk) begin
    even_half_r <= even_half_nxt;
    odd_half_r  <= odd_half_nxt;
  end

  // FULL SUMS
  logic [SUM_W-1:0] even_sum_r;
  logic [SUM_W-1:0] odd_sum_r;

  always_ff @(posedge i_clk) begin
    even_sum_r <= SUM_W'(even_half_r[0]) + SUM_W'(even_half_r[1]);
    odd_sum_r  <= SUM_W'(odd_half_r[0]) + SUM_W'(odd_half_r[1]);
  end

  // DISTANCE TERMS
  logic signed [DIST_W-1:0] total_r;  // even + odd
  logic signed [DIST_W-1:0] skew_r;  // even - odd

  always_ff @(posedge i_clk) begin
    total_r <= DIST_W'(even_sum_r) + DIST_W'(odd_sum_r);
    skew_r  <= DIST_W'(even_sum_r) - DIST_W'(odd_sum_r);
  end

  // THRESHOLDS
  // Form 0 is total, form 1 is L - total, form 2 is L/2 - skew, form 3 is L/2 + skew.
  logic signed [DIST_W-1:0] full_limit_r;  // L - tolerance
  logic signed [DIST_W-1:0] half_limit_r;  // L/2 - tolerance
  logic signed [DIST_W-1:0] tolerance_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_limit_r <= '0;
      half_limit_r <= '0;
      tolerance_r  <= '0;
    end else begin
      full_limit_r <= DIST_W'(i_marker_len) - DIST_W'(i_tolerance);
      half_limit_r <= DIST_W'(i_marker_len[6:1]) - DIST_W'(i_tolerance);
      tolerance_r  <= DIST_W'(i_tolerance);
    end
  end

  // FORM DECISION
  logic [3:0] form_hit;
  logic       match_r;
  logic [1:0] form_r;

  always_comb begin
    form_hit[0] = total_r <= tolerance_r;
    form_hit[1] = total_r >= full_limit_r;
    form_hit[2] = skew_r >= half_limit_r;
    form_hit[3] = skew_r <= -half_limit_r;
  end

  always_ff @(posedge i_clk) begin
    match_r <= |form_hit;
    form_r  <= form_hit[0] ? 2'd0 : form_hit[1] ? 2'd1 : form_hit[2] ? 2'd2 : 2'd3;
  end

  assign o_match = match_r;
  assign o_form  = form_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_len_multiple :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_len[2:0] == 3'd0);
  a_byte_en_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_byte_en + 8'd1) & i_byte_en) == 8'd0);
`endif

endmodule
