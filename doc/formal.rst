Formal proofs
=============

The block promises that no packet observes a mixed state: every packet is
looked up in the rule set of the generation it entered under, in every
table, whatever a bundle writes, sweeps, rolls back or opens while the packet
is in flight. The proofs of ``dv/formal`` check this property unit by unit,
for the exact-match flags, the ACL flag check, the route table's root select
and the miss-policy select, together with the generation and commit timing of
the bundle controller on which all of them rest. A further proof checks the
route table's buddy allocator against an abstract set of the blocks it has
handed out.

Each proof is a SymbiYosys run on a harness that holds the product RTL
unchanged, with the sizes of the environment set through the proof's ``-G``
options. The ACL and route engines take their geometry from the package and
have no parameters, so only their environments are made small, and the parts
that stay at full size are cut as described for each proof. ``make formal``
runs every task of every proof but the fault tasks, ``FORMAL_JOBS`` at a
time (default: the number of cores), and fails on any result other than
PASS, including a time-out past ``FORMAL_TIMEOUT`` (900 s). A proof can set
a limit of its own in ``dv/formal/formal.mk``, and the allocator proof sets
1,200 s. ``make formal-faults`` plants the faults listed below and passes only
when the fault task of each one fails.

Generation model
----------------

Every harness follows the same abstract bundle protocol. The committed
generation G and the flag owner F are tracked by parity, as the block tracks
them (see the microarchitecture description, section Flag owner and
generation). An open sets F to G + 1, a commit makes G equal to F and starts
the drain, and the drain is followed by the sweep. An abort or a failed
bundle starts the rollback instead. A packet carries G, or the previous
generation while that generation can still be in the pipeline.

The generation timing and miss-policy harnesses hold the bundle controller
itself. Both drive it through one module (``dmt_bundle_driver``), the
abstract update engine, which sends one bundle request at a time, takes a
commit only with the command path empty and then owes a CLOSE, and appends
records, cancels and policy writes only while the bundle is open and no
request or commit is in progress.

The harness keeps a shadow rule set for each generation parity. The open
copies the set of G into the set of F, and every operation of the open
bundle changes the set of F alone. The expected result of a packet is read
from the set of its own generation in the cycle it enters the unit, and the
unit's result is compared with it when it leaves. A second group of
assertions states that the unit's stored state, seen through the flags,
dirty bits and pointers of each generation in use, equals that generation's
shadow set. These assertions carry the induction and also fail on their own
when a sweep, rollback, flip or discard breaks the table between packets.

Proofs
------

.. list-table:: Proofs
   :header-rows: 1

   * - proof
     - property
     - harness and size
     - prove task
     - engine
     - planted faults
     - run time
   * - em_flags
     - exact-match result equals the rule set of the packet's generation
     - ``dmt_em_flag_formal``: 2-bit keys, 2 buckets, 2 ways, 2 stash entries
     - k-induction, depth 10
     - smtbmc yices (fault task: abc pdr)
     - live_owner, pending_delete_visible, write_in_lookup_slot
     - 496 s
   * - bundle_gen
     - generation, commit point and flag owner timing
     - ``dmt_bundle_gen_formal``: full controller, log records cut
     - k-induction, depth 12
     - smtbmc yices (fault task: abc bmc3, depth 112)
     - drain_cut_short, commit_early, owner_is_generation
     - 53 s
   * - acl_flags
     - ACL result equals the rule set of the packet's generation
     - ``dmt_acl_flag_formal``: 2 masks, 2 ways per owned memory, 2 stash
       entries, 2-bit priority and rule id
     - k-induction, depth 8
     - smtbmc yices (fault task: bounded, depth 10)
     - acl_owner_at_compare, acl_stash_always_committed
     - 819 s
   * - lpm_roots
     - the first level reads the root pointer of the packet's generation
     - ``dmt_lpm_root_formal``: 2 roots
     - k-induction, depth 4
     - smtbmc yices (fault task: bounded, depth 10)
     - root_pending_any_generation, root_flip_drops_pending
     - 187 s
   * - miss_policy
     - a missing packet takes the miss policy of its generation
     - ``dmt_policy_formal``: full controller, table 1's slot cut to 5 stages
       with a 1-cycle engine
     - k-induction, depth 12
     - smtbmc yices (fault task: bounded, depth 24)
     - policy_pending_any_generation, policy_discard_keeps_dirty
     - 110 s
   * - buddy_blocks
     - grants, refusals and free count of the route allocator equal those of
       a shadow of the blocks handed out
     - ``dmt_buddy_block_formal``: 16 leaves, orders 0 to 4
     - k-induction, depth 8
     - smtbmc yices (fault task: bounded, depth 16)
     - buddy_no_merge, buddy_split_drops_half, buddy_largest_first,
       buddy_count_picked_order
     - 118 s

