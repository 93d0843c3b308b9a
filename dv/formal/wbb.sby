[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 10
prove: mode prove

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices
prove: abc pdr

[script]
read_slang -DFORMAL -I. atc_fv_defs.svh atc_ram_1r1w_free.sv atc_wbb.v atc_wbb_prop.sv atc_wbb_fv.sv --top atc_wbb_fv
prep -top atc_wbb_fv

[files]
../../rtl/atc_wbb.v
../../rtl/atc_defs.vh
atc_fv_defs.svh
atc_ram_1r1w_free.sv
atc_wbb_prop.sv
atc_wbb_fv.sv
