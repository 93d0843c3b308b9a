dv/hn/checkers/atc_hn_ports_chk.sv
