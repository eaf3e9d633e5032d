# the mutant changes first_way() only for a memory with no free way, and such a
# way is taken only when no memory has a free way, when the rule goes to the
# stash. It then stays in target_way_q and reaches the ports only as the way
# enable of later requests. The router loads the enable of the update unit only
# with a write of the update unit, whose way is a free or matched way and so the
# same in both designs, because a walk write loads no memory register of a table
# while the update unit selects one of its memories (aclupd_table_idle). The
# memories use the enable only on writes (M023_lanes.sby, M023_write.sby), so
# the context compares the enable masked by the write bit.
# The captured free way, the chosen way, target_way_q and the registered enable
# differ and are left unmatched. The partitions that hold those registers take
# the state machine, the free-way classes and the load terms of the router from
# the gold design, which the same run proves equal. The walk and memory inputs
# stay free.
# The proof runs at 2 memories, 2 masks, 4 stash slots and 64-bit keys, which
# shrink.py writes into a copy of the package. The mutated default is a way
# index, so it depends on ACL_WAYS alone, which keeps its full value as does the
# bucket width. Memories, masks and stash slots are lanes of the same logic, and
# the key is data that the way index never reaches. The stash keeps 4 slots
# because the router takes the way of a walk write from the low bits of its
# slot. At full size the partition step of eqy had not ended after 3,000 s on
# three jobs.
[gold]
!python3 dv/mutants/equiv/shrink.py gold_package ACL_MASKS=2 ACL_MASK_INDEX_W=1 ACL_MEMORIES=2 ACL_MEMORY_INDEX_W=1 ACL_STASH=4 ACL_KEY_W=64
read_slang gold_package/dmt_pkg.sv rtl/dmt_hash.sv rtl/dmt_em_match.sv rtl/dmt_acl_slot_check.sv rtl/dmt_acl_router.sv rtl/dmt_acl_update.sv dv/mutants/equiv/M023_context.sv --top m023_context
prep -top m023_context
flatten
opt -purge

[gate]
!python3 dv/mutants/equiv/plant.py M023 gate
!python3 dv/mutants/equiv/shrink.py gate ACL_MASKS=2 ACL_MASK_INDEX_W=1 ACL_MEMORIES=2 ACL_MEMORY_INDEX_W=1 ACL_STASH=4 ACL_KEY_W=64
read_slang gate/dmt_pkg.sv rtl/dmt_hash.sv rtl/dmt_em_match.sv gate/dmt_acl_slot_check.sv rtl/dmt_acl_router.sv rtl/dmt_acl_update.sv dv/mutants/equiv/M023_context.sv --top m023_context
prep -top m023_context
flatten
opt -purge

[match m023_context]
gold-nomatch u_update.u_slot_check.free_way_q
gate-nomatch u_update.u_slot_check.free_way_q
gold-nomatch u_update.free_way
gate-nomatch u_update.free_way
gold-nomatch u_update.target_way_q
gate-nomatch u_update.target_way_q
gold-nomatch u_update.u_router.aclupd_router_req_way_enable
gate-nomatch u_update.u_router.aclupd_router_req_way_enable
gold-nomatch u_update.u_router.next_way_enable
gate-nomatch u_update.u_router.next_way_enable
gold-nomatch u_update.u_router.request_way_enable_q
gate-nomatch u_update.u_router.request_way_enable_q

[collect m023_context]
join write_way_enable
join u_update.found_entry_q
join upd_acl_mask_value
join u_update.command_q
join u_update.g_hash.*
# the wide entry buses as one partition each, as sby pays a start-up for each
join u_update.table_rsp_entries
join upd_acl_req_entry
join u_update.u_router.walk_buffer_next
join u_update.u_router.walk_entry
join upd_acl_stash_entry
join acl_upd_log_record
join u_update.u_router.aclupd_router_req_entry

[partition m023_context]
amend fetch_way
amend u_update.state_q
amend u_update.command_req_valid
amend u_update.u_router.aclupd_router_req_write
amend u_update.u_router.aclupd_router_stash_write
amend u_update.write_accept
amend u_update.u_router.aclupd_select
amend u_update.u_router.request_load
amend u_update.u_router.next_write
amend u_update.u_router.aclupd_load
amend u_update.u_router.walk_load
amend u_update.u_router.aclupd_table_idle
amend u_update.u_router.aclupd_stash_select
amend upd_acl_req_write
amend u_update.any_free
amend u_update.free_memory
amend u_update.u_slot_check.best_class
amend u_update.u_slot_check.free_class_q
amend u_update.u_slot_check.aclupd_check_capture
amend u_update.u_slot_check.aclupd_check_clear

# the sat strategy never fails its base case, so a register partition can pass
# on the induction step alone. sby checks the base case from the initial state
[strategy sby]
use sby
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
pin m023_context.write_way_enable
pin m023_context.fetch_way
pin m023_context.u_update.table_rsp_entries
pin m023_context.u_update.table_stash
