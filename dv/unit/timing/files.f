rtl/bgm_pkg.sv
rtl/bgm_timing_pkg.sv
rtl/bgm_timing_fifo.sv
rtl/bgm_farrow_arm.sv
rtl/bgm_farrow_control.sv
rtl/bgm_farrow_interp.sv
rtl/bgm_farrow.sv
rtl/bgm_ted.sv
rtl/bgm_timing_loop.sv
rtl/bgm_timing_lock.sv
rtl/bgm_timing.sv
dv/unit/timing/tb_timing.sv
