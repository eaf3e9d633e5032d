rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_slot_arbiter.sv
rtl/dmt_lpm_level.sv
rtl/dmt_lpm_root_table.sv
rtl/dmt_lpm_result_table.sv
rtl/dmt_lpm_engine.sv
rtl/checkers/dmt_lpm_root_table_checker.sv
rtl/checkers/dmt_lpm_engine_checker.sv
-f dv/models.f
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_formal_tb_pkg.sv
dv/formal/dmt_lpm_root_env.sv
dv/formal/dmt_lpm_root_checker.sv
dv/formal/dmt_lpm_root_tb.sv
