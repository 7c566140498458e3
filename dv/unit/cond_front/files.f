rtl/bgm_pkg.sv
rtl/bgm_cond_front.sv
dv/unit/cond_front/tb_cond_front.sv
