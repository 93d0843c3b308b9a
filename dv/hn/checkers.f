+incdir+dv/hn/checkers
dv/checkers/atc_since_reset.sv
dv/hn/checkers/atc_hn_intake_chk.sv
dv/hn/checkers/atc_hn_tracker_chk.sv
dv/hn/checkers/atc_hn_pipe_chk.sv
dv/hn/checkers/atc_hn_bib_chk.sv
dv/hn/checkers/atc_hn_snoop_chk.sv
dv/hn/checkers/atc_hn_memif_chk.sv
dv/hn/checkers/atc_hn_cmp_chk.sv
dv/hn/checkers/atc_hn_dbuf_chk.sv
dv/hn/checkers/atc_hn_regs_chk.sv
dv/hn/checkers/atc_hn_resv_chk.sv
dv/hn/checkers/atc_hn_ports_chk.sv
