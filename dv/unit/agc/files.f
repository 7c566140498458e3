rtl/bgm_pkg.sv
rtl/bgm_agc.sv
dv/unit/agc/tb_agc.sv
