// Formal harness of the replay epoch carry at a reduced index width.
module fv_replay_epoch #(
    parameter int INDEX_WIDTH = 4,
    parameter int LEVEL       = 2,  // furthest a dropped range starts or ends behind the writer
    parameter int AGE_LIMIT   = 3
) (
    input logic                   i_clk,
    input logic                   i_clear,
    input logic                   i_wr_valid,
    input logic                   i_wr_epoch,
    input logic                   i_check,
    input logic [INDEX_WIDTH-1:0] i_lo_behind,
    input logic [INDEX_WIDTH-1:0] i_hi_behind
);

  localparam int TRUE_AGE_W = 4;  // saturates past every range start
  localparam logic [TRUE_AGE_W-1:0] TRUE_AGE_MAX = '1;
  localparam int SINCE_W = INDEX_WIDTH + 2;

  logic rst_n = 1'b0;
  logic [INDEX_WIDTH-1:0] wr_index_r;
  logic hit;

  // TRUE AGES OF THE TWO NEWEST EPOCH SAMPLES
  logic [1:0][TRUE_AGE_W-1:0] age_r;
  logic [1:0] seen_r;
  logic [1:0] check_r;
  logic [TRUE_AGE_W:0] lo_r;
  logic [TRUE_AGE_W:0] hi_r;
  logic wrote_r;
  logic expect_r;
  logic expect_nxt;
  logic [1:0][TRUE_AGE_W:0] behind;
  logic [SINCE_W-1:0] since_r;  // writes since the newest epoch sample, for the cover only

  bgm_replay_epoch #(
      .INDEX_WIDTH(INDEX_WIDTH),
      .AGE_LIMIT  (AGE_LIMIT)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_clear   (i_clear),
      .i_wr_valid(i_wr_valid),
      .i_wr_epoch(i_wr_epoch),
      .i_wr_index(wr_index_r),
      .i_check   (i_check),
      .i_check_lo(wr_index_r - i_lo_behind),
      .i_check_hi(wr_index_r - i_hi_behind),
      .o_hit     (hit)
  );

  // ENVIRONMENT
  // The ring's dropped range lies within its level bound of the writer.
  always_comb begin
    assume (i_lo_behind <= INDEX_WIDTH'(LEVEL));
    assume (i_hi_behind <= INDEX_WIDTH'(LEVEL));
  end

  // REFERENCE
  // An epoch sample lies in the range when its distance behind the writer at the check is at most
  // that of the range start and more than that of the range end. The true ages saturate above
  // LEVEL, where no range can reach, so they never wrap.
  if ((2 ** TRUE_AGE_W) - 1 <= LEVEL + 1) begin : g_cap_check
    $error("fv_replay_epoch true ages must saturate above LEVEL");
  end

  always_comb begin
    expect_nxt = 1'b0;
    for (int k = 0; k < 2; k++) begin
      behind[k] = {1'b0, age_r[k]} + (TRUE_AGE_W + 1)'(1) - (TRUE_AGE_W + 1)'(wrote_r);
      if (seen_r[k] && (behind[k] <= lo_r) && (behind[k] > hi_r)) begin
        expect_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rst_n <= 1'b1;
    if (!rst_n || i_clear) begin
      wr_index_r <= '0;
      age_r <= '0;
      seen_r <= '0;
      check_r <= '0;
      expect_r <= 1'b0;
      since_r <= '1;
    end else begin
      if (i_wr_valid) begin
        wr_index_r <= wr_index_r + INDEX_WIDTH'(1);
        for (int k = 0; k < 2; k++) begin
          if (age_r[k] != TRUE_AGE_MAX) age_r[k] <= age_r[k] + TRUE_AGE_W'(1);
        end
        if (i_wr_epoch) begin
          age_r <= {
            (age_r[0] == TRUE_AGE_MAX) ? age_r[0] : age_r[0] + TRUE_AGE_W'(1), TRUE_AGE_W'(0)
          };
          seen_r <= {seen_r[0], 1'b1};
        end
        if (i_wr_epoch) begin
          since_r <= '0;
        end else if (since_r != '1) begin
          since_r <= since_r + SINCE_W'(1);
        end
      end
      check_r  <= {check_r[0], i_check};
      expect_r <= expect_nxt;
    end
    if (i_check) begin
      lo_r <= (TRUE_AGE_W + 1)'(i_lo_behind);
      hi_r <= (TRUE_AGE_W + 1)'(i_hi_behind);
      wrote_r <= i_wr_valid;
    end
  end

  // PROPERTIES
  ap_carry_exact :
  assert property (@(posedge i_clk) !rst_n || !check_r[1] || (hit == expect_r));

  ap_no_carry_unchecked :
  assert property (@(posedge i_clk) !rst_n || check_r[1] || !hit);

  // A check with the newest epoch sample more than one index wrap behind the writer
  cp_check_past_wrap :
  cover property (@(posedge i_clk) rst_n && check_r[1] && seen_r[0] &&
                  (since_r > SINCE_W'(2 ** INDEX_WIDTH)) && (since_r != '1));

endmodule
