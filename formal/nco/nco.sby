[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL bgm_pkg.sv bgm_nco_phase_formal.sv bgm_nco_mul.sv bgm_nco_phase.sv --top bgm_nco_phase_formal
prep -top bgm_nco_phase_formal

[files]
rtl/bgm_pkg.sv
rtl/bgm_nco_mul.sv
rtl/bgm_nco_phase.sv
formal/nco/bgm_nco_phase_formal.sv
