rtl/bgm_pkg.sv
rtl/bgm_regs_pkg.sv
rtl/bgm_regs_counters.sv
rtl/bgm_regs.sv
dv/unit/regs/tb_regs.sv
