rtl/bgm_pkg.sv
rtl/bgm_arith_pkg.sv
rtl/bgm_timing_fifo.sv
rtl/bgm_mul.sv
rtl/bgm_c0_arm.sv
rtl/bgm_c0_fold.sv
rtl/bgm_c0_products.sv
rtl/bgm_c0_sum.sv
rtl/bgm_c0_filter.sv
rtl/bgm_costas.sv
rtl/bgm_carrier_loop.sv
rtl/bgm_phase_lock.sv
rtl/bgm_carrier.sv
dv/unit/carrier/tb_carrier.sv
