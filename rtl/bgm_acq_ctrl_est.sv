// Estimator starts, periodic reruns and collection of the acquisition controller.
module bgm_acq_ctrl_est
  import bgm_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input bgm_acq_step_t        i_step,
    input logic                 i_tick,
    input logic                 i_periodic,    // periodic reruns in TRACK
    input logic          [31:0] i_period,      // rerun period in ticks
    input logic                 i_est_busy,
    input logic                 i_est_done,
    input logic                 i_est_request,

    output logic o_est_collect,
    output logic o_est_start,
    output logic o_est_result,  // done of our own start
    output logic o_skip,  // a periodic slot found the estimator busy
    output logic o_job_periodic  // the running estimate came from the period timer
);

  bgm_state_e state;  // controller state
  bgm_state_e state_nxt;
  logic       state_change;

  assign state        = i_step.state;
  assign state_nxt    = i_step.state_nxt;
  assign state_change = i_step.change;

  // ESTIMATOR HANDSHAKE
  // A start waits until the estimator is idle, and only the done of our own start is taken.
  logic est_want_r;
  logic est_want_nxt;
  logic est_run_r;
  logic est_run_nxt;
  logic est_start_r;
  logic est_start_nxt;
  logic est_result;
  logic job_periodic_r;
  logic job_periodic_nxt;

  assign est_result = est_run_r && i_est_done;

  // PERIODIC RERUN
  logic [31:0] period_count_r;
  logic [31:0] period_count_nxt;
  logic        period_due;
  logic        rerun_req;
  logic        rerun;
  logic        skip;

  assign period_due = i_periodic && period_count_r >= i_period;

  // A request or a periodic slot that finds the estimator busy is dropped. A dropped slot
  // also breaks the estimate history, so the next rate is taken over a full period.
  always_comb begin
    rerun_req = state == ST_TRACK && !state_change && (i_est_request || period_due);
    rerun     = rerun_req && !i_est_busy && !est_run_r && !est_want_r;
    skip      = rerun_req && period_due && !rerun;

    if (state != ST_TRACK || state_change || rerun || skip) begin
      period_count_nxt = '0;
    end else begin
      period_count_nxt = period_count_r + {31'd0, i_tick};
    end
  end

  // ESTIMATOR STARTS
  always_comb begin
    est_want_nxt     = est_want_r;
    est_run_nxt      = est_run_r;
    est_start_nxt    = 1'b0;
    job_periodic_nxt = job_periodic_r;

    if (est_result) begin
      est_run_nxt = 1'b0;
    end

    if (state_change) begin
      est_want_nxt = state_nxt == ST_ESTIMATE;
      est_run_nxt  = 1'b0;
    end else if (rerun) begin
      est_want_nxt     = 1'b1;
      job_periodic_nxt = period_due && !i_est_request;
    end

    if (est_want_nxt && !est_run_nxt && !i_est_busy) begin
      est_start_nxt = 1'b1;
      est_want_nxt  = 1'b0;
      est_run_nxt   = 1'b1;
    end
    if (state_nxt == ST_ESTIMATE && state_change) begin
      job_periodic_nxt = 1'b0;
    end
  end

  // COLLECTION
  // Collection runs on through the start pulse that ends PRESENCE, so that the estimator takes
  // its programmed lead from the values collected before the presence decision.
  logic collect_r;
  logic collect_nxt;

  assign collect_nxt = state_nxt == ST_PRESENCE || (state == ST_PRESENCE && est_start_nxt);

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_want_r     <= 1'b0;
      est_run_r      <= 1'b0;
      est_start_r    <= 1'b0;
      job_periodic_r <= 1'b0;
      period_count_r <= '0;
      collect_r      <= 1'b0;
    end else begin
      est_want_r     <= est_want_nxt;
      est_run_r      <= est_run_nxt;
      est_start_r    <= est_start_nxt;
      job_periodic_r <= job_periodic_nxt;
      period_count_r <= period_count_nxt;
      collect_r      <= collect_nxt;
    end
  end

  // OUTPUTS
  assign o_est_collect  = collect_r;
  assign o_est_start    = est_start_r;
  assign o_est_result   = est_result;
  assign o_skip         = skip;
  assign o_job_periodic = job_periodic_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  // CYCLES SINCE RESET
  // A reset cycle samples the values from before its reset edge, so a check that looks N cycles
  // back is disabled until N cycles have passed since reset.
  logic since_reset_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 1)
    o_est_start |-> !$past(i_est_busy))
  else $error("estimator started while busy");
`endif
`endif

endmodule
