rtl/bgm_pkg.sv
rtl/bgm_timing_pkg.sv
rtl/bgm_timing_lock.sv
dv/unit/timing_lock/tb_timing_lock.sv