Every prove task is an unbounded proof by k-induction: the base case and the
induction step both pass at the depth given. Each proof also has a cover task
that must reach every cover statement of its harness, and a fault task that
runs a bounded check on the same harness.

ACL flag check
~~~~~~~~~~~~~~

The harness drives the whole ACL engine (``dmt_acl_engine`` with its
memories, stash and priority unit) with the zero key. Memory m (m < 2) is
owned by mask m, every mask value is zero, and the other fourteen memories
stay unowned. The used slots are two ways of the zero key's bucket in each
owned memory and two stash entries. An abstract writer adds a rule as
pending-add, deletes an active rule as pending-delete or a pending-add rule
outright, and in the sweep or rollback resolves one pending slot per step.
Memory writes are presented on the maintenance port and wait for a cycle
that the lookups leave free. A generation holds at most one rule per mask,
as the interface specification requires for one masked key, and the
expected result is the best rule of the packet's generation by priority,
rule id and mask index.

The 256-bucket memories are too large for the solver, so their read data is
cut. The harness keeps the used ways of the zero bucket itself and assumes
that a lookup's read returns them as they stood in the read issue cycle, two
cycles before the data reaches the compare. It also asserts that every
lookup reads the zero bucket, so the assumption can only hide a fault of the
memory macro's timing, which the simulation twin covers with the real
memories. The memory clear is cut as well and the table opens at once.

Besides the result seven cycles later, the harness checks the compare stage
itself. The slots whose rule the packet's generation sees are recorded when
the packet enters, and at s4 every way hit of an owned memory and every stash
match must equal that record. A fault in the flag check then fails three
cycles earlier, which keeps the fault task short.

Keys and masks other than zero, which select other buckets, and the layout
commands, which change an owner only while its memory holds no rule, are
left out of this proof. The top-level tests cover both. The environment
writes one owner per used memory after reset, and each memory shows its
owner one cycle after the write leaves the ACL control unit's register. The
cover task stops at depth 9, which reaches a new-generation packet that sees a pending add,
an old-generation packet that skips it, sweep and rollback writes beside a
lookup, an open with a lookup in flight, and a stash rule against a memory
rule. A pending delete seen by an old-generation packet needs a second
bundle, about ten cycles deeper, and is counted by the simulation twin
instead.

Route root select
~~~~~~~~~~~~~~~~~

The harness drives the route engine (``dmt_lpm_engine``) with lookups of the
first two roots (VRF 0, IPv4 and IPv6) and with root writes, flips and
discards. A root write sets the pending pointer of a root in the open bundle.
The flip and the discard arrive one cycle after the end of the sweep or the
rollback, as the bundle controller registers them, so a next open can meet
them in the same cycle. The property is checked at the first level's read:
the walk starts from the pending pointer of a dirty root when the packet's
generation owns the flags, and from the active pointer otherwise, and that
pointer equals the one its generation's shadow names. Lookups and root
writes come at most every second cycle, as the sequencer and the update unit
send them. The harness keeps its own copy of the used roots' RAM words from
the writes at the RAM port. The RAM's read data is cut and taken from that
copy as it stood in the read cycle, and every read must address a used root,
so the cut can hide only a fault of the macro timing, which the simulation
twin covers with the macro models. The other 510 roots are never read. The
node clear (2,048 cycles) is cut and may end only once it has passed the used
roots, and the levels, the result memory and the RAM macros lie outside the
property.

Miss-policy select
~~~~~~~~~~~~~~~~~~

The harness holds the bundle controller (``dmt_bundle_ctrl``) with its
double-buffered policies, driven by the abstract update engine of the
generation timing proof, and one sequencer slot (``dmt_seq_slot``) of
table 1. Policy writes may address any table. A packet enters the slot with
G, or with the previous generation during the first 96 cycles after the
commit point less the slot's engine stage. The property is checked at the
engine stage, where the slot picks the pending copy of a dirty policy for
the generation that owns the flags and the active copy otherwise. The log
records and cancel bits are cut, as in the generation timing proof, because
only their count sets the length of a walk.

