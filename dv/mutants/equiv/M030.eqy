# stash_used of the two table slots past the last table is never read, because
# the register decode sends those offsets to no target, so the decode and the
# read mux are proved together from the address
[gold]
read_slang rtl/dmt_pkg.sv rtl/dmt_csr.sv --top dmt_csr
prep -top dmt_csr

[gate]
!python3 dv/mutants/equiv/plant.py M030 gate
read_slang rtl/dmt_pkg.sv gate/dmt_csr.sv --top dmt_csr
prep -top dmt_csr

[match dmt_csr]
gold-nomatch stash_used*
gate-nomatch stash_used*
gold-nomatch read_decode*
gate-nomatch read_decode*
gold-nomatch read_data*
gate-nomatch read_data*

# the bits of each net in one partition, because sby pays a start-up per
# partition and the unit splits into some 1,500 bit partitions otherwise
[collect dmt_csr]
join *

# the sat strategy never fails its base case, so a register partition can pass
# on the induction step alone. sby checks the base case from the initial state
[strategy sby]
use sby
depth 5
