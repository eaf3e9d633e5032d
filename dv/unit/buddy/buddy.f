rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_buddy_bitmap.sv
rtl/dmt_buddy_pair.sv
rtl/dmt_buddy_alloc.sv
-f dv/models.f
rtl/checkers/dmt_buddy_checker.sv
dv/unit/buddy/tb_buddy.sv
