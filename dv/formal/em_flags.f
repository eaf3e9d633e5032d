rtl/dmt_pkg.sv
rtl/dmt_hash.sv
rtl/dmt_ram_sp.sv
rtl/dmt_slot_arbiter.sv
rtl/dmt_em_match.sv
rtl/dmt_em_stash.sv
rtl/dmt_em_compare.sv
rtl/dmt_em_engine.sv
rtl/checkers/dmt_em_checker.sv
-f dv/models.f
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_formal_tb_pkg.sv
dv/formal/dmt_em_flag_env.sv
dv/formal/dmt_em_flag_checker.sv
dv/formal/dmt_em_flag_tb.sv
