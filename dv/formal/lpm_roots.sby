[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
fault: mode bmc
fault: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices
fault: smtbmc yices

[script]
read_slang -D FORMAL --top dmt_lpm_root_formal -G ROOTS_USED=2 dmt_pkg.sv dmt_lpm_pkg.sv dmt_ram_sp.sv dmt_slot_arbiter.sv dmt_lpm_level.sv dmt_lpm_root_table.sv dmt_lpm_result_table.sv dmt_lpm_engine.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram_256x128.sv fakeram_256x64.sv dmt_formal_pkg.sv dmt_lpm_root_env.sv dmt_lpm_root_formal.sv
# The node clear takes 2,048 cycles, so the end of the clear becomes a free
# value, which the harness holds once it rises after the used roots. The root
# RAM's read data is cut and the harness gives it from its own copy of the
# pointers written. The levels, the result memory and the RAM macros lie
# outside the properties and go before the first pass.
cutpoint w:u_env.u_engine.u_root.init_done
cutpoint w:u_env.u_engine.u_root.root_read_data
opt_clean
prep -top dmt_lpm_root_formal
async2sync
opt -fast
dffunmap
techmap -map dmt_formal_ff_map.v
opt_clean

[files]
rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_ram_sp.sv
rtl/dmt_slot_arbiter.sv
rtl/dmt_lpm_level.sv
rtl/dmt_lpm_root_table.sv
rtl/dmt_lpm_result_table.sv
rtl/dmt_lpm_engine.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram7_256x34.sv
dv/models/fakeram7_64x256.sv
dv/models/fakeram_256x128.sv
dv/models/fakeram_256x64.sv
dv/formal/dmt_formal_pkg.sv
dv/formal/dmt_lpm_root_env.sv
dv/formal/dmt_lpm_root_formal.sv
dv/formal/dmt_formal_ff_map.v
