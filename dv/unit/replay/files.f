rtl/bgm_pkg.sv
rtl/bgm_replay_pkg.sv
rtl/bgm_spram.sv
rtl/bgm_replay.sv
dv/unit/replay/tb_replay_env.sv
dv/unit/replay/tb_replay.sv
