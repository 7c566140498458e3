rtl/bgm_pkg.sv
rtl/bgm_framesync_corr.sv
rtl/bgm_framesync_frame.sv
rtl/bgm_framesync_queue.sv
rtl/bgm_framesync.sv
dv/unit/framesync/tb_framesync.sv