The slot is cut down to a 1-cycle engine and 5 stages, so that the prove
task runs within the time limit. The policy flip lies past the 100-cycle
drain, so the cover task runs to a depth of 120 and the fault task, a bounded
check of depth 24, does not reach it. A bounded check deep enough to catch a
sweep that keeps the active policy runs far past the time limit, so that
fault is not among the planted faults. The simulation twin fails on it.

Route allocator
~~~~~~~~~~~~~~~

The harness holds one buddy allocator (``dmt_buddy_alloc``) with 16 leaves
and ``ORDER_MAX`` 4, so that orders 0 and 1 share a pair, orders 2 and 3
share a second pair and order 4 has a bitmap of its own. Its shadow is the
set of blocks handed out, one bit per aligned block of every order. A grant
adds its block in the cycle of the done pulse and a free removes it. The
environment follows the port rules of the microarchitecture description,
section Trie free space: a request only while ready, with an order of at
most ``ORDER_MAX``, and a free only while free ready is high, no allocation
runs and no request is made in the same cycle, and only of a block that the
shadow holds, with its own order. The properties name only the ports and
the shadow.

.. table:: Allocator assertions

   ===================== ================================================================
   assertion             statement
   ===================== ================================================================
   a_grant_aligned       a granted block is aligned to its order and lies within the
                         leaves
   a_grant_in_free       every leaf of a granted block is free in the shadow, so that no
                         grant overlaps a block handed out or repeats one
   a_fail_allowed        a request fails only when no aligned block of its order is
                         wholly free in the shadow
   a_grant_first_fit     a request succeeds exactly when the shadow has a free block of
                         its order or above, and it is granted the base of the lowest
                         maximal free block of the smallest such order
   a_top_after_all_freed with every leaf free, a request of ``ORDER_MAX`` succeeds
   a_free_count          the free count equals the free leaves of the shadow, less the
                         granted block in the cycle of the done pulse and the freed
                         block in the cycle after its free
   a_done_in_time        done follows a request within 6 cycles
   a_done_latency        done comes exactly 6 cycles after a request that is granted and
                         2 cycles after one that is refused
   a_done_pending,       done ends a request, and ok comes only with done
   a_ok_with_done
   a_ready_idle,         ready is low while an allocation runs, and it is high once no
   a_ready_returns       allocation runs and no free was taken in the two cycles before
   a_free_ready_returns  free ready is high in every cycle in which no allocation runs
   ===================== ================================================================

The buddy rule can refuse a request while enough leaves are free, when they
lie in pieces that no aligned block of the order covers. The specification
allows that refusal and no other, and ``a_fail_allowed`` states it. A block
that is free as a whole while its buddy is not is called maximal. The
allocator takes the smallest order that has a maximal block, so
``a_grant_first_fit`` also checks that a split leaves the granted block at
the base of the block it splits. The latencies of ``a_done_in_time`` and
``a_done_latency`` are those of an allocator without RAM, which is the only
kind the harness and its twin build. The bound of ``LPM_ALLOC_CYCLES`` (12)
for every allocator is checked in the top-level tests by
``a_allocation_in_time`` of ``dmt_lpm_checker``.

For the induction step the harness states more facts of the stored free
state, read from the pair codes, the single bitmap and the shared write
stage:

* the bitmap of every order holds exactly the maximal free blocks of the
  shadow,
* every summary bit tells whether its word held a set bit one cycle before,
* in every cycle in which the write registers are written to the bitmaps or
  forwarded to a free, each holds a word that its order can store: no bit
  above the blocks of the order and, in a pair, at most one of an upper
  block and its two halves.

Frees and commits share a registered write stage, so a free reaches the
bitmaps two cycles after it, and the compare takes the last two frees back
out of the shadow. The split is stored in the cycle of the done pulse, one
cycle before the shadow takes the granted block, so the compare adds that
block in that cycle. The summaries are updated one cycle after their words
and from the write registers rather than from the codes, and the third fact
keeps the induction step from starting with a register that holds a half
block under a whole one. Without ``a_done_latency`` the induction step can
start in the allocator's wait state, which follows only a request made with
a free and which the environment never reaches. These facts follow the
commit pipeline cycle by cycle, and the proof must be run again after every
change of the allocator. Depth 8 spans a whole allocation (6 cycles).

