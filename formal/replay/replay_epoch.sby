[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 44

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang --no-synthesis-define bgm_pkg.sv bgm_replay_epoch.sv fv_replay_epoch.sv --top fv_replay_epoch
cover: read_slang --no-synthesis-define bgm_pkg.sv bgm_replay_epoch.sv fv_replay_epoch.sv --top fv_replay_epoch
bmc: read_slang --no-synthesis-define -G INDEX_WIDTH=4 -G LEVEL=2 -G AGE_LIMIT=3 bgm_pkg.sv bgm_replay_epoch.sv fv_replay_epoch.sv --top fv_replay_epoch
prep -top fv_replay_epoch

[files]
rtl/bgm_pkg.sv
rtl/bgm_replay_epoch.sv
formal/replay/fv_replay_epoch.sv
