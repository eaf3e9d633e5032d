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
rtl/dmt_acl_router.sv
rtl/dmt_acl_slot_check.sv
rtl/dmt_acl_update.sv
rtl/checkers/dmt_acl_checker.sv
rtl/checkers/dmt_acl_update_checker.sv
-f dv/models.f
dv/unit/acl/tb_acl.sv
