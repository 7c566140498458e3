// Cover points of the test plan, seen from the ports and the status reads the bench makes.

module bgm_tb_cover (
    input logic clk,
    bgm_tb_if tb_if,
    input logic [bgm_pkg::INDEX_W-1:0] ring_rd_index
);
  import bgm_pkg::*;

  // APB ACCESSES
  logic apb_done;
  logic status_read;
  logic irq_read;
  logic soft_reset_write;
  logic commit_write;
  logic ctrl_write;
  logic disable_write;
  logic enabled_r;  // ENABLE last written as 1
  bgm_state_e status_state;

  assign apb_done = tb_if.psel && tb_if.penable && tb_if.pready;
  assign status_read = apb_done && !tb_if.pwrite && tb_if.paddr == REG_STATUS;
  assign soft_reset_write = apb_done && tb_if.pwrite && tb_if.paddr == REG_CTRL &&
      tb_if.pwdata[CTRL_SOFT_RESET];
  assign irq_read = apb_done && !tb_if.pwrite && tb_if.paddr == REG_IRQ_STATUS;
  assign commit_write = apb_done && tb_if.pwrite && tb_if.paddr == REG_CTRL &&
      tb_if.pwdata[CTRL_COMMIT];
  assign ctrl_write = apb_done && tb_if.pwrite && tb_if.paddr == REG_CTRL && !tb_if.pslverr;
  assign disable_write = ctrl_write && !tb_if.pwdata[CTRL_ENABLE] && enabled_r;
  assign status_state = bgm_state_e'(tb_if.prdata[STATUS_STATE_LSB+:3]);

  // FRAME ENDS
  logic frame_end;

  assign frame_end = tb_if.tvalid && tb_if.tready && tb_if.tlast;

  // HISTORY
  // A hardware reset clears the history. A backward step of the ring reader counts as a rewind
  // only in VERIFY or TRACK, because a soft reset may also move the reader, and a drop to index 0
  // is the clear of a soft reset or disable. A rewind jumps back twice, once for the settle pass
  // and once for delivery, so the point keeps the index of the first jump.
  bgm_state_e last_state_r;  // state of the last STATUS read
  logic state_known_r;
  logic hold_from_track_r;  // HOLD entered from TRACK and not left yet
  logic close_pending_r;  // soft reset written, no frame closed since
  logic commit_pending_r;  // commit written after the first poll, not yet seen applied
  logic rst_n_d;
  logic disable_write_d;
  logic rewound_r;  // ring reader jumped back and has not passed the jump point again
  logic [INDEX_W-1:0] jump_from_r;
  logic [INDEX_W-1:0] rd_index_d;

  always_ff @(posedge clk) begin
    rst_n_d <= tb_if.rst_n;
    disable_write_d <= disable_write;
    rd_index_d <= ring_rd_index;
    if (!tb_if.rst_n) begin
      last_state_r      <= ST_IDLE;
      state_known_r     <= 1'b0;
      hold_from_track_r <= 1'b0;
      close_pending_r   <= 1'b0;
      commit_pending_r  <= 1'b0;
      rewound_r         <= 1'b0;
      jump_from_r       <= '0;
      enabled_r         <= 1'b0;
    end else begin
      if (ctrl_write) enabled_r <= tb_if.pwdata[CTRL_ENABLE];
      if (soft_reset_write || disable_write || (ring_rd_index == '0 && rd_index_d != '0))
        rewound_r <= 1'b0;
      else if (ring_rd_index < rd_index_d && last_state_r inside {ST_VERIFY, ST_TRACK}) begin
        rewound_r <= 1'b1;
        if (!rewound_r) jump_from_r <= rd_index_d;
      end else if (ring_rd_index >= jump_from_r) rewound_r <= 1'b0;
      if (status_read) begin
        state_known_r <= 1'b1;
        last_state_r  <= status_state;
        if (status_state == ST_HOLD && state_known_r && last_state_r == ST_TRACK)
          hold_from_track_r <= 1'b1;
        else if (status_state != ST_HOLD) hold_from_track_r <= 1'b0;
      end
      if (soft_reset_write) close_pending_r <= 1'b1;
      else if (frame_end) close_pending_r <= 1'b0;
      if (commit_write && state_known_r) commit_pending_r <= 1'b1;
      else if (status_read && !tb_if.prdata[STATUS_COMMIT_BUSY]) commit_pending_r <= 1'b0;
    end
  end

  // CONTROLLER STATES
  c_soft_reset_state_idle :
  cover property (@(posedge clk) status_read && status_state == ST_IDLE);
  c_clean_state_presence :
  cover property (@(posedge clk) status_read && status_state == ST_PRESENCE);
  c_clean_state_estimate :
  cover property (@(posedge clk) status_read && status_state == ST_ESTIMATE);
  c_clean_state_pullin :
  cover property (@(posedge clk) status_read && status_state == ST_PULLIN);
  c_clean_state_verify :
  cover property (@(posedge clk) status_read && status_state == ST_VERIFY);
  c_clean_state_track :
  cover property (@(posedge clk) status_read && status_state == ST_TRACK);
  c_dropout_state_hold :
  cover property (@(posedge clk) status_read && status_state == ST_HOLD);
  c_quarter_rate_state_reacquire :
  cover property (@(posedge clk) status_read && status_state == ST_REACQUIRE);

  // STATE PATHS
  c_dropout_track_hold_track :
  cover property (@(posedge clk) status_read && status_state == ST_TRACK && hold_from_track_r);
  c_quarter_rate_hold_reacquire :
  cover property (@(posedge clk)
      status_read && status_state == ST_REACQUIRE && state_known_r && last_state_r == ST_HOLD);
  c_noise_blind_retry :
  cover property (@(posedge clk) irq_read && tb_if.prdata[IRQ_TIMEOUT]);

  // REWIND
  c_clean_rewind_status :
  cover property (@(posedge clk) status_read && tb_if.prdata[STATUS_REWIND]);
  c_clean_rewind_frame :
  cover property (@(posedge clk) frame_end && rewound_r && (tb_if.tuser & bgm_tb_pkg::USER_FLAGS) == '0);

  // FRAME STATUS
  c_soft_reset_user_abort :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_ABORT]);
  c_phase_jump_user_slip :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_SLIP]);
  c_dropout_user_missed :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_MISSED]);
  c_agc_burst_user_ovr :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_OVR]);
  c_backpressure_user_gap :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_GAP]);
  c_dropout_user_lowq :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_LOWQ]);
  c_phase_jump_user_parity :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_PARITY]);
  c_phase_jump_user_excursion :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_EXCURSION]);
  c_dropout_user_notrack :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_NOTRACK]);

  // ROTATIONS
  c_clean_rotation_0 :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_ROT_LSB+:2] == 2'd0);
  c_clean_rotation_1 :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_ROT_LSB+:2] == 2'd1);
  c_clean_rotation_2 :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_ROT_LSB+:2] == 2'd2);
  c_clean_rotation_3 :
  cover property (@(posedge clk) frame_end && tb_if.tuser[USER_ROT_LSB+:2] == 2'd3);

  // OUTPUT BACKPRESSURE
  c_backpressure_tvalid_held :
  cover property (@(posedge clk) disable iff (!tb_if.rst_n)
      tb_if.tvalid && !tb_if.tready ##1 tb_if.tvalid && !tb_if.tready ##1 tb_if.tvalid);

  // RESETS AND REGISTER ACCESS
  c_soft_reset_close :
  cover property (@(posedge clk) frame_end && close_pending_r && tb_if.tuser[USER_ABORT]);
  c_hw_reset_first_cycle_access :
  cover property (@(posedge clk) !rst_n_d && tb_if.rst_n && tb_if.psel && !tb_if.penable);
  c_disable_first_cycle_access :
  cover property (@(posedge clk) disable_write_d && tb_if.psel && !tb_if.penable);
  c_rate_change_commit_applied :
  cover property (@(posedge clk)
      status_read && commit_pending_r && !tb_if.prdata[STATUS_COMMIT_BUSY]);
  c_apb_pslverr :
  cover property (@(posedge clk) apb_done && tb_if.pslverr);
endmodule
