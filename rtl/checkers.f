rtl/checkers/dmt_acl_checker.sv
rtl/checkers/dmt_acl_update_checker.sv
rtl/checkers/dmt_bundle_checker.sv
rtl/checkers/dmt_bundle_walk_checker.sv
rtl/checkers/dmt_cmd_rx_checker.sv
rtl/checkers/dmt_cpl_tx_checker.sv
rtl/checkers/dmt_csr_checker.sv
rtl/checkers/dmt_em_checker.sv
rtl/checkers/dmt_em_update_checker.sv
rtl/checkers/dmt_lpm_checker.sv
rtl/checkers/dmt_lpm_space_checker.sv
rtl/checkers/dmt_lpm_cow_checker.sv
rtl/checkers/dmt_lpm_root_table_checker.sv
rtl/checkers/dmt_lpm_engine_checker.sv
rtl/checkers/dmt_buddy_checker.sv
rtl/checkers/dmt_sequencer_checker.sv
rtl/checkers/dmt_update_checker.sv
