[tasks]
cam
rows
cover

[options]
cam: mode bmc
cam: depth 14
rows: mode bmc
rows: depth 10
cover: mode cover
cover: depth 10
timeout 900

[engines]
smtbmc yices

[script]
cam: read_slang -DFORMAL -I. atc_fv_defs.svh atc_ram_1r1w_rows.sv atc_tag_decide.v atc_repl.v atc_tagpipe.v atc_mshr_entry.v atc_quota_terms.v atc_mshr_queue.v atc_mshr.v atc_lines_prop.sv atc_lines_fv.sv --top atc_lines_fv
rows: read_slang -DFORMAL -DLINES_FOUR_WAYS -DLINES_TAGS=2 -I. atc_fv_defs.svh atc_ram_1r1w_rows.sv atc_tag_decide.v atc_repl.v atc_tagpipe.v atc_mshr_entry.v atc_quota_terms.v atc_mshr_queue.v atc_mshr.v atc_lines_prop.sv atc_lines_fv.sv --top atc_lines_fv
cover: read_slang -DFORMAL -DLINES_FOUR_WAYS -DLINES_TAGS=2 -I. atc_fv_defs.svh atc_ram_1r1w_rows.sv atc_tag_decide.v atc_repl.v atc_tagpipe.v atc_mshr_entry.v atc_quota_terms.v atc_mshr_queue.v atc_mshr.v atc_lines_prop.sv atc_lines_fv.sv --top atc_lines_fv
prep -top atc_lines_fv
cutpoint w:u_tag.u_repl.s3_victim w:u_tag.u_repl.s3_victim_found
cam: delete c:*tags_unique* c:*way_or_mshr* c:lf_row0_unique c:lf_row1_unique
opt_clean
setundef -undriven -anyseq

[files]
../../rtl/atc_tagpipe.v
../../rtl/atc_tag_decide.v
../../rtl/atc_repl.v
../../rtl/atc_mshr.v
../../rtl/atc_quota_terms.v
../../rtl/atc_mshr_queue.v
../../rtl/atc_mshr_entry.v
../../rtl/atc_defs.vh
atc_fv_defs.svh
atc_ram_1r1w_rows.sv
atc_lines_prop.sv
atc_lines_fv.sv
