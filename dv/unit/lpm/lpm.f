rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_slot_arbiter.sv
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
rtl/checkers/dmt_lpm_checker.sv
rtl/checkers/dmt_lpm_space_checker.sv
rtl/checkers/dmt_lpm_cow_checker.sv
rtl/checkers/dmt_lpm_root_table_checker.sv
rtl/checkers/dmt_lpm_engine_checker.sv
rtl/checkers/dmt_buddy_checker.sv
-f dv/models.f
dv/unit/lpm/tb_lpm.sv
