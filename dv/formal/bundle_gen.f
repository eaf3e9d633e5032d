rtl/dmt_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_bundle_log.sv
rtl/dmt_bundle_walk.sv
rtl/dmt_bundle_ctrl.sv
rtl/checkers/dmt_bundle_checker.sv
rtl/checkers/dmt_bundle_walk_checker.sv
-f dv/models.f
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_formal_tb_pkg.sv
dv/formal/dmt_bundle_driver.sv
dv/formal/dmt_bundle_gen_env.sv
dv/formal/dmt_bundle_gen_checker.sv
dv/formal/dmt_bundle_gen_tb.sv
