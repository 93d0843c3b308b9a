+incdir+dv/formal
dv/checkers/atc_cover.sv
dv/formal/atc_fe_order_prop.sv
dv/formal/atc_wbb_prop.sv
