# Port answers of the front end and the responses unit, bounded from reset

[tasks]
rd_bmc rd bmc
wr_bmc wr bmc
rd_cover rd cover
wr_cover wr cover

[options]
bmc: mode bmc
rd_bmc: depth 10
wr_bmc: depth 11
cover: mode cover
cover: depth 10
# A trace of this design takes about a minute to write as VCD
cover: vcd off
timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The units take their sizes from the shared constants, so narrow a copy
!sed -e 's/RD_TRK = 64;/RD_TRK = 4;/' -e 's/RD_TRK_W = 6;/RD_TRK_W = 2;/' -e 's/WR_TRK = 32;/WR_TRK = 2;/' -e 's/WR_TRK_W = 5;/WR_TRK_W = 1;/' -e 's/CLASSES = 16;/CLASSES = 2;/' -e 's/S_ID_W = 8;/S_ID_W = 1;/' atc_defs_full.vh > atc_defs.vh
rd: read_slang -DFORMAL -I. atc_fv_defs.svh atc_fe_hold.v atc_quota_terms.v atc_fe_quota.v atc_fe_order.v atc_fe_classq.v atc_fe_arb.v atc_frontend.v atc_resp.v atc_ram_1r1w_free.sv atc_ports_prop.sv atc_ports_env_prop.sv atc_ports_fv.sv --top atc_ports_fv
wr: read_slang -DFORMAL -DPORTS_WR -I. atc_fv_defs.svh atc_fe_hold.v atc_quota_terms.v atc_fe_quota.v atc_fe_order.v atc_fe_classq.v atc_fe_arb.v atc_frontend.v atc_resp.v atc_ram_1r1w_free.sv atc_ports_prop.sv atc_ports_env_prop.sv atc_ports_fv.sv --top atc_ports_fv
prep -top atc_ports_fv
setundef -undriven -anyseq

[files]
atc_defs_full.vh ../../rtl/atc_defs.vh
../../rtl/atc_fe_hold.v
../../rtl/atc_fe_quota.v
../../rtl/atc_quota_terms.v
../../rtl/atc_fe_order.v
../../rtl/atc_fe_classq.v
../../rtl/atc_fe_arb.v
../../rtl/atc_frontend.v
../../rtl/atc_resp.v
atc_ram_1r1w_free.sv
atc_fv_defs.svh
atc_ports_prop.sv
atc_ports_env_prop.sv
atc_ports_fv.sv