Orders in RAM appear only in bitmaps above 4,096 bits (orders 0 and 1 of
the result allocator), so the RAM path, with its clear, write hold and
forwarding, is not in the proof. At 16 leaves every order fits in one word,
so the choice of a word and the summaries of later words are not in the
proof either. In trials at 32 and 64 leaves with orders 0 to 4, with an
earlier form of the harness, the induction step did not finish within
10 minutes. The simulation twin runs at
256 leaves with orders 0 to 6, where order 0 spans four words.

The cover task reaches, within 24 steps, a grant that splits a larger
block, a free that merges with its buddy, a free in the cycle of a done
pulse, frees back to back, a request of ``ORDER_MAX`` granted after every
block was freed, and a refusal while enough leaves are free.

Bundle walk ring
~~~~~~~~~~~~~~~~

The ``walk`` task of the bundle_gen proof holds the bundle walk
(``dmt_bundle_walk``) alone in ``dmt_bundle_walk_formal``. The harness plays
the log, which returns a free record and cancel bit two cycles after each
read. The walk count (at most 1,024), the direction, the ready of the update
engine and its held signal are free as well. The held signal only delays the
end of the walk. The harness keeps the expected writes of the records
taken, in log order, and asserts the following:

* every read is of the next log index, and no read passes the walk count.
* the records in flight and held never outnumber the entries of the ring.
* the port is valid only while an expected write is held, and then shows the
  oldest one with the walk's direction.
* a write and its valid stay unchanged while the write is not taken.
* the walk ends only after every record was read and every write taken.
* the walk never ends while the update engine holds a write.

An expected write holds the header fields, the action and the low 16 bits of
the key. Every bit of an entry takes the same path through the ring, and with
all 336 key bits the induction step had not finished after five minutes, with
Yices or with Bitwuzla. For the induction step the harness also states that
the walk's busy, index, last index, issue, outstanding and held registers, its
ring pointers and the held ring entries agree with the harness. The task is a
k-induction at depth 3 with smtbmc on Bitwuzla. The ``walk_cover`` task
reaches a full ring, a pop and a push with one write held, the end of a walk
of more records than the ring holds, and a walk whose end waits for the held
signal. With the held input, the two tasks were run side by side, and the
``walk`` task passed in 50 s and the ``walk_cover`` task in 14 s.

The controller proofs (``dmt_bundle_driver``) tie the held signal low, so
their walks end as soon as the last write is taken.

Planted faults
--------------

Each fault is an edit, made with sed, of a copy of one RTL file in the build
folder. Its proof's fault task must then fail.

.. table:: Planted faults

   ============================== =================== ==================================================== ============================ ====
   fault                          file                edit                                                 caught by                    step
   ============================== =================== ==================================================== ============================ ====
   acl_owner_at_compare           dmt_acl_control     the memories compare with the flag owner of the      a_compare_matches_generation 8
                                                      compare cycle and the parity of the next lookup
   acl_stash_always_committed     dmt_acl_control     the stash treats every packet as the flag owner      a_compare_matches_generation 7
   root_pending_any_generation    dmt_lpm_root_table  a dirty root gives its pending pointer to every      a_pointer_of_generation      6
                                                      generation
   root_flip_drops_pending        dmt_lpm_root_table  the flip clears the dirty bit and keeps the active   a_views_match_shadow         7
                                                      pointer
   policy_pending_any_generation  dmt_seq_slot        a dirty policy gives its pending copy to every       a_policy_of_generation       5
                                                      generation
   policy_discard_keeps_dirty     dmt_bundle_ctrl     the rollback leaves the dirty bits set               a_idle_clean                 8
   buddy_no_merge                 dmt_buddy_alloc     a free never merges with its buddy                   a_fail_allowed               13
   buddy_split_drops_half         dmt_buddy_alloc     a split leaves the upper halves it passes taken      a_fail_allowed               9
   buddy_largest_first            dmt_buddy_alloc     an allocation takes the largest order that has a     a_grant_first_fit            13
                                                      free block
   buddy_count_picked_order       dmt_buddy_alloc     the free count takes off the size of the order       a_free_count                 7
                                                      taken instead of the order asked for
   ============================== =================== ==================================================== ============================ ====

