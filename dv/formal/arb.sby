[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. atc_fv_defs.svh atc_fe_classq.v atc_fe_arb.v atc_rr_fair_prop.sv atc_rr_fair_lemma.sv atc_fe_arb_fv.sv --top atc_fe_arb_fv
prep -top atc_fe_arb_fv
setundef -undriven -anyseq

[files]
../../rtl/atc_fe_classq.v
../../rtl/atc_fe_arb.v
../../rtl/atc_defs.vh
atc_fv_defs.svh
atc_rr_fair_prop.sv
atc_rr_fair_lemma.sv
atc_fe_arb_fv.sv
