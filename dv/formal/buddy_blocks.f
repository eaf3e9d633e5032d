rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_buddy_bitmap.sv
rtl/dmt_buddy_pair.sv
rtl/dmt_buddy_alloc.sv
rtl/checkers/dmt_buddy_checker.sv
-f dv/models.f
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_formal_tb_pkg.sv
dv/formal/dmt_buddy_block_env.sv
dv/formal/dmt_buddy_block_checker.sv
dv/formal/dmt_buddy_block_tb.sv
