+incdir+dv/model
+incdir+dv/tb
dv/model/atc_ref_pkg.sv
dv/tb/atc_slc_if.sv
dv/tb/atc_tb_pkg.sv
+incdir+dv/hn/model
+incdir+dv/hn/tb
dv/hn/model/atc_hn_ref_pkg.sv
dv/hn/tb/atc_hn_if.sv
dv/hn/tb/atc_hn_tb_pkg.sv
dv/hn/tb/atc_hn_tb_tests.sv
dv/hn_slc/atc_hn_slc_tests.sv
dv/hn_slc/tb_hn_slc.sv
