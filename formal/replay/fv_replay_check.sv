// Port properties of the replay ring, shared by the formal harness and the unit test.
module fv_replay_check
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH = 16
) (
    // Each task reads only some of the ports
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_clear,
    input logic          [        1:0] i_rd_take,
    input logic                        i_track,
    input logic                        i_car_lock,
    input logic                        i_tim_lock,
    input logic          [        1:0] i_rd_count,
    input bgm_ring_smp_t               i_rd_smp0,
    input bgm_ring_smp_t               i_rd_smp1,
    input logic                        i_overrun,
    input logic                        i_rewind_busy,
    input logic                        i_head_lost,
    input logic          [LEVEL_W-1:0] i_level,
    input logic          [INDEX_W-1:0] i_rd_index,
    input logic          [INDEX_W-1:0] i_wr_index
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [INDEX_W-1:0] LEVEL_MAX = INDEX_W'(DEPTH + 24);

  logic active;
  logic taking;
  logic fresh;
  logic [INDEX_W-1:0] expect_r;
  logic [INDEX_W-1:0] last_dlv_r;
  logic dlv_seen_r;
  logic stale_r;
  logic seen_overrun_r;
  logic pass1_open_r;  // the settle pass of this rewind has been read, with no overrun since
  logic [INDEX_W-1:0] pass1_target_r;
  logic busy_d_r;
  logic pass2_start;
  logic dlv_taken;  // a sample taken this clock carries dlv
  logic [INDEX_W-1:0] dlv_first;  // index of the first of them

  assign active = i_rst_n && !i_clear;
  assign taking = active && (i_rd_take != 2'd0);
  assign dlv_taken = taking && (i_rd_smp0.flags.dlv || ((i_rd_take == 2'd2) && i_rd_smp1.flags.dlv));
  assign dlv_first = i_rd_smp0.flags.dlv ? i_rd_index : i_rd_index + INDEX_W'(1);
  assign pass2_start = taking && i_rd_smp0.flags.rewind && !i_rd_smp0.flags.settle && pass1_open_r;

  // GHOST STATE
  always_ff @(posedge i_clk) begin
    if (!active) begin
      expect_r <= '0;
      dlv_seen_r <= 1'b0;
      last_dlv_r <= '0;
      stale_r <= 1'b0;
      seen_overrun_r <= 1'b0;
      pass1_open_r <= 1'b0;
      pass1_target_r <= '0;
      busy_d_r <= 1'b0;
    end else begin
      busy_d_r <= i_rewind_busy;
      if (taking && i_rd_smp0.flags.rewind && i_rd_smp0.flags.settle) begin
        pass1_open_r   <= 1'b1;
        pass1_target_r <= i_rd_index;
      end else if (i_overrun || (i_rewind_busy && !busy_d_r) ||
                   (taking && (i_rd_smp0.flags.rewind || i_rd_smp0.flags.gap))) begin
        pass1_open_r <= 1'b0;
      end
      seen_overrun_r <= seen_overrun_r || i_overrun;
      if (taking) begin
        expect_r <= i_rd_index + INDEX_W'(i_rd_take);
        if (dlv_taken) begin
          dlv_seen_r <= 1'b1;
          last_dlv_r <= i_rd_index + INDEX_W'(i_rd_take) - INDEX_W'(1);
        end
      end
      if (dlv_taken) begin
        stale_r <= 1'b0;
      end else if ((i_wr_index - last_dlv_r) > LEVEL_MAX) begin
        stale_r <= 1'b1;
      end
    end
  end

  // A delivery older than the level bound lies behind every sample the reader can reach, which
  // p_level covers. Only a recent one is compared, because the compare is modulo 2^INDEX_W.
  assign fresh = dlv_seen_r && !stale_r && ((i_wr_index - last_dlv_r) <= LEVEL_MAX);

  // DATA PROPERTIES
  // Kept apart from the ordering properties so that those proofs drop the RAM and the queue data.
`ifdef FV_DATA
  p_data0 :
  assert property (@(posedge i_clk) !(active && (i_rd_count != 2'd0)) ||
                   (i_rd_smp0.i == RING_W'(i_rd_index)));

  p_data1 :
  assert property (@(posedge i_clk) !(active && (i_rd_count == 2'd2)) ||
                   (i_rd_smp1.i == RING_W'(i_rd_index + INDEX_W'(1))));
`endif

  // ORDERING PROPERTIES
`ifdef FV_ORDER
  p_written :
  assert property (@(posedge i_clk) !(active && (i_rd_count != 2'd0)) || index_before(
      i_rd_index + INDEX_W'(i_rd_count) - INDEX_W'(1), i_wr_index
  ));

  p_dlv_increasing :
  assert property (@(posedge i_clk) !(dlv_taken && fresh) || index_before(last_dlv_r, dlv_first));

  // Within a clock the second sample is delivered whenever the first is
  p_dlv_pair :
  assert property (@(posedge i_clk) !(taking && (i_rd_take == 2'd2) && i_rd_smp0.flags.dlv) ||
                   i_rd_smp1.flags.dlv);

  // A sample is either the one after the last sample read or the first after a flagged jump
  p_no_loss_no_duplicate :
  assert property (@(posedge i_clk) !taking || (i_rd_index == expect_r) ||
                   i_rd_smp0.flags.gap || i_rd_smp0.flags.rewind);

  // Both passes of a rewind start from one target
  p_one_target :
  assert property (@(posedge i_clk) !pass2_start || (i_rd_index == pass1_target_r));

  p_settle_not_delivered :
  assert property (@(posedge i_clk) !(taking && i_rd_smp0.flags.settle) ||
                   (!i_rd_smp0.flags.dlv && !i_rd_smp1.flags.dlv));

  p_notrack :
  assert property (@(posedge i_clk) !(active && (i_rd_count != 2'd0)) ||
                   (i_rd_smp0.flags.notrack == (!i_track || !i_car_lock || !i_tim_lock)));

  p_level :
  assert property (@(posedge i_clk) !active || (32'(i_level) <= DEPTH + 24));
`endif

  // REACHABILITY
`ifdef FV_COVER
  c_overrun :
  cover property (@(posedge i_clk) active && i_overrun);
  c_head_lost :
  cover property (@(posedge i_clk) active && i_head_lost);
  c_pass2 :
  cover property (@(posedge i_clk) taking && i_rd_smp0.flags.rewind && i_rd_smp0.flags.dlv);
  c_overrun_then_pass2 :
  cover property (@(posedge i_clk) taking && i_rd_smp0.flags.rewind && i_rd_smp0.flags.dlv &&
                  seen_overrun_r);
  c_pass2_after_settle :
  cover property (@(posedge i_clk) pass2_start);
  c_dlv_within_pair :
  cover property (@(posedge i_clk) taking && (i_rd_take == 2'd2) && !i_rd_smp0.flags.settle &&
                  !i_rd_smp0.flags.dlv && i_rd_smp1.flags.dlv);
  c_lock_lost_in_track :
  cover property (@(posedge i_clk) taking && i_rd_smp0.flags.dlv && i_track && !i_car_lock);
`endif

endmodule
