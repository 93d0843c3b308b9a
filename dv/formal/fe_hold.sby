[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. atc_fv_defs.svh atc_fe_hold.v atc_fe_hold_fv.sv --top atc_fe_hold_fv
prep -top atc_fe_hold_fv

[files]
../../rtl/atc_fe_hold.v
../../rtl/atc_defs.vh
atc_fv_defs.svh
atc_fe_hold_fv.sv
