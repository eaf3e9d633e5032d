rtl/dmt_pkg.sv
rtl/dmt_hash.sv
rtl/dmt_ram_sp.sv
rtl/dmt_slot_arbiter.sv
rtl/dmt_em_match.sv
rtl/dmt_acl_memory.sv
rtl/dmt_acl_stash.sv
rtl/dmt_acl_priority.sv
rtl/dmt_acl_control.sv
rtl/dmt_acl_engine.sv
rtl/checkers/dmt_acl_checker.sv
-f dv/models.f
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_formal_tb_pkg.sv
dv/formal/dmt_acl_flag_env.sv
dv/formal/dmt_acl_flag_checker.sv
dv/formal/dmt_acl_flag_tb.sv
