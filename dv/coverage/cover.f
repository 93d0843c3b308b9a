+incdir+dv/formal
dv/checkers/atc_cover.sv
