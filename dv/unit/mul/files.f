rtl/bgm_mul.sv
dv/unit/mul/tb_mul.sv
