rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_hash.sv
rtl/dmt_ram_sp.sv
rtl/dmt_slot_arbiter.sv
rtl/dmt_em_match.sv
rtl/dmt_em_stash.sv
rtl/dmt_em_compare.sv
rtl/dmt_em_engine.sv
rtl/dmt_em_bucket_check.sv
rtl/dmt_em_cuckoo_path.sv
rtl/dmt_em_update.sv
rtl/dmt_acl_memory.sv
rtl/dmt_acl_stash.sv
rtl/dmt_acl_priority.sv
rtl/dmt_acl_control.sv
rtl/dmt_acl_engine.sv
rtl/dmt_acl_router.sv
rtl/dmt_acl_slot_check.sv
rtl/dmt_acl_update.sv
rtl/dmt_lpm_level.sv
rtl/dmt_lpm_root_table.sv
rtl/dmt_lpm_result_table.sv
rtl/dmt_lpm_engine.sv
rtl/dmt_buddy_bitmap.sv
rtl/dmt_buddy_pair.sv
rtl/dmt_buddy_alloc.sv
rtl/dmt_lpm_cow.sv
rtl/dmt_lpm_walk.sv
rtl/dmt_lpm_space.sv
rtl/dmt_lpm_copy.sv
rtl/dmt_lpm_plan.sv
rtl/dmt_lpm_update.sv
rtl/dmt_upd_router.sv
rtl/dmt_em_maint.sv
rtl/dmt_upd_command.sv
rtl/dmt_upd_status.sv
rtl/dmt_update_engine.sv
rtl/checkers/dmt_em_checker.sv
rtl/checkers/dmt_em_update_checker.sv
rtl/checkers/dmt_acl_checker.sv
rtl/checkers/dmt_acl_update_checker.sv
rtl/checkers/dmt_lpm_checker.sv
rtl/checkers/dmt_lpm_space_checker.sv
rtl/checkers/dmt_lpm_root_table_checker.sv
rtl/checkers/dmt_lpm_engine_checker.sv
rtl/checkers/dmt_buddy_checker.sv
-f dv/models.f
rtl/checkers/dmt_update_checker.sv
dv/unit/update/upd_bundle_model.sv
dv/unit/update/tb_update.sv
