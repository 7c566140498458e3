rtl/bgm_pkg.sv
rtl/bgm_arith_pkg.sv
rtl/bgm_est_pkg.sv
rtl/bgm_regs_pkg.sv
rtl/bgm_replay_pkg.sv
rtl/bgm_timing_pkg.sv
rtl/bgm_acq_ctrl.sv
rtl/bgm_acq_ctrl_check.sv
rtl/bgm_acq_ctrl_est.sv
rtl/bgm_acq_ctrl_held.sv
rtl/bgm_acq_ctrl_mul.sv
rtl/bgm_acq_ctrl_replay.sv
rtl/bgm_acq_ctrl_timer.sv
rtl/bgm_agc.sv
rtl/bgm_c0_arm.sv
rtl/bgm_c0_fold.sv
rtl/bgm_c0_products.sv
rtl/bgm_c0_sum.sv
rtl/bgm_c0_filter.sv
rtl/bgm_carrier.sv
rtl/bgm_carrier_loop.sv
rtl/bgm_cic.sv
rtl/bgm_cond_front.sv
rtl/bgm_costas.sv
rtl/bgm_decim.sv
rtl/bgm_decim_comp.sv
rtl/bgm_derotator.sv
rtl/bgm_detector.sv
rtl/bgm_ebn0.sv
rtl/bgm_est_divider.sv
rtl/bgm_est_droop_rom.sv
rtl/bgm_est_front.sv
rtl/bgm_est_peak.sv
rtl/bgm_estimator.sv
rtl/bgm_farrow.sv
rtl/bgm_farrow_arm.sv
rtl/bgm_farrow_control.sv
rtl/bgm_farrow_interp.sv
rtl/bgm_fft.sv
rtl/bgm_fft_butterfly.sv
rtl/bgm_framesync.sv
rtl/bgm_framesync_corr.sv
rtl/bgm_framesync_frame.sv
rtl/bgm_framesync_margin.sv
rtl/bgm_framesync_queue.sv
rtl/bgm_fir_front.sv
rtl/bgm_halfband.sv
rtl/bgm_mul.sv
rtl/bgm_nco.sv
rtl/bgm_nco_mul.sv
rtl/bgm_nco_phase.sv
rtl/bgm_output.sv
rtl/bgm_output_fifo_ram.sv
rtl/bgm_output_fifo_reg.sv
rtl/bgm_phase_lock.sv
rtl/bgm_presence.sv
rtl/bgm_regs.sv
rtl/bgm_regs_counters.sv
rtl/bgm_replay.sv
rtl/bgm_replay_epoch.sv
rtl/bgm_replay_reader.sv
rtl/bgm_replay_record.sv
rtl/bgm_replay_rewind.sv
rtl/bgm_replay_writer.sv
rtl/bgm_sincos.sv
rtl/bgm_sincos_table.sv
rtl/bgm_spram.sv
rtl/bgm_ted.sv
rtl/bgm_timing.sv
rtl/bgm_timing_fifo.sv
rtl/bgm_timing_lock.sv
rtl/bgm_timing_loop.sv
rtl/bgm_twiddle_rom.sv
rtl/bgm_wiener.sv
rtl/bgm_top.sv
