dv/checkers/cqf_rx_chk.sv
dv/checkers/cqf_time_chk.sv
dv/checkers/cqf_win_chk.sv
dv/checkers/cqf_cpl_chk.sv
dv/checkers/cqf_ulc_chk.sv
dv/checkers/cqf_ulc_cmd_chk.sv
dv/checkers/cqf_upl_chk.sv
dv/checkers/cqf_buf_chk.sv
dv/checkers/cqf_rel_chk.sv
dv/checkers/cqf_csr_chk.sv
dv/checkers/cqf_ulp_cap_chk.sv
dv/checkers/cqf_ulp_comp_chk.sv
dv/checkers/cqf_ulp_bld_chk.sv
dv/checkers/cqf_tx_chk.sv
dv/checkers/cqf_owd_chk.sv
dv/checkers/cqf_buf_flush_chk.sv
dv/checkers/cqf_flush_chk.sv
dv/checkers/cqf_event_bound_chk.sv
dv/checkers/cqf_xing_chk.sv
