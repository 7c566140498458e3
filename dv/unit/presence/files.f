rtl/bgm_pkg.sv
rtl/bgm_agc.sv
rtl/bgm_presence.sv
dv/unit/presence/tb_presence.sv
