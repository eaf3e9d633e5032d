[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 120
fault: mode bmc
fault: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices
fault: smtbmc yices

[script]
prove: read_slang -D FORMAL -D FORMAL_INDUCTION --top dmt_policy_formal -G TABLE_INDEX=1 -G SLOT_LENGTH=5 -G ENGINE_CYCLES=1 dmt_pkg.sv dmt_ram_sp.sv dmt_bundle_log.sv dmt_bundle_walk.sv dmt_bundle_ctrl.sv dmt_bundle_driver.sv dmt_seq_slot.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv dmt_policy_env.sv dmt_policy_formal.sv
~prove: read_slang -D FORMAL --top dmt_policy_formal -G TABLE_INDEX=1 -G SLOT_LENGTH=5 -G ENGINE_CYCLES=1 dmt_pkg.sv dmt_ram_sp.sv dmt_bundle_log.sv dmt_bundle_walk.sv dmt_bundle_ctrl.sv dmt_bundle_driver.sv dmt_seq_slot.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv dmt_policy_env.sv dmt_policy_formal.sv
prep -top dmt_policy_formal
# the log records and cancel bits become free values, as only their count
# sets the length of a walk
cutpoint w:u_env.u_driver.u_ctrl.u_log.ram_read_data w:u_env.u_driver.u_ctrl.u_log.log_walk_cancel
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
rtl/dmt_seq_slot.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/formal/dmt_policy_env.sv
dv/formal/dmt_policy_formal.sv
dv/formal/dmt_formal_ff_map.v
