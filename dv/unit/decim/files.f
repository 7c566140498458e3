rtl/bgm_pkg.sv
rtl/bgm_arith_pkg.sv
rtl/bgm_cic.sv
rtl/bgm_fir_front.sv
rtl/bgm_halfband.sv
rtl/bgm_decim_comp.sv
rtl/bgm_decim.sv
dv/unit/decim/tb_decim.sv
