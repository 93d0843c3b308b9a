# Port rules of the home node's memory manager: proved at 4 tracker and 2 BIB
# slots, 8 and 4, and full size, bounded and covered at 4 and 2

[tasks]
prove narrow induct
prove_wide wide induct
prove_full full induct
bmc narrow
cover narrow

[options]
induct: mode prove
induct: depth 3
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 14
timeout 900

[engines]
induct: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The manager takes its sizes from the shared constants, so narrow a copy
narrow: !sed -e 's/HN_TRK = 64;/HN_TRK = 4;/' -e 's/HN_TRK_W = 6;/HN_TRK_W = 2;/' -e 's/HN_BIB = 16;/HN_BIB = 2;/' -e 's/HN_BIB_W = 4;/HN_BIB_W = 1;/' -e 's/HN_SLOTS = 80;/HN_SLOTS = 6;/' -e 's/HN_SID_W = 7;/HN_SID_W = 3;/' -e "s/HN_BIB_BASE = 7'd64;/HN_BIB_BASE = 3'd4;/" atc_hn_defs_full.vh > atc_hn_defs.vh
wide: !sed -e 's/HN_TRK = 64;/HN_TRK = 8;/' -e 's/HN_TRK_W = 6;/HN_TRK_W = 3;/' -e 's/HN_BIB = 16;/HN_BIB = 4;/' -e 's/HN_BIB_W = 4;/HN_BIB_W = 2;/' -e 's/HN_SLOTS = 80;/HN_SLOTS = 12;/' -e 's/HN_SID_W = 7;/HN_SID_W = 4;/' -e "s/HN_BIB_BASE = 7'd64;/HN_BIB_BASE = 4'd8;/" atc_hn_defs_full.vh > atc_hn_defs.vh
full: !cp atc_hn_defs_full.vh atc_hn_defs.vh
induct: read_slang -DFORMAL -I. atc_fv_defs.svh atc_hn_memif.v atc_hn_memif_fv.sv --top atc_hn_memif_fv
# The port properties alone, without the lemmas, from reset
bmc: read_slang -DFORMAL -DFV_NO_LEMMAS -I. atc_fv_defs.svh atc_hn_memif.v atc_hn_memif_fv.sv --top atc_hn_memif_fv
cover: read_slang -DFORMAL -DFV_COVER -I. atc_fv_defs.svh atc_hn_memif.v atc_hn_memif_fv.sv --top atc_hn_memif_fv
prep -top atc_hn_memif_fv
# The SMT back end reports a logic loop through the slot table's memory
# cells, so the table is mapped to flops first
memory_map
opt -fast

[files]
atc_hn_defs_full.vh ../../rtl/atc_hn_defs.vh
../../rtl/atc_hn_slot.vh
../../rtl/atc_hn_memif.v
atc_fv_defs.svh
atc_hn_memif_fv.sv
