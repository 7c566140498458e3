rtl/bgm_pkg.sv
rtl/bgm_arith_pkg.sv
rtl/bgm_mul.sv
rtl/bgm_wiener.sv
rtl/bgm_ebn0.sv
rtl/bgm_detector.sv
dv/unit/detector/tb_detector.sv
