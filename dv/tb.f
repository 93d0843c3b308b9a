dv/model/atc_ref_pkg.sv
dv/tb/atc_slc_if.sv
dv/tb/atc_tb_pkg.sv
dv/tb/atc_tb_tests.sv
dv/tb/atc_tb_directed_tests.sv
dv/tb/atc_tb_maint_tests.sv
dv/tb/atc_tb_room_tests.sv
dv/tb/atc_tb_error_tests.sv
dv/tb/atc_tb_replay_tests.sv
dv/tb/atc_tb_replay_claim_tests.sv
dv/tb/tb_slc.sv
