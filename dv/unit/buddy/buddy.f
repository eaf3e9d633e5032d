rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_buddy_alloc.sv
-f dv/models.f
dv/unit/buddy/tb_buddy.sv