With ``make -j4 formal-faults`` (``FORMAL_TIMEOUT=900``) on the present RTL,
all 16 planted faults were caught, those of the table by the assertion and
at the step given there. Each fault task took 3 s to 76 s of wall time and
the whole run 117 s, on the shared machine at a load average of 3 to 7. The
slowest were the exact-match faults (38 s to 76 s), whose fault task runs
abc pdr. An earlier run beside ``make formal``, at a load average of 20 to
50, took up to 758 s for one fault. The fault of the generation timing proof
that shortens the drain is named ``drain_cut_short``, because the protocol
models use the name ``drain_short`` for a variant of their own and their
make variables would override it.

Simulation twins
----------------

Each harness has a testbench that drives it with random choices instead of
free ones (rows ``formal_*`` of ``dv/tests.list``, each with a second row from
a random start state). A checker bound into the harness restates its
properties as concurrent assertions, and the unit's own checker runs beside
it. A run passes only with no assertion failure and with enough packets,
commits, aborts, packets of the previous generation, packets that see a
pending rule and writes of the walk beside a lookup to judge it. The twins
keep the product sizes where they are cheap: table 1's slot with its 7-cycle
engine, three masks with four ways and four stash entries, and eight roots.
The testbenches take their plusargs, bundle event draw and verdict from one
package (``dmt_formal_tb_pkg``).

The allocator twin runs at 256 leaves with orders 0 to 6. It fills and
drains the allocator in turns of 2,000 cycles, and most of its frees name a
block the shadow holds. A run must count at least 2,000 grants and 20 each
of grants that split, grants of order 6 into an empty allocator, refusals
while enough leaves are free, merging frees and frees back to back.

The walk ring harness has no twin of its own. The bound checker of the walk
(``dmt_bundle_walk_checker``) keeps a shadow queue of the writes and asserts
their order, their count and the held port in every test that runs a walk. It
also asserts that the walk never ends while the update engine's skid holds a
write. The bound checker of the update engine follows the skid against a
shadow queue of its own and asserts its order, its count, its ready and held
registers, the valid of each unit and its emptiness after reset.

The unit checkers carry the same property in a form the top-level tests can
run, without a shadow rule set:

.. table:: Unit checker assertions

   ========================== ========================== ================================================
   checker                    assertion                  statement
   ========================== ========================== ================================================
   dmt_acl_checker            a_stash_generation,        the stash at s2 and every memory at s4 compare
                              a_memory_generation        with the packet's parity against the flag owner
                                                         of the read issue cycle
   dmt_lpm_root_table_checker a_root_view_held           the pointer read at the root stage is the one
                                                         the packet's generation saw at the key stage
   dmt_sequencer_checker      a_policy_view_held         the miss policy taken at a slot's engine stage
                                                         is the one the packet's generation saw when the
                                                         packet was accepted
   dmt_buddy_checker          a_free_count,              the free count follows the handshakes, and a
                              a_no_double_free           free finds neither its block nor one that holds
                                                         it already free
   ========================== ========================== ================================================

Run times
---------

The run times in the tables are wall times of one ``make formal`` run with
four jobs (``FORMAL_TIMEOUT=900``), made while ``make -j3 formal-faults`` ran
beside it on the shared 8-core machine, at a load average between 20 and
50. The whole run took 876 s. After the last change of the allocator's
harness, ``make formal`` was run again with three jobs at a load average
between 4 and 16, and the allocator's times in the tables are from that run.
It passed in 390 s, and no task took more than a quarter of its limit (ACL
prove task 214 s). The solver time of each task, as SymbiYosys counts it,
is about a third to a half of its wall time. The ACL task was run again after its
cover depth went from 8 to 9, with two jobs beside other work: prove 162 s
and cover 53 s. Its row keeps the times of the run above.

.. table:: Task run times

   ============ ======= ======= =====================
   proof        prove   cover   cover depth
   ============ ======= ======= =====================
   acl_flags    819 s   400 s   9
   buddy_blocks 118 s   52 s    26
   bundle_gen   53 s    41 s    24
   em_flags     496 s   130 s   24
   lpm_roots    187 s   210 s   16
   miss_policy  110 s   151 s   120
   ============ ======= ======= =====================

Under the heavier load the ACL prove task came within 81 s of the limit. It
spends about a minute building its model, most of it on the sixteen
memories' keys and hashes, which stay in the model although only two
memories are owned.
