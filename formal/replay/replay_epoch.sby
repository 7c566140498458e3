[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define bgm_pkg.sv bgm_replay_epoch.sv fv_replay_epoch.sv --top fv_replay_epoch
prep -top fv_replay_epoch

[files]
rtl/bgm_pkg.sv
rtl/bgm_replay_epoch.sv
formal/replay/fv_replay_epoch.sv
