--timescale 1ps/1ps
+incdir+dv/tb
+define+BGM_TIM_RECORD
dv/tb/bgm_tb_if.sv
dv/tb/bgm_tb_pkg.sv
dv/tb/bgm_tb_scenario_pkg.sv
dv/tb/bgm_tb_cover.sv
dv/tb/tb_bgm_top.sv
dv/tb/bgm_tb_timlock.sv
