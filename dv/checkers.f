dv/checkers/atc_since_reset.sv
dv/checkers/atc_data_chk.sv
dv/checkers/atc_fe_hold_chk.sv
dv/checkers/atc_fe_quota_chk.sv
dv/checkers/atc_frontend_chk.sv
dv/checkers/atc_learn_chk.sv
dv/checkers/atc_maint_chk.sv
dv/checkers/atc_memif_chk.sv
dv/checkers/atc_mshr_chk.sv
dv/checkers/atc_ports_chk.sv
dv/checkers/atc_progress_chk.sv
dv/checkers/atc_regs_chk.sv
dv/checkers/atc_resp_chk.sv
dv/checkers/atc_tagpipe_chk.sv
dv/checkers/atc_replay_chk.sv
dv/checkers/atc_wbb_chk.sv
+incdir+dv/formal
dv/formal/atc_fe_order_prop.sv
dv/formal/atc_hold_prop.sv
dv/formal/atc_ports_env_prop.sv
dv/formal/atc_ports_prop.sv
dv/formal/atc_rr_fair_prop.sv
dv/formal/atc_wbb_prop.sv
dv/formal/atc_lines_prop.sv
