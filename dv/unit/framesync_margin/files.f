rtl/bgm_framesync_margin.sv
dv/unit/framesync_margin/tb_framesync_margin.sv
