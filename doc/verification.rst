Dolomite-MAT verification plan
==============================

Dolomite-MAT is verified at the ports of ``dmt_top`` against a
transaction-level reference model written from the interface specification,
and unit by unit in benches of their own. Every row of the test list is a
testbench top, a file list, a seed and plusargs, and passes only when its
checker found no error and the test ran to its end.

Top-level testbench
-------------------

The top-level testbench (top ``tb``, file list ``dv/tb/top.f``) drives the
header vector, the command stream, the completion ready and the AXI4-Lite
master, each with random gaps, stalls and back-pressure. Its scoreboard pairs
every accepted key with the result 96 cycles later and compares the result
with the model's prediction for the generation that the key entered under.
Every completion is compared with the statuses that the specification allows
in the model's bundle state, and with the committed generation. Registers are
read at random and compared where the model knows their value, and in full
when the block is quiet. Dropped keys, resets in the middle of any activity
and the reset-time outputs are checked in every test.

Unit benches
------------

======================  ==============================================  ============================================
unit                    rows                                            checked against
======================  ==============================================  ============================================
host interface          host_s1, host_x                                 beat counts, bad commands and completion
                                                                        order
registers               csr_s1, csr_x, regs_header                      register map, RW1C, strobes, SLVERR and the
                                                                        C register header
exact-match engine      em_engine_s1, em_engine_s2, em_engine_x         lookups of both banks and the stash
update engine           upd_protocol, upd_protocol_s2, upd_protocol_x,  statuses, table contents and lookups of a
                        upd_stash, upd_path, upd_random, upd_random_x,  model of every table
                        upd_fill, upd_fill_t4, upd_acl, upd_acl_s2,
                        upd_acl_random, upd_acl_random_s2,
                        upd_acl_random_x, upd_route, upd_route_s2,
                        upd_route_random, upd_route_random_s2,
                        upd_route_random_x
ACL engine              acl_s1, acl_x                                   priority, rule id and mask order, capacity
route table             lpm_s1, lpm_churn, lpm_x, and lpm_capacity4     longest prefix per VRF and family, capacity
                        and lpm_capacity6 in ``make capacity``
buddy allocator         buddy_l0, buddy_level, buddy_result,            a leaf model: bases, alignment, merges,
                        buddy_result_x                                  exhaustion and free counts
