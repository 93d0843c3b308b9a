dv/hn/model/atc_hn_ref_pkg.sv
+incdir+dv/hn/tb
dv/hn/tb/atc_hn_if.sv
dv/hn/tb/atc_hn_tb_pkg.sv
dv/hn/tb/atc_hn_tb_tests.sv
dv/hn/tb/atc_hn_tb_cex_tests.sv
dv/hn/tb/atc_hn_tb_perr_tests.sv
dv/hn/tb/atc_hn_tb_reg_tests.sv
dv/hn/tb/atc_hn_tb_quota_tests.sv
dv/hn/tb/atc_hn_tb_port_tests.sv
dv/hn/tb/atc_hn_tb_retire_tests.sv
dv/hn/tb/tb_hn.sv
