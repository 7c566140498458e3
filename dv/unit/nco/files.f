rtl/bgm_pkg.sv
rtl/bgm_sincos_table.sv
rtl/bgm_sincos.sv
rtl/bgm_derotator.sv
rtl/bgm_nco_mul.sv
rtl/bgm_nco_phase.sv
rtl/bgm_nco.sv
dv/unit/nco/tb_nco.sv
