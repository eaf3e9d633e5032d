[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 9
fault: mode bmc
fault: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices
fault: smtbmc yices

[script]
read_slang -D FORMAL --top dmt_acl_flag_formal -G MASKS_USED=2 -G WAYS_USED=2 -G STASH_USED=2 -G PRIORITY_BITS=2 -G VALUE_W=1 dmt_pkg.sv dmt_hash.sv dmt_ram_sp.sv dmt_slot_arbiter.sv dmt_em_match.sv dmt_acl_memory.sv dmt_acl_stash.sv dmt_acl_priority.sv dmt_acl_control.sv dmt_acl_engine.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv dmt_formal_pkg.sv dmt_acl_flag_env.sv dmt_acl_flag_formal.sv
# The 256-bucket memories are cut, ahead of the first pass over them, and
# the environment returns the zero bucket that every lookup reads. The
# memory clear is cut as well, so that the table opens at once.
cutpoint w:u_env.u_engine.g_memory*.u_memory.ram_read_data w:u_env.u_engine.u_control.init_done
opt_clean
prep -top dmt_acl_flag_formal
async2sync
opt -fast
dffunmap
techmap -map dmt_formal_ff_map.v
opt_clean

[files]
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
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_acl_flag_env.sv
dv/formal/dmt_acl_flag_formal.sv
dv/formal/dmt_formal_ff_map.v
