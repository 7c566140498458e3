+define+FV_ORDER
+define+FV_DATA
rtl/bgm_pkg.sv
rtl/bgm_replay_pkg.sv
rtl/bgm_spram.sv
rtl/bgm_replay.sv
rtl/bgm_replay_epoch.sv
rtl/bgm_replay_reader.sv
rtl/bgm_replay_record.sv
rtl/bgm_replay_rewind.sv
rtl/bgm_replay_writer.sv
formal/replay/fv_replay_check.sv
dv/unit/replay/tb_replay_env.sv
dv/unit/replay/tb_replay.sv