bundle controller       bundle_s1, bundle_s2, bundle_x                  states, commit point and walks
sequencer               seq_s1, seq_s2, seq_x                           slot order and latency
key builder             kb_s1, kb_s2                                    key selects and metadata bytes
formal properties       formal_em_flags, formal_em_flags_x,             the properties of the formal proofs, in
                        formal_bundle_gen, formal_bundle_gen_x,         simulation (see the document "Formal
                        formal_acl_flags, formal_acl_flags_x,           proofs")
                        formal_lpm_roots, formal_lpm_roots_x,
                        formal_miss_policy, formal_miss_policy_x
======================  ==============================================  ============================================

Rows ending in ``_x`` start one module from a random state, which the
simulator gives and Verilator does not.

Features
--------

The rows below are the top-level rows that show each feature. Every top-level
row also checks the result of every key, the 96-cycle latency and every
completion, so these checks are not repeated in the table.

=============================================  ===========================================  ===========================
feature                                        rows                                         bins
=============================================  ===========================================  ===========================
walk, gotos, metadata writes, deciding table   top_smoke, top_random_traffic,               ``goto.*``, ``decision.*``
                                               top_random_traffic_s2
miss policies drop, goto and punt              top_smoke, top_random_traffic, top_acl       ``miss_policy.*``
exact match in tables 0, 2 and 4               top_smoke, top_full_rate, top_churn          ``occupancy.*``
ACL match and winner order                     top_acl, top_acl_mix                         ``acl_winner.*``
ACL placement and capacity                     top_acl_capacity, top_acl_capacity_spread,   ``stash.acl_*``
                                               top_acl_layout
longest prefix match, IPv4 and IPv6            top_route_mix, top_route_cover               ``route_ipv4.*``,
                                                                                            ``route_ipv6.*``
key selects and layout commands                top_layout, top_acl_layout,                  ``status.busy``
                                               top_layout_back_to_back
bundles with commit, abort and failure         top_failed_bundles, top_random_traffic,      ``bundle_end.*``
                                               top_walk_commit, top_walk_abort,
                                               top_walk_fail, top_walk_stall
completion statuses                            top_failed_bundles, top_acl, top_layout,     ``status.*``
                                               top_route_exhaust
commit point                                   top_commit_timing, top_route_commit,         ``commit_offset.*``
                                               top_commit_point_* (five rows)
next OPEN within 2N + 256 cycles               top_reopen, top_reopen_acl,
                                               top_trie_reopen, top_route_reopen,
                                               top_sweep_reopen
ABORT and next OPEN under paced keys           top_walk_pace_acl,
                                               top_walk_pace_acl_spacing,
                                               top_walk_pace_exact,
                                               top_walk_pace_exact_t0, _t2, _t4,
                                               top_walk_pace_route,
                                               top_walk_pace_1024,
                                               top_walk_pace_exact_t0_1024,
                                               _t2_1024, _t4_1024 and
                                               top_walk_pace_route_1024
                                               (``dv/tests_long.list``)
route table free space and the delete reserve  top_trie_level_full, top_trie_grow_abort,
                                               top_trie_all_roots,
                                               top_trie_failed_first_order,
                                               top_route_pressure_edge,
                                               top_route_pressure_race,
                                               top_route_pressure_fragment,
                                               top_trie_history_short,
                                               top_trie_shrink_regrow and top_trie_history
                                               (``dv/tests_long.list``)
one key every second cycle with no drop        top_full_rate
overrun of keys closer than two cycles         top_overrun, top_counters
completion back-pressure                       top_completion_backpressure
registers, counters and interrupts             top_registers, top_counters, regs_header
counter timing                                 top_counters, top_counters_cycle,
                                               top_counters_disposition
reset and initialization time                  top_reset, top_reset_walks,
                                               top_reset_walks_cuckoo
fill to 90% with no failed insert              top_fill_t0, top_fill_t4                     ``occupancy.fill``
admission limit and replacement                top_replacement_bound                        ``occupancy.at_limit``
=============================================  ===========================================  ===========================

Corner cases
------------

=================================================  ========================================  ===================================
corner case                                        rows                                      bins
=================================================  ========================================  ===================================
commit in the cycle a key enters                   top_commit_point_*, top_commit_timing     ``commit_offset.t``
keys at t-1, t+3 (old set) and t+4 (new set)       top_commit_point_*, top_commit_timing     ``commit_offset.t_minus_1``,
                                                                                             ``commit_offset.t_plus_3``,
                                                                                             ``commit_offset.t_plus_4``
delete and re-add of one key in a bundle           top_delete_readd, top_route_mix           ``bundle_edit.delete_then_add``
add then delete of one key in a bundle             top_delete_readd                          ``bundle_edit.add_then_delete``
insert whose kick chain overflows the stash        top_stash_overflow                        ``stash.exact_full``,
                                                                                             ``exact_add.full_below_limit``
insert over a cuckoo path of 1 to 16 moves         upd_path, top_cuckoo_path                 ``cuckoo_path.moves_*``,
                                                                                             ``cuckoo_path.longest``
insert that finds no path of at most 16 moves      upd_path, top_cuckoo_path                 ``cuckoo_path.overflow_*``
ACL add with its buckets and the stash full        top_acl_stash_full                        ``stash.acl_full``
third copy of a route array with two blocks free   top_route_pressure_edge                   ``status.no_resources``
delete on the reserve block, and one past it       top_route_pressure_edge
bundle behind the release of a reserve block       top_route_pressure_race
copy that needs a block larger than any free one   top_route_pressure_fragment
removal of a covering prefix                       top_route_cover                           ``route_delete.covering``
removal of the default route                       top_route_cover                           ``route_delete.default``
abort after a trie copy has been half written      top_route_mix, top_trie_grow_abort        ``route_abort.behind_operation``,
                                                                                             ``route_abort.after_changes``
failure, then COMMIT or ABORT                      top_failed_bundles                        ``bundle_end.failed_commit``,
                                                                                             ``bundle_end.failed_abort``
1,025th operation of a bundle                      top_failed_bundles                        ``status.log_full``
route table out of nodes                           top_route_exhaust                         ``status.no_resources``
OPEN or layout command during a walk               top_layout, top_sweep_reopen
reset in a cuckoo move, walk, transfer or copy     top_reset_walks, top_reset_walks_cuckoo
INT_STATUS event and clear in one cycle            top_registers
=================================================  ========================================  ===================================

ACL stash
---------

``top_acl_stash_full`` gives mask 0 of table 1 memories 0 and 1 and mask 1
memory 2, and builds rules from the bucket hash so that the rules of each
mask share one candidate bucket in each of its memories. Eight rules fill
both buckets of mask 0 and four the bucket of mask 1, and every later rule
of either group goes to the stash they share. The model places each add by
the rule of the specification and names the add that finds no way and no
stash slot, which must complete TABLE_FULL. A delete of a committed stash
rule in the same bundle does not free its slot, because the committed set
still holds the rule until the sweep. Keys of every rule are presented
before, during and after each bundle. ``STASH_USED(1)`` is compared with
the model at rest and read at 16 inside the bundle that fills it.

Route table pressure
--------------------

The ``top_route_pressure_*`` rows fill level 3 of the route table with five
child arrays of 140 children, each in a block of 256 nodes. Each array is
grown in bundles through every block size, one new block per bundle, so
that a free block of the next size exists wherever the earlier blocks were
placed. At rest level 3 then holds only blocks of 256 and has 512 nodes
free, which are two aligned blocks of 256. An operation that needs such a
block therefore fails with NO_RESOURCES exactly when the free count is
below 256, and this is what the rows predict. The other memories keep far
more free space than any bundle of these rows needs. Every free count is
compared at rest with the count derived from the committed routes, and
``LPM_FREE_NODES(3)`` is read inside a bundle once a later command has
started.

=========  ==========================================================================
part       bundles and the outcome required
=========  ==========================================================================
edge       Adds into three arrays: two copies fit and the third fails. A delete and
           re-add in three arrays: two deletes take the free blocks, the third the
           reserve block, and each re-add is edited in place. Four deletes: the fourth
           fails. Two copies that fill level 3 and commit.
race       An array of two nodes and its reserve block are added, and arrays of one node
           (singles, in VRFs 100 and up so that the arrays above them stay small) fill
           the rest of level 3. A commit, an abort or a failed bundle then removes the
           last array of two, with an OPEN right behind its end. The first operation
           behind the OPEN grows a single to two nodes, which needs both free blocks of
           two, one of them the reserve block released after the walk or the rollback,
           and must complete OK. A second single grown in the same bundle must fail.
           From round 7 the first operation is delayed by 2 more cycles each round.
fragment   Single-child arrays fill level 3 (free count 0), and every other one is
           deleted to leave 255 free nodes in blocks of one. A copy then fails. One
           more single is deleted, and a copy with 256 nodes free must complete with
           the outcome of the model's placement, which is NO_RESOURCES because the free
           nodes are not one aligned block. With every single gone two copies fit.
=========  ==========================================================================

``top_route_pressure_race`` checks the outcome of the allocation behind the
release and the counts after it. It has not been run on a design that
allocates before the release is done, so it is not shown to fail on one.

Counter timing
--------------

``top_counters`` reads the four port counters and the 18 table counters
under traffic. A read of ``OVERRUN_COUNT``, ``RESULT_COUNT``,
``DROP_COUNT`` or ``PUNT_COUNT`` must give exactly the events seen at the
ports up to two cycles before the read, and a read of a table counter any
count between the packets whose results have left and those that have
entered. Reads accepted 0, 1 and 2 cycles after a dropped key and after a
result check the boundary of ``OVERRUN_COUNT`` and ``RESULT_COUNT``.
``COMMIT_COUNT``, ``ABORT_COUNT`` and ``FAIL_COUNT`` are not among these
reads.

``top_counters_cycle`` runs the same traffic, sets every miss policy to goto
the next table, and then checks the boundary of the table counters with
lone keys, one for every read. For each of the 18 table counters it reads
the counter one and two cycles after a key's result, and compares both reads
with the model's count, which includes the key in the second read only. The
key is chosen from the model's prediction so that it executes the table
and, for ``HIT_COUNT`` or ``MISS_COUNT``, hits or misses there. A design that
counted the key one cycle early fails the first read, and one that counted
it one cycle late fails the second. The row then searches for the first read
that includes a key and prints it. On the present design (``make test``)
that read comes two cycles after the result for every table counter. An
earlier revision counted a packet as it executed each table, 86, 74, 64, 31,
18 and 6 cycles before its result for tables 0 to 5, and failed the row.

``top_counters_disposition`` runs the same traffic and then checks the
boundary of ``DROP_COUNT`` and ``PUNT_COUNT``. For each table in turn it
commits a drop policy, and then a punt policy, on that table with every other
miss policy set to goto the next table, and draws keys that the model
predicts to end with that disposition at that table. Every read has fresh
keys. A lone key is read one cycle before its result, in the cycle of its
result, and one, two and three cycles after it. Two keys two cycles apart
are read zero, one and two cycles after the second result, so a read in the
cycle of a counted result must already include the result two cycles before
it. The expected value is the model's count before the keys plus the keys
whose result is at least two cycles before the read, and each of the 96 reads
must give exactly that value. A design that counted a result one cycle early
fails the read one cycle after it, and one that counted it one cycle late
fails the read two cycles after it. The row then searches for the first read
that includes a lone key and prints it. On the present design
(``make test``) that read comes two cycles after the result for both
counters and every deciding table.

Walks under paced keys
----------------------

The ``top_walk_pace_*`` rows time the rollback and the sweep of bundles of
one record kind while keys arrive at a fixed spacing of 2 to 7 cycles, at
random spacings of 2 and 3 cycles (``mix``), or not at all (``none``). The
keys run without a break from the first operation of a bundle to the end of
its walk, and the result of every key is checked as in every row. For each
kind, size N and spacing a row sends three bundles: N adds closed by ABORT,
N new adds closed by COMMIT, and the deletes of those adds closed by COMMIT.
An OPEN is queued right behind every closing command, which is sent only
when every operation of its bundle has completed OK, and the completion
stream is always ready. The ABORT is timed from its transfer to its
completion against 2N + 64, and the OPEN behind a COMMIT from the transfer
of the COMMIT to the OPEN's completion against 2N + 256, as the interface
specification gives them (section Commit point). Exact-match adds go to
tables 0, 2 and 4 in turn, except in the rows named for one table, whose
adds all go to that table. Their keys are not placed to hit an earlier
table, and the earlier tables hold no entries, so each of them misses and
its reset miss policy leads the key on. Such a row fails unless the model
counts every key as executing the table (its lookup count equal to that of
table 0, which every packet executes), and the register check holds the
block's counts to the model's. ACL adds go to mask 0 of table 1, which
compares every key bit and owns memories 0 to 11, with random priorities and
rule ids. Routes are spread over 16 VRFs and both families. Every walk is
printed on a ``MEASURE walk_pace`` line with its kind, N, spacing, cycles
and bound.

============================  ============  ==========  ==========================
row                           records       N           key spacings
============================  ============  ==========  ==========================
top_walk_pace_acl             ACL           300, 1,024  3, mix, 2
top_walk_pace_acl_spacing     ACL           300         4, 5, 6, 7, none
top_walk_pace_exact           exact match   300         2 to 7, mix, none
top_walk_pace_exact_t0        exact match,  300         2 to 7, mix, none
                              table 0
top_walk_pace_exact_t2        exact match,  300         2 to 7, mix, none
                              table 2
top_walk_pace_exact_t4        exact match,  300         2 to 7, mix, none
                              table 4
top_walk_pace_route           route         300         2 to 7, mix, none
top_walk_pace_1024            ACL, exact    1,024       2 to 7, mix, none
                              match                     (``dv/tests_long.list``)
top_walk_pace_exact_t0_1024   exact match,  1,024       2 to 7, mix, none
                              table 0                   (``dv/tests_long.list``)
top_walk_pace_exact_t2_1024   exact match,  1,024       2 to 7, mix, none
                              table 2                   (``dv/tests_long.list``)
top_walk_pace_exact_t4_1024   exact match,  1,024       2 to 7, mix, none
                              table 4                   (``dv/tests_long.list``)
top_walk_pace_route_1024      route         1,024       2 to 7, mix, none
                                                        (``dv/tests_long.list``)
============================  ============  ==========  ==========================

Routes share four first bytes, and in bundles of more than 300 they are at
most 24 bits long. Each route operation can leave a block in every memory
until its bundle ends. With random first bytes a bundle of 1,024 adds failed
with NO_RESOURCES, and with lengths up to 64 bits a bundle of 1,024 deletes
did, as the model predicted.

ACL walks and exact-match walks over tables 0, 2 and 4 in turn take the
same time at every spacing and with no keys, and route walks stay within the
ranges of the table (``make test``, and ``make test
TESTS_LIST=dv/tests_long.list`` for N = 1,024):

====================  ===========================  ================================
records               ABORT, N = 300 / 1,024       next OPEN, N = 300 / 1,024
====================  ===========================  ================================
ACL                   613 / 2,061                  714 / 2,162
exact match in turn   314 / 1,038                  415 / 1,139
route                 597 to 606 / 1,667 to 1,711  after adds 450 to 460 /
                                                   1,361 to 1,380, after deletes
                                                   698 to 710 / 1,749 to 1,814
bound                 664 / 2,112                  856 / 2,304
====================  ===========================  ================================

Walk writes to one exact-match bank take only the cycles that the lookups of
their table leave free, so the walks of the rows named for one table slow
down as the keys come closer. The table gives the range over tables 0, 2 and
4 of ``top_walk_pace_exact_t0``, ``_t2`` and ``_t4`` (``make test``, N = 300)
and of their ``_1024`` forms (``make test TESTS_LIST=dv/tests_long.list``),
one seed each, and for the next OPEN the range over the commits of adds and
of deletes. At N = 1,024 table 0 is the quickest at spacings 2 and 3 (1,991
and 1,483 for the ABORT). A rollback of adds that all land in one bank takes
2N + 13 cycles under a key every second cycle, the slowest walk measured.

=======  ===========  ===============  =============  ===============
keys     ABORT,       ABORT,           next OPEN,     next OPEN,
every    N = 300      N = 1,024        N = 300        N = 1,024
=======  ===========  ===============  =============  ===============
2        613          1,991 to 2,061   713            2,071 to 2,161
3        463          1,483 to 1,549   564            1,602 to 1,650
4        413          1,359 to 1,379   513 to 514     1,442 to 1,479
5        388 to 389   1,274 to 1,293   489 to 490     1,374 to 1,395
6        373 to 374   1,229 to 1,243   474 to 475     1,325 to 1,344
7        363 to 364   1,197 to 1,208   464 to 465     1,291 to 1,310
mix      506 to 513   1,660 to 1,716   610 to 619     1,767 to 1,829
none     314          1,038            415            1,139
bound    664          2,112            856            2,304
=======  ===========  ===============  =============  ===============

Layout commands at the end of a sweep
-------------------------------------

The ``top_layout_sweep_end_*`` rows commit one ACL rule of table 1, delete
it in the next bundle and send a KEY_SELECT, ACL_MASK or ACL_OWNER of table 1
right behind the COMMIT at every offset from 90 to 140 cycles after its
acceptance. One offset puts the command into the cycle in which the sweep's
only write reaches the ACL router, so the command is judged while that write
is still on its way to the memory. The table is empty after the sweep, and
the model expects OK at every offset.

Layout commands back to back
----------------------------

The ``top_layout_back_to_back`` row sends ACL_MASK and ACL_OWNER of ACL
table 1 or 5 with no idle beat before the OPEN and the ACL_ADDs that use them,
while the completion stream is always ready. A mask gets a new value and its
first memory right before its adds, and a memory moves to another mask right
before adds under the new owner and under the mask that lost it. Two
ACL_OWNER commands of one memory follow each other, so that the second is
judged on the owner that the first gave: BUSY after a mask that holds rules,
OK after an empty one. Every add must complete OK, and one key for each rule
must hit it. Each of the eight rounds draws its memories and masks from the
seed and clears the table's rules and layout at its end.

Reserve release race
--------------------

The ``top_trie_release_race*`` rows commit a bundle that leaves a block size
of one memory (level 2, the results or level 7, in turn) with no array, and
queue an OPEN right behind the COMMIT, so that the bundle behind it meets the
release of the reserve blocks that the committed set no longer needs. The
same bundle deletes whole arrays of 9, 17, 33 and 65 entries in that memory,
so that the reserve blocks of 16 to 128 are released after the one of 8 and
the release outlasts the walk. The bundle behind the OPEN is empty and
aborted (``race=abort``), grows the shrunk array and the array of 65 again
and is aborted (``race=operation``), or fails on the delete of an absent
route, with the same growth in every second round (``race=failed``). The
stagger row sends the first operation 2 more cycles after the OPEN
completes in each round.

While the race runs, the free count of that memory is read in every second
cycle. Every read taken from the cycle in which the OPEN completes up to the
first route add behind it, and from the cycle in which the closing command
completes on, must equal the count derived from the committed routes. The
free counts of every memory are compared with the derived ones at rest
after the closing command and again 5,000 cycles later.

The rows were run against the deliberate test bug ``interlock_release`` of
``dv/mutants/faults.tsv``, which hides the release from the command unit in
a copy of the RTL, with ``make faults FAULT_CHECKERS=off``, so that only the
testbench could catch it. The table gives that run on the present RTL.

=================================  ===============================================
row                                result against the fault, bound checkers off
=================================  ===============================================
top_trie_release_race              fails in 6 of 6 rounds, after the OPEN
top_trie_release_race_operation    fails in 6 of 6 rounds, after the ABORT
top_trie_release_race_failed       fails in 5 of 6 rounds, after the OPEN or the
                                   closing COMMIT
top_trie_release_race_stagger      fails in 13 of 13 rounds
top_route_pressure_race            passes
=================================  ===============================================

In every failing round the first wrong read came in the cycle of the
completion or in the next one, and gave 128 to 248 fewer free nodes or
results than settled, held in reserve blocks not yet released. Round 0 of
each row runs alike with and without the interlock up to the COMMIT, and
there the OPEN completed 5 or 6 cycles earlier without it.
``top_route_pressure_race`` passed against the fault, with every completion
status as the model predicts. With the bound checkers (``make faults``) the
same rounds of every row fail, the update checker fires in the four release
race rows as well, and ``top_route_pressure_race`` still passes. An earlier
form of the rows, without the free count reads, passed against the fault
with the bound checkers left out, and with the reads, the arrays of 9, 17
and 33 and no growth behind the OPEN it caught the fault in one round of one
row. The same rows pass on the design with the interlock (``make test``, and
the unchanged copy of ``make faults``).

Route table placement
---------------------

The model places every array of the route table in its memory by the buddy
rule of the specification. It builds the nodes of the trie from the routes,
and a route operation rewrites every array on the path from the root to the
route's node: the root, the child array that holds each node of the path,
and the result array of the last node. An array that the bundle has
already placed and that keeps its block size is edited in place, and any
other is given a new block. When that block is of a size that has no
reserve block yet in its memory, the array's block is taken first and a
second block of that size after it as the reserve block, as the interface
specification requires (section Route table). A delete that finds no block
falls back on the reserve block of the array's present size, taking its
lower half when the array has shrunk. Nothing is freed inside a bundle.
The sweep after a commit keeps the blocks of the committed arrays and one
reserve block of each size they use, refilled from the retired block where
a delete took the reserve, and frees the rest. A rollback puts the
placement back as it was at the OPEN.

The model predicts OK or NO_RESOURCES for every route operation, and the
completion must match. ``LPM_FREE_NODES`` and ``LPM_FREE_RESULTS`` are
compared with the model at every read taken where the interface
specification has them settled. These are the reads at rest, which include
every check of all registers, the reads after an ABORT or a failed bundle,
and the reads inside a bundle once a later command has started. A row that
reads them inside a bundle first sends a miss policy equal to the bundle's
own, which changes no count. The reads taken in every second cycle of a
``top_trie_release_race*`` row, while the counts may still move, are not
compared with the model but with the count derived from the committed
routes, in the windows where they are settled. The ports show no block
address, so placement is seen only through these outcomes and counts. With
these comparisons the ``top_route_*`` and ``top_trie_*`` rows,
``top_commit_point_route_add``, ``top_failed_bundles`` and
``top_reset_walks`` of ``dv/tests.list``, and ``top_trie_history``, were run
and passed.

Because the order of the two blocks is fixed, the model keeps one placement
and a single expected status for each route operation. When a completion
differs from it, the model also prints the memory in which it found no
block, or that it placed every array. The ``top_route_*`` and ``top_trie_*``
rows, ``top_commit_point_route_add``, ``top_failed_bundles``,
``top_reset_walks`` and ``top_counters`` of ``dv/tests.list`` (``make
test``), and ``top_trie_history`` (``make test
TESTS_LIST=dv/tests_long.list``), were run once with this model and passed.

Rules the model does not check
------------------------------

The model does not check this rule of the interface specification:

* An entry or rule that a bundle added frees its slot at its delete in the
  same bundle. The model takes the slot as free either at the delete or at
  the sweep. Where the two differ for a later add, it stops predicting ACL
  placement until the table is empty, and it does not compare
  ``OCCUPANCY`` of an exact-match table for the rest of the bundle.

Coverage
--------

``make coverage`` builds each testbench once with Verilator line and branch
coverage, runs the top-level rows and ``regs_header``, and
merges the data of the rows that pass. Both the line and the branch figure
of ``rtl/`` must be at least 90%. A line is covered when every line point on
it was reached. A branch is one arm of an ``if``, of ``?:``, a case item or an ``else if``. The
Makefile names the rows that are left out and why. Exclusions stand in
``dv/coverage_waivers.txt``, each with its reason, and a waiver that matches
no point fails the step.

The testbench keeps the functional bins below in covergroups and in a hit
table, whose first hit of each bin is printed as a ``COVER`` line. The step
fails when a bin of the table below is not hit by a passing row. A bin marked
planned waits for the row named and is reported but not required.

Commit offsets count keys, near a commit, whose walk differs between the
old and the new rule set, by the cycle of the key relative to the cycle t in
which the COMMIT was accepted. Gotos are counted by their source (an entry or
a miss policy) and their target, and ``skip`` counts gotos that pass over a
table. The ACL winner bins tell what set the winner apart from the best other
matching rule. Occupancy levels are the values read from ``OCCUPANCY`` of an
exact-match table: empty, below half of its bank slots, below its 90% fill
figure, from the fill figure up to the admission limit, and at the limit.
Stash bins are the values read from ``STASH_USED``. Route lengths are those
of the winning route of a lookup.

A cuckoo path is not visible at the ports, so its bins are kept by a
covergroup (``cuckoo_path_cover``) in the bound checker of the exact-match
update unit, and ``dv/coverage.py`` reads them from the Verilator coverage
data of each passing row. A plan bin ``cuckoo_path.B`` is hit when bin B of
that covergroup is counted. The ``moves_*`` bins and ``longest`` count the
entries moved by an insert that ends in a bucket, from 0 up to
``EM_CUCKOO_PATH_MAX`` (16). An insert whose walk takes 16 entries onto its
path without finding a free way counts as ``overflow_stash`` when it takes a
stash slot and as ``overflow_full`` when it fails with TABLE_FULL.

``upd_path`` builds chains of buckets from solved keys, as ``upd_stash``
does for its path of 16 moves. Each chain holds one committed entry per
bucket, whose other bucket is the next one, and every other way holds a
pending add, so an insert into the first bucket can only walk the chain.
Chains of 1, 2, 3, 5, 11 and 16 entries end in a free bucket, and the insert
must move every entry of the chain one bucket on. The last chain of 16 ends
in a full bucket, so its inserts take the stash until it is full, move
nothing, and the next insert fails with TABLE_FULL. The longest path of the
random fill in ``top_fill_t0`` falls in ``moves_8_15``, and none of its inserts
overflows. ``upd_path`` passes in ``make test`` with the checker's assertions
on, but it is not in ``make coverage``, because its Verilator build with
coverage wrote one 195 MB source file that did not compile in 95 minutes.

``top_cuckoo_path`` builds two chains of 16 entries in table 0 in the same
way, through the command port only, and counts ``longest``,
``overflow_stash`` and ``overflow_full`` in ``make coverage``. Like
``upd_path``, it relies on an add taking its bank 0 bucket while that bucket
has a free way. The add into the chain that ends in a free bucket
must complete OK with ``STASH_USED(0)`` unchanged, and after the commit
every moved entry must still hit with its action. Each add into the chain
that ends in a full bucket must complete OK and raise ``STASH_USED(0)`` by
one until it reads 16, the next add must fail with TABLE_FULL, and the
rollback must leave the committed set and ``STASH_USED(0)`` as they were.
The reference model does not follow cuckoo paths. Below the admission limit
it allows TABLE_FULL only for a full bucket pair or from the fill figure of
90% up, so the row first adds 3,545 keys whose buckets are clear of the
chains, which brings the occupancy at the last add to 3,702. The row passes
in ``make test``, and with seeds 88 and 89 as well. A coverage run of this
row alone, with the options of ``make coverage``, counted all nine
``cuckoo_path`` bins, and the row is part of ``make coverage``.

======================================  ==================================================
bin                                     reached by
======================================  ==================================================
``commit_offset.t_minus_1``             top_commit_timing, top_delete_readd, top_failed_bundles
``commit_offset.t``                     top_commit_timing, top_acl, top_acl_mix
``commit_offset.t_plus_3``              top_commit_timing, top_delete_readd, top_replacement_bound
``commit_offset.t_plus_4``              top_commit_timing, top_acl, top_acl_mix
``miss_policy.drop``                    top_acl, top_acl_mix, top_route_mix
``miss_policy.goto``                    top_commit_timing, top_delete_readd, top_failed_bundles
``miss_policy.punt``                    top_acl, top_acl_mix, top_route_mix
``decision.entry``                      top_commit_timing, top_delete_readd, top_failed_bundles
``decision.policy_drop``                top_acl, top_acl_mix, top_route_mix
``decision.policy_goto``                top_commit_timing, top_delete_readd, top_failed_bundles
``decision.policy_punt``                top_acl, top_acl_mix, top_route_mix
``goto.entry_t1``                       top_commit_timing, top_delete_readd, top_failed_bundles
``goto.entry_t2``                       top_commit_timing, top_failed_bundles, top_replacement_bound
``goto.entry_t3``                       top_commit_timing, top_delete_readd, top_failed_bundles
``goto.entry_t4``                       top_commit_timing, top_failed_bundles, top_replacement_bound
``goto.entry_t5``                       top_commit_timing, top_delete_readd, top_failed_bundles
``goto.entry_end``                      top_commit_timing, top_delete_readd, top_failed_bundles
``goto.entry_skip``                     top_commit_timing, top_failed_bundles, top_replacement_bound
``goto.policy_t1``                      top_commit_timing, top_delete_readd, top_failed_bundles
``goto.policy_t2``                      top_commit_timing, top_delete_readd, top_failed_bundles
``goto.policy_t3``                      top_commit_timing, top_delete_readd, top_failed_bundles
``goto.policy_t4``                      top_commit_timing, top_delete_readd, top_failed_bundles
``goto.policy_t5``                      top_commit_timing, top_delete_readd, top_failed_bundles
``goto.policy_end``                     top_commit_timing, top_delete_readd, top_failed_bundles
``goto.policy_skip``                    top_acl, top_acl_mix, top_smoke
``occupancy.empty``                     top_commit_timing, top_failed_bundles, top_replacement_bound
``occupancy.below_half``                top_commit_timing, top_delete_readd, top_failed_bundles
``occupancy.below_fill``                top_commit_timing
``occupancy.fill``                      top_replacement_bound
``occupancy.at_limit``                  top_replacement_bound
``stash.exact_empty``                   top_commit_timing, top_delete_readd, top_failed_bundles
``stash.exact_used``                    top_replacement_bound
``stash.exact_full``                    top_stash_overflow
``stash.acl_empty``                     top_commit_timing, top_delete_readd, top_failed_bundles
``stash.acl_used``                      top_acl_layout
``stash.acl_full``                      top_acl_stash_full
``acl_winner.single``                   top_acl, top_acl_mix, top_acl_capacity
``acl_winner.priority``                 top_acl, top_acl_mix
``acl_winner.rule_id``                  top_acl, top_acl_mix
``acl_winner.mask_index``               top_acl, top_acl_mix
``route_ipv4.length_0``                 top_route_cover, top_route_mix, top_counters
``route_ipv4.length_1_8``               top_route_cover, top_route_mix, top_counters
``route_ipv4.length_9_16``              top_route_cover, top_route_mix, top_route_commit
``route_ipv4.length_17_24``             top_route_cover, top_route_mix, top_route_commit
``route_ipv4.length_25_32``             top_route_cover, top_route_mix, top_route_commit
``route_ipv6.length_0``                 top_route_cover, top_route_mix, top_counters
``route_ipv6.length_1_8``               top_route_cover, top_route_mix, top_counters
``route_ipv6.length_9_16``              top_route_cover, top_route_mix, top_counters
``route_ipv6.length_17_24``             top_route_mix, top_route_commit, top_counters
``route_ipv6.length_25_32``             top_route_cover, top_route_mix, top_route_commit
``route_ipv6.length_33_40``             top_route_mix, top_route_commit, top_counters
``route_ipv6.length_41_48``             top_route_cover, top_route_mix, top_route_commit
``route_ipv6.length_49_56``             top_route_cover, top_route_mix, top_route_commit
``route_ipv6.length_57_64``             top_route_cover, top_route_mix, top_route_commit
``status.ok``                           top_commit_timing, top_delete_readd, top_failed_bundles
``status.duplicate``                    top_delete_readd, top_failed_bundles, top_acl
``status.not_found``                    top_failed_bundles, top_acl, top_acl_mix
``status.table_full``                   top_failed_bundles, top_replacement_bound
``status.no_resources``                 top_route_exhaust
``status.log_full``                     top_failed_bundles
``status.busy``                         top_acl, top_acl_layout, top_reset
``status.bad_command``                  top_failed_bundles, top_random_traffic, top_registers
``status.bundle_failed``                top_delete_readd, top_failed_bundles, top_replacement_bound
``status.bad_state``                    top_delete_readd, top_acl, top_acl_mix
``bundle_end.commit``                   top_commit_timing, top_delete_readd, top_failed_bundles
``bundle_end.abort``                    top_delete_readd, top_failed_bundles, top_acl
``bundle_end.failed_commit``            top_delete_readd, top_failed_bundles, top_replacement_bound
``bundle_end.failed_abort``             top_failed_bundles, top_acl, top_random_traffic
``bundle_edit.delete_then_add``         top_delete_readd, top_replacement_bound, top_acl_mix
``bundle_edit.add_then_delete``         top_delete_readd, top_acl, top_acl_mix
``route_delete.default``                top_route_cover, top_route_mix, top_counters
``route_delete.covering``               top_route_cover, top_route_mix, top_counters
``route_abort.after_changes``           top_route_mix, top_counters
``route_abort.behind_operation``        top_route_mix, top_counters
``exact_add.full_below_limit``          top_stash_overflow
``cuckoo_path.moves_0``                 top_fill_t0
``cuckoo_path.moves_1``                 top_fill_t0
``cuckoo_path.moves_2``                 top_fill_t0
``cuckoo_path.moves_3``                 top_fill_t0
``cuckoo_path.moves_4_7``               top_fill_t0
``cuckoo_path.moves_8_15``              top_fill_t0
``cuckoo_path.longest``                 top_cuckoo_path
``cuckoo_path.overflow_stash``          top_cuckoo_path
``cuckoo_path.overflow_full``           top_cuckoo_path
======================================  ==================================================

Drawn mutants
-------------

``dv/mutants/mutants.tsv`` holds one-line faults on RTL lines drawn by
``dv/mutants/draw.py`` with shuf: 30 lines across the units (seed 20261220)
and six from the route table's units (seed 20261221). They are deliberate
test bugs. Each row gives the file, the old and new text, the test that must
catch the fault, and a state. ``make mutants`` plants every row in state ci
in a copy of the tree and runs its test there, after the test has passed on an
unchanged copy. A fault is killed only when the test fails by its own report.
A row follows its text when the line moves and the text is unique in the
file. A row whose text is not found, a survivor, a build error or a time-out
fails the run, and so does a row in a state that the table does not define.

A row in state equivalent has a proof in ``dv/mutants/equiv``: an eqy run
that compares the unchanged and the mutated RTL, and, where the proof holds
only in the context that the block gives the module, SymbiYosys checks of
that context on the unchanged RTL. ``make mutants`` reruns each of these
proofs and fails unless every run ends PASS. The partitions are proved by
eqy's sby strategy (smtbmc, and ABC pdr where a partition needs it). eqy's
sat strategy is not used, because its base case never fails: a register
whose reset value differed between the two designs passed it in a trial,
where the sby strategy failed. Each proof was also run against a fault that
is not equivalent and failed there.

The rows that no test kills are these.

====  ==================================  ===========  ==================================================
row   fault                               state        reason or proof
====  ==================================  ===========  ==================================================
M003  ready of the exact-match sub-unit   equivalent   ``M003.eqy`` proves the router equal for every
      for a table index past the last                  index below three, and ``M003_index.sby`` and
      table                                            ``M003_decode.sby`` prove that the sub-unit holds
                                                       such an index whenever it is out of idle, which
                                                       is when it reads the ready
M019  last eligible slot of the walk      waived       the specification moves a random movable entry,
      after the random start instead of                so no check written from it can tell the two
      the first                                        choices apart
M023  way of a memory with no free way    equivalent   ``M023.eqy`` at 2 memories, 2 masks, 4 stash
      in the ACL update unit                           slots and 64-bit keys, with ``M023_lanes.sby``
                                                       and ``M023_write.sby``, as given below
M029  last eligible way of the walk       waived       as M019
      bucket instead of the first
M030  stash count of the table slots      equivalent   ``M030.eqy`` proves the register decode and read
      past the last table                              multiplexer from the address
====  ==================================  ===========  ==================================================

M023 changes the way that the slot check gives for a memory without a free
way. That way is used only when no memory has a free way, so the rule goes to
the stash and the way stays in the update unit until the next command, whose
bucket reads carry it as their way enable. The ACL router loads the update
unit's way enable only with the update unit's memory writes, because a walk
write loads no memory register of a table while the update unit selects one
of its memories. The memories use the way enable only on writes
(``M023_lanes.sby`` and ``M023_write.sby``), so the eqy run compares the
enable masked by the write bit, with the walk and memory inputs free. A copy
whose slot check took the last free way instead of the first, and a copy of
the router without the walk guard, both failed that partition. The mutated
default is a way index and depends on the number of ways alone, which keeps
its full value, as do the bucket width and the stash slot bits that give a
walk write's way. At full size eqy had not finished splitting the design
into partitions after 3,000 s on three jobs.

Hand-placed faults
------------------

Apart from the drawn mutants, ``dv/mutants/faults.tsv`` holds faults placed
by hand, each with the rows that must catch it. They are deliberate test
bugs. ``make faults`` (outside CI, ``FAULTS=name`` for some of them) first
runs the rows on an unchanged copy of the tree, where they must pass, then
plants each fault in a copy of its own and runs its rows there. A fault is
caught when at least one row fails by its own report (TEST FAILED, the
watchdog, an assertion or ``$error``). A build error, a wall-clock time-out
or a run without a result catches nothing. With ``FAULT_CHECKERS=off`` both
copies are built without the bound checkers, so only the testbenches' own
checks can catch the fault. The results of ``interlock_release`` are given
under "Reserve release race".
