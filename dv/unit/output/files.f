rtl/bgm_pkg.sv
rtl/bgm_spram.sv
rtl/bgm_output_fifo_reg.sv
rtl/bgm_output_fifo_ram.sv
rtl/bgm_output.sv
dv/unit/output/tb_output.sv
