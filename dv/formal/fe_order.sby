[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. atc_fv_defs.svh atc_fe_order.v atc_fe_order_prop.sv atc_fe_order_fv.sv --top atc_fe_order_fv
prep -top atc_fe_order_fv

[files]
../../rtl/atc_fe_order.v
atc_fv_defs.svh
atc_fe_order_prop.sv
atc_fe_order_fv.sv
