[tasks]
order
data
cover
prove

[options]
order: mode bmc
order: depth 32
data: mode bmc
data: depth 24
cover: mode cover
cover: depth 40
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D FV_ORDER bgm_pkg.sv bgm_replay_pkg.sv bgm_spram.sv bgm_replay.sv bgm_replay_epoch.sv bgm_replay_reader.sv bgm_replay_record.sv bgm_replay_rewind.sv bgm_replay_writer.sv fv_replay_check.sv fv_replay.sv --top fv_replay
data: read_slang -D SYNTHESIS -D FV_DATA bgm_pkg.sv bgm_replay_pkg.sv bgm_spram.sv bgm_replay.sv bgm_replay_epoch.sv bgm_replay_reader.sv bgm_replay_record.sv bgm_replay_rewind.sv bgm_replay_writer.sv fv_replay_check.sv fv_replay.sv --top fv_replay
cover: read_slang -D SYNTHESIS -D FV_COVER bgm_pkg.sv bgm_replay_pkg.sv bgm_spram.sv bgm_replay.sv bgm_replay_epoch.sv bgm_replay_reader.sv bgm_replay_record.sv bgm_replay_rewind.sv bgm_replay_writer.sv fv_replay_check.sv fv_replay.sv --top fv_replay
prove: read_slang --no-synthesis-define bgm_pkg.sv bgm_replay_pkg.sv fv_spram_free.sv bgm_replay.sv bgm_replay_epoch.sv bgm_replay_reader.sv bgm_replay_record.sv bgm_replay_rewind.sv bgm_replay_writer.sv fv_replay_check.sv fv_replay.sv --top fv_replay
prep -top fv_replay

[files]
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
formal/replay/fv_spram_free.sv
formal/replay/fv_replay.sv
