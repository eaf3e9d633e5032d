[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 26
fault: mode bmc
fault: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D FORMAL_INDUCTION --top dmt_buddy_block_formal -G LEAVES=16 -G ORDER_MAX=4 dmt_pkg.sv dmt_lpm_pkg.sv dmt_buddy_bitmap.sv dmt_buddy_pair.sv dmt_buddy_alloc.sv dmt_buddy_block_env.sv dmt_buddy_block_formal.sv
~prove: read_slang -D FORMAL --top dmt_buddy_block_formal -G LEAVES=16 -G ORDER_MAX=4 dmt_pkg.sv dmt_lpm_pkg.sv dmt_buddy_bitmap.sv dmt_buddy_pair.sv dmt_buddy_alloc.sv dmt_buddy_block_env.sv dmt_buddy_block_formal.sv
prep -top dmt_buddy_block_formal
async2sync
opt -fast
dffunmap
techmap -map dmt_formal_ff_map.v
opt_clean

[files]
rtl/dmt_pkg.sv
rtl/dmt_lpm_pkg.sv
rtl/dmt_buddy_bitmap.sv
rtl/dmt_buddy_pair.sv
rtl/dmt_buddy_alloc.sv
dv/formal/dmt_buddy_block_env.sv
dv/formal/dmt_buddy_block_formal.sv
dv/formal/dmt_formal_ff_map.v
