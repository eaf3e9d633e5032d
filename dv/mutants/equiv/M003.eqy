# the mutant changes the ready seen by the sub-unit only for table index 3,
# which no command loads: M003_index.sby and M003_decode.sby prove that the
# index is below EM_TABLES whenever the sub-unit is out of idle, which is when
# it uses ready.
# Here the router is proved equal for every index it can receive. Every router
# net but the index compares is matched, the bank request registers among
# them, so the ready's partition is the index decode over request_free and
# needs no induction over register state. The folded index and the per-table
# compares are left unmatched, because as cut points they would be free inputs
# of that partition and could select no table, which shows the default.
[gold]
read_slang rtl/dmt_pkg.sv rtl/dmt_upd_router.sv dv/mutants/equiv/M003_context.sv --top m003_context
prep -top m003_context
flatten
opt -purge

[gate]
!python3 dv/mutants/equiv/plant.py M003 gate
read_slang rtl/dmt_pkg.sv gate/dmt_upd_router.sv dv/mutants/equiv/M003_context.sv --top m003_context
prep -top m003_context
flatten
opt -purge

[match m003_context]
gold-nomatch table_index
gate-nomatch table_index
gold-nomatch u_router.g_table*.table_is_emupd
gate-nomatch u_router.g_table*.table_is_emupd

# the sat strategy sets every initial state undefined and also requires the
# gate's arbitrary initial register values to be defined, so its base case has
# no trace and a register partition can pass on its induction step alone. sby
# checks the base case from the initial state.
[strategy sby]
use sby
depth 5
