[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -DFORMAL bgm_pkg.sv bgm_acq_ctrl_mul.sv bgm_acq_ctrl_check.sv bgm_acq_ctrl_est.sv bgm_acq_ctrl_held.sv bgm_acq_ctrl_replay.sv bgm_acq_ctrl_timer.sv bgm_acq_ctrl.sv fv_acq_ctrl.sv --top fv_acq_ctrl
prep -top fv_acq_ctrl

[files]
../../rtl/bgm_pkg.sv
../../rtl/bgm_acq_ctrl_mul.sv
../../rtl/bgm_acq_ctrl_check.sv
../../rtl/bgm_acq_ctrl_est.sv
../../rtl/bgm_acq_ctrl_held.sv
../../rtl/bgm_acq_ctrl_replay.sv
../../rtl/bgm_acq_ctrl_timer.sv
../../rtl/bgm_acq_ctrl.sv
fv_acq_ctrl.sv
