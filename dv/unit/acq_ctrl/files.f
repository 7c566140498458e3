rtl/bgm_pkg.sv
rtl/bgm_acq_ctrl_mul.sv
rtl/bgm_acq_ctrl_check.sv
rtl/bgm_acq_ctrl_est.sv
rtl/bgm_acq_ctrl_held.sv
rtl/bgm_acq_ctrl_replay.sv
rtl/bgm_acq_ctrl_timer.sv
rtl/bgm_acq_ctrl.sv
dv/unit/acq_ctrl/tb_acq_ctrl.sv
