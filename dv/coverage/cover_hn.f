dv/hn/checkers/atc_hn_cover.sv
