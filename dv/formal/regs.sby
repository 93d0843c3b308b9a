[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. atc_fv_defs.svh atc_regs_counters.v atc_regs_quota.v atc_regs.v atc_hold_prop.sv atc_regs_fv.sv --top atc_regs_fv
prep -top atc_regs_fv
setundef -undriven -anyseq

[files]
../../rtl/atc_regs.v
../../rtl/atc_regs_counters.v
../../rtl/atc_regs_quota.v
../../rtl/atc_defs.vh
atc_fv_defs.svh
atc_hold_prop.sv
atc_regs_fv.sv
