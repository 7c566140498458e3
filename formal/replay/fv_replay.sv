// Formal harness of the replay ring at a reduced depth.
module fv_replay
  import bgm_pkg::*;
  import bgm_replay_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_clear,
    input bgm_wcfg_t            i_cfg,
    input logic          [15:0] i_settle_len,
    input logic          [31:0] i_farrow_ratio,
    input logic          [ 3:0] i_lock_window,
    input logic                 i_cfg_load,
    input logic                 i_presence,
    input logic                 i_wr_valid,
    input bgm_ring_smp_t        i_wr_smp,
    input logic          [ 1:0] i_rd_take,
    input logic                 i_credit,
    input logic                 i_mark_set,
    input logic          [15:0] i_mark_backdate,
    input logic                 i_mark_clear,
    input logic                 i_mark_oldest,
    input logic                 i_rewind_req,
    input logic                 i_deliver,
    input logic                 i_track,
    input logic                 i_car_lock,
    input logic                 i_tim_lock
);

  logic [1:0] rd_count;
  bgm_ring_smp_t rd_smp0;
  bgm_ring_smp_t rd_smp1;
  logic rewind_busy;
  logic rewind_done;
  logic overrun;
  logic head_lost;
  logic [LEVEL_W-1:0] level;
  logic [INDEX_W-1:0] rd_index;
  logic [INDEX_W-1:0] wr_index;

  bgm_replay #(
      .DEPTH   (DEPTH),
      .LOCK_LAG(2),
      .LEAD    (5)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_cfg          (i_cfg),
      .i_settle_len   (i_settle_len),
      .i_farrow_ratio (i_farrow_ratio),
      .i_lock_window  (i_lock_window),
      .i_cfg_load     (i_cfg_load),
      .i_wr_valid     (i_wr_valid),
      .i_wr_smp       (i_wr_smp),
      .o_rd_count     (rd_count),
      .o_rd_smp0      (rd_smp0),
      .o_rd_smp1      (rd_smp1),
      .i_rd_take      (i_rd_take),
      .i_credit       (i_credit),
      .i_mark_set     (i_mark_set),
      .i_mark_backdate(i_mark_backdate),
      .i_mark_clear   (i_mark_clear),
      .i_mark_oldest  (i_mark_oldest),
      .i_presence     (i_presence),
      .i_rewind_req   (i_rewind_req),
      .i_deliver      (i_deliver),
      .i_track        (i_track),
      .i_car_lock     (i_car_lock),
      .i_tim_lock     (i_tim_lock),
      .o_rewind_busy  (rewind_busy),
      .o_rewind_done  (rewind_done),
      .o_overrun      (overrun),
      .o_head_lost    (head_lost),
      .o_level        (level),
      .o_rd_index     (rd_index),
      .o_wr_index     (wr_index)
  );

  // ENVIRONMENT
  // Each written sample carries the low bits of its own index, so a sample read back under
  // a wrong index, a stale slot or a never-written word shows up as a data mismatch.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  m_take_le_count :
  assume property (@(posedge i_clk) i_rd_take <= rd_count);
  m_index_in_data :
  assume property (@(posedge i_clk) !i_wr_valid || (i_wr_smp.i == RING_W'(wr_index)));

  // PORT PROPERTIES
  fv_replay_check #(
      .DEPTH(DEPTH)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_rd_take    (i_rd_take),
      .i_track      (i_track),
      .i_car_lock   (i_car_lock),
      .i_tim_lock   (i_tim_lock),
      .i_rd_count   (rd_count),
      .i_rd_smp0    (rd_smp0),
      .i_rd_smp1    (rd_smp1),
      .i_overrun    (overrun),
      .i_rewind_busy(rewind_busy),
      .i_head_lost  (head_lost),
      .i_level      (level),
      .i_rd_index   (rd_index),
      .i_wr_index   (wr_index)
  );

endmodule
