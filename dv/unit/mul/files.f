rtl/bgm_pkg.sv
rtl/bgm_arith_pkg.sv
rtl/bgm_mul.sv
dv/unit/mul/tb_mul.sv
