[tasks]
prove controller
cover controller bounded
fault controller bounded
walk ring
walk_cover ring

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24
fault: mode bmc
fault: depth 112
walk: mode prove
walk: depth 3
walk_cover: mode cover
walk_cover: depth 14

[engines]
prove: smtbmc yices
cover: smtbmc yices
fault: abc bmc3
ring: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D FORMAL_INDUCTION --top dmt_bundle_gen_formal dmt_pkg.sv dmt_ram_sp.sv dmt_bundle_log.sv dmt_bundle_walk.sv dmt_bundle_ctrl.sv dmt_bundle_driver.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv dmt_bundle_gen_env.sv dmt_bundle_gen_formal.sv
bounded: read_slang -D FORMAL --top dmt_bundle_gen_formal dmt_pkg.sv dmt_ram_sp.sv dmt_bundle_log.sv dmt_bundle_walk.sv dmt_bundle_ctrl.sv dmt_bundle_driver.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv dmt_bundle_gen_env.sv dmt_bundle_gen_formal.sv
walk: read_slang -D FORMAL -D FORMAL_INDUCTION --top dmt_bundle_walk_formal dmt_pkg.sv dmt_bundle_walk.sv dmt_bundle_walk_formal.sv
walk_cover: read_slang -D FORMAL --top dmt_bundle_walk_formal dmt_pkg.sv dmt_bundle_walk.sv dmt_bundle_walk_formal.sv
controller: prep -top dmt_bundle_gen_formal
ring: prep -top dmt_bundle_walk_formal
# the log records and cancel bits become free values: the properties are
# about timing only, and 1,024 records are too many to keep
controller: cutpoint w:u_env.u_driver.u_ctrl.u_log.ram_read_data w:u_env.u_driver.u_ctrl.u_log.log_walk_cancel
opt_clean
async2sync
memory_map
opt -fast
techmap
opt -fast
dffunmap
techmap -map dmt_formal_ff_map.v
opt_clean

[files]
rtl/dmt_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_bundle_log.sv
rtl/dmt_bundle_walk.sv
rtl/dmt_bundle_ctrl.sv
dv/formal/dmt_bundle_driver.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/formal/dmt_bundle_gen_env.sv
dv/formal/dmt_bundle_gen_formal.sv
dv/formal/dmt_bundle_walk_formal.sv
dv/formal/dmt_formal_ff_map.v
