rtl/bgm_pkg.sv
rtl/bgm_est_pkg.sv
rtl/bgm_spram.sv
rtl/bgm_twiddle_rom.sv
rtl/bgm_est_droop_rom.sv
rtl/bgm_est_front.sv
rtl/bgm_fft_butterfly.sv
rtl/bgm_fft.sv
rtl/bgm_est_peak.sv
rtl/bgm_est_divider.sv
rtl/bgm_estimator.sv
dv/unit/estimator/tb_estimator.sv
