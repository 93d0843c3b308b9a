[tasks]
rd_prove rd prove
wr_prove wr prove
rd_cover rd cover
wr_cover wr cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
timeout 900

[engines]
smtbmc yices

[script]
rd: read_slang -DFORMAL -I. atc_fv_defs.svh atc_resp.v atc_ram_1r1w_free.sv atc_rr_fair_prop.sv atc_rr_fair_lemma.sv atc_resp_fv.sv --top atc_resp_fv
wr: read_slang -DFORMAL -DRESP_WR -I. atc_fv_defs.svh atc_resp.v atc_ram_1r1w_free.sv atc_rr_fair_prop.sv atc_rr_fair_lemma.sv atc_resp_fv.sv --top atc_resp_fv
prep -top atc_resp_fv
setundef -undriven -anyseq

[files]
../../rtl/atc_resp.v
../../rtl/atc_defs.vh
atc_ram_1r1w_free.sv
atc_fv_defs.svh
atc_rr_fair_prop.sv
atc_rr_fair_lemma.sv
atc_resp_fv.sv
