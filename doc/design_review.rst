Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan later added four
cases. Every finding below was shown with a concrete failing case. The fix
is part of the design, and the last column names the test or run that covers
it. A reading of the later changes to the table counters, the route reserve
order, the registered maintenance readies and the layout units added the last
three rows of the first table. The fixes of all three are made. Tests are
rows of ``dv/tests.list`` and run under ``make test`` unless another target is
named.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - Commit visibility behind a busy engine: open, a long add (cuckoo
       search or trie copy) and a commit back to back. The commit waits
       behind the add, so keys from t+4 still see the old set.
     - serious
     - The command port holds tready low on a commit until every earlier
       command has completed and the completion FIFO has room, so acceptance
       fixes the commit point.
     - ``top_commit_timing`` (commit behind a cuckoo insert, keys at t+3 and
       t+4), ``top_route_commit`` (commit behind a route operation), and the
       five ``top_commit_point_*`` rows (keys at t-1, t, t+3 and t+4 always
       present).
   * - ACL capacity under one mask: 3,000 rules under one 5-tuple mask, and
       the 1,025th fails while most ways are free.
     - serious
     - 16 bank memories per ACL table, each owned by a mask through a layout
       command. A mask hashes into every memory it owns.
     - ``acl_s1`` capacity part and ``top_acl_capacity``: 4,096 rules with
       3,000 under one mask, no failed insert.
   * - ACL priority tree too deep: 80 candidates in a 7-level compare tree
       cannot meet 600 MHz in two cycles.
     - serious
     - One-hot OR per mask, because a mask has at most one visible hit, then
       an all-against-all compare of the 8 mask winners.
     - ``make synth``. Before the route allocators were rebuilt the full
       design, ACL engines included, met the clock with 22 ps to spare. The
       README gives the present figure.
   * - Retire frees outrun the reopen budget: 64 deep route changes retire
       576 blocks, and freeing one a cycle misses 2N + 256.
     - serious
     - Each route record lists its allocated and retired blocks, at most one
       per memory, freed in parallel into the allocator flops.
     - ``top_reopen`` for entry-heavy bundles, ``top_reopen_acl`` for
       ACL-heavy ones, ``top_route_reopen`` and ``top_trie_reopen`` for
       route-heavy ones.
   * - Allocator fragmentation: size-class free lists without merging leave
       no 2-node block after churn while half the level is free.
     - serious
     - Buddy allocator per memory with its free state in flops, splitting
       and merging.
     - ``lpm_churn`` (fill, rewrite every route, delete all, re-add with
       larger child arrays).
   * - Rollback overlapping the next bundle: a failed 1,024-add bundle rolls
       back for 2,048 cycles while the next bundle opens under the same
       generation.
     - serious
     - Abort and the closing command of a failed bundle complete after the
       rollback, and an open waits for any sweep or rollback.
     - ``top_failed_bundles``, ``bundle_s1``, message model of
       ``make model``.
   * - Layout registers race an add: a seed or mask written over AXI4-Lite
       between an add's hash and its write orphans the key.
     - serious
     - Layout configuration is carried by commands, ordered with the
       operations.
     - ``upd_acl``, ``upd_protocol`` (layout commands behind walks, BUSY and
       BAD_STATE cases).
   * - ACL mask lock per table: a new mask needs every rule of the table
       deleted first.
     - serious
     - The lock is per mask and per memory, pending rules included.
     - ``upd_acl``, ``acl_s1``.
   * - Replace needs a second slot: at 90% fill a bundle replacing 450 keys
       of table 0 runs out of slots.
     - serious
     - None in hardware, since a pending action per entry would add about
       8 Mbit. The interface specification gives an admission limit per
       table and the resulting replacement bound, and the failure leaves
       nothing visible.
     - ``top_replacement_bound``.
   * - Stride-boundary prefixes use a node each: 8 distinct /24 in each of
       256 VRFs fill the level-3 memory.
     - minor
     - 511-bit internal bitmaps for relative lengths 1 to 8, so boundary
       prefixes live in the parent node and IPv4 uses levels 0 to 3.
     - ``make capacity`` (the capacity phases of the route unit bench,
       ``lpm_capacity4`` and ``lpm_capacity6``).
   * - Cancel bit without an index: deleting a pending-add entry cannot find
       its log record without searching the log.
     - minor
     - A pending entry carries the 10-bit index of its log record.
     - ``top_delete_readd``, ``upd_protocol``.
   * - First cycle after reset: an access at the rise of rst_n plus one
       lands while the synchronized reset still holds.
     - minor
     - Reset ends at the internal release, every ready is low until then,
       and the interface specification gives the cycle.
     - ``top_reset``, ``top_reset_walks``, ``csr_s1``, ``host_s1``.
   * - An open right after the sweep makes a lookup in flight misread
       pending flags: the sweep's last write and the open's new flag owner
       fall between a packet's bank read and its flag check.
     - serious
     - The flag owner parity is sampled in the bank-read cycle and carried
       to the flag check. Miss policies and roots are selected in one
       cycle from values of that cycle.
     - ``top_sweep_reopen``, the pipeline model of ``make model`` (the
       variant that reads the owner at the flag check fails) and the
       exact-match proof of ``make formal`` (fault ``live_owner``).
   * - Route deletes need free trie memory, so a full level makes routes
       impossible to withdraw.
     - serious
     - Each memory of levels 1 to 7 and the result memory keeps a reserve
       block of every size at which the committed set holds an array. Adds
       never take it, and a delete falls back to it only when the smaller
       block it wants cannot be had.
     - ``top_trie_level_full``, ``top_trie_history``.
   * - Abort does not say whether a layout change made in the bundle is
       undone, so rules meant for the old mask are matched under the new
       one.
     - serious
     - Layout commands are accepted only with no bundle open and after any
       walk. Inside a bundle they complete with BAD_STATE, and they are
       never undone.
     - ``top_layout``, ``top_acl_layout``, ``upd_acl``.
   * - The ACL capacity of 512 rules per memory is wrong, and proportional
       mapping can fail below 4,096 rules.
     - serious
     - The interface specification drops the 512n figure and asks for at
       least two memories per mask holding rules and a load below about
       80%.
     - ``acl_s1`` capacity part and ``top_acl_capacity`` with 12, 2 and 2
       memories, ``top_acl_capacity_spread`` with seven masks of 400 rules
       and one of 1,296, two memories each.
   * - The ACL walk ready misses the clock across three layout units. The
       ACL memory ready leaves its unit at 98 ps, the ACL update unit passes
       it to ``acl_upd_walk_ready`` in 703 ps, ``dmt_upd_status`` adds 66 ps
       and the bundle controller needs 911 ps to load its walk skid
       register, 1,778 ps against a period of 1,667 ps. Every unit meets its
       own input and output delays of 400 ps, so the unit layouts pass
       while the block fails.
     - serious
     - The ACL router takes walk writes into a one-entry walk buffer whose
       empty flag, a register, is the walk ready, so no ready of the ACL
       memories reaches it. The bundle walk holds its writes in a ring whose
       ready reaches only narrow flops, and the update engine takes the
       writes into a registered skid. The next open after an ACL-only commit
       of 1,024 operations takes 2,162 cycles, inside the bound of 2,304.
     - ``top_reopen_acl``, the ``top_walk_*`` rows, the walk proof, the
       microarchitecture, section "Paths across units".
   * - An ACL_ADD completes OK and the host reads ACL_MASK_OCCUPANCY of the
       rule's mask in the cycle in which the completion is transferred. The
       router now counts the write a cycle later, and the interface
       specification gives no cycle from which the occupancy registers
       include an operation, so a testbench can expect neither value.
     - minor
     - The interface specification states that OCCUPANCY, STASH_USED and
       ACL_MASK_OCCUPANCY include an operation in every read accepted after
       its completion is transferred. The count of an ACL operation moves
       before its completion enters the completion FIFO.
     - not yet covered
   * - A bundle of 300 IPv4 ROUTE_ADD commands is followed by one that fails
       with NO_RESOURCES and by a MISS_POLICY. The MISS_POLICY completes
       with BUNDLE_FAILED while the rollback still frees the result blocks
       of the earlier adds, so two reads of LPM_FREE_RESULTS after its
       completion differ, although the counts are specified as settled
       before the next command starts. The later free count of the route
       allocators is justified by that rule alone.
     - minor
     - The interface specification limits the rule to commands after a
       route operation, sweep or release has completed, and says that in
       FAILED the counts move while the rollback runs and settle before the
       ABORT or the closing COMMIT completes. The microarchitecture cites
       the whole rule.
     - not yet covered

Review of the trie free space
-----------------------------

The first allocator was too large and its delete reserve did not survive
histories of deletes, so the free-space manager of the route table was
redesigned and the new plan was reviewed again in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - A private block freed twice: operation 1 copies array O into private
       block X, operation 2 outgrows X, takes Y and frees X at once, and an
       abort then frees X again through the record of operation 1.
     - serious
     - An outgrown private block is never freed at once. Its own record
       lists it as allocated and the record that replaced it as retired, so
       the rollback and the sweep each free it exactly once. The interface
       specification states the garbage this leaves in a bundle.
     - ``top_trie_grow_abort``, the double-free assertion of the
       allocator's bound checker.
   * - Deletes that never shrink lose capacity: six VRFs fill and then
       empty a 256-node level 1 array, and a seventh VRF fails at its 65th
       /16 while the level is nearly empty.
     - serious
     - A delete copies each changed array into the smallest block that
       holds it, and uses the reserve block of the present size only when
       that block cannot be had.
     - ``top_trie_shrink_regrow``.
   * - A one-step free is too deep for 600 MHz, and a pipelined free
       without forwarding misses merges of buddies freed back to back.
     - serious
     - One bitmap per order in 64-bit words, a free pipeline that reads one
       word per order and merges, forwarding of recently written words,
       and allocations interlocked behind frees.
     - ``buddy_*`` unit rows (back-to-back buddy frees must merge),
       ``make synth`` slack of the allocators, the route reopen measure.
   * - A level 0 reserve breaks the two nodes per root: 512 live roots and
       one reserved node leave 511 for a bundle that copies every root.
     - serious
     - Level 0 keeps no reserve.
     - ``top_trie_all_roots``.
   * - A reserve block set aside by an add is lost when a later operation
       fails and the rollback does not know of it.
     - minor
     - At the end of every sweep and rollback, each reserve block of a size
       at which the committed set holds no array is freed, so a block set
       aside in a rolled-back bundle returns to the free bitmaps.
     - ``top_trie_failed_first_order`` (free counts equal before and after).
   * - The reserve's cost is not stated: a full IPv4 table makes the largest
       size live at level 1, and with smaller sizes live the reserve is 511
       of 2,048 nodes.
     - minor
     - The interface specification counts the reserve, up to 511 nodes per
       level and 1,023 results, against the memory sizes.
     - The interface specification, section "Route table".
   * - A delete that falls back to the reserve block of the array's present
       size leaves an array whose entry count implies half that size, so
       the later retire of the array frees only half of the block.
     - serious
     - The record marks such a block as trimmed. The array takes the lower
       half, and the sweep keeps the upper half as the reserve block of the
       smaller size or frees it.
     - ``lpm_churn`` (fallbacks and trimmed blocks with level 1 full),
       ``top_trie_level_full``.
   * - The reserve blocks released after a walk overlap the next bundle: an
       OPEN right behind a commit and an ABORT right behind the OPEN start a
       second release while the first runs, which can free a block twice
       and leaves the free counts off.
     - serious
     - No command starts, and no ABORT or closing command of a failed
       bundle completes, while a release runs.
     - ``top_trie_release_race``.
   * - A route record can free two blocks of the result memory (a retired
       block and the upper half of a trimmed one), so the walk takes some
       records in four cycles and the reopen budget is not shown to hold.
     - minor
     - The level allocators take a free in every cycle, so only records of
       the result memory cost more, at most nine of them by two cycles.
       With the release of at most 24 cycles this stays inside 2N + 256.
     - ``top_trie_reopen`` (1,650 cycles at N = 1,024).
   * - The stated garbage bound is wrong: a route added and deleted again in
       one bundle leaves a copy behind each time, so such churn exhausts a
       level while the final rule set is unchanged. The same holds for
       level 0 roots.
     - minor
     - The interface specification states at most one garbage block per
       operation and memory, and that such bundles can fail with
       NO_RESOURCES and leave nothing visible.
     - The interface specification, section "Route table".
   * - The free counts dip while a failing route operation holds its
       blocks, against the rule that a failed operation leaves them
       unchanged. NO_RESOURCES in a bundle of several route operations
       depends on block placement, which is not specified, and the
       lone-delete rule read as if no other failure could end the bundle.
     - minor
     - The interface specification says a read may count the blocks of a
       running operation, that NO_RESOURCES in such bundles depends on
       placement, that the lone delete never fails with NO_RESOURCES, and
       gives the free count of an idle memory.
     - The interface specification, section "Route table";
       ``top_trie_failed_first_order``, ``top_trie_history``.

Review of the layout registers
------------------------------

The registers that cut the paths across layout units were read by a reviewer
who had no part in them, with the interface specification and the
microarchitecture: the bundle walk ring, the walk skid of the update engine
with its held flag, the log register of the update command unit and the
registered maintenance readies of the route memories. The reviewer worked
the ring and the skid at every fill level with and without a push in the
same cycle, the end of a walk against the route flip, a waiting OPEN and the
ABORT or failed-CLOSE completion, a held append at every point where a
command can finish, FAIL and ABORT behind a held append, back-to-back
appends and the LOG_FULL boundary, and the route ready around a lookup read
and the end of the clear. No failing case was found. The cases are covered
by the bound checkers of the four changes, the walk proof (tasks ``walk`` and
``walk_cover``) and the rows ``bundle_s1``, ``bundle_s2``, ``upd_protocol``,
``top_walk_commit``, ``top_walk_abort``, ``top_walk_fail``,
``top_walk_stall``, ``top_reopen``, ``top_reset_walks``, ``top_route_mix``
and ``lpm_x``.

Walk pace and layout hold budgets
---------------------------------

Two faults were found after the layout registers were in place, one by a
measurement at the top level and one by reading the layout constraints.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - Table 1 has mask 0 over memories 0 to 11 and keys arrive every third
       cycle. A bundle of 300 ACL adds commits, and the OPEN behind the
       COMMIT completes 1,011 cycles after it (bound 856). The ABORT of the
       same bundle takes 910 cycles (bound 664), and 1,024 adds take 3,183
       cycles to the OPEN (bound 2,304). The ACL router loaded a walk write
       only into an empty memory register, so each write cost the cycle in
       which the one ahead of it was taken, and one more in a lookup cycle
       of its memory, which at that spacing every write met.
     - serious
     - The walk buffer of the row above: it hands its write on in the cycle
       in which the memory register is taken, as the operation side does,
       so every ACL walk takes two cycles per record at every key spacing.
     - ``top_walk_pace_acl``, ``top_walk_pace_acl_spacing``,
       ``top_walk_pace_exact``, ``top_walk_pace_route`` and the long rows
       ``top_walk_pace_1024`` and ``top_walk_pace_route_1024``.
   * - A register of unit A drives an input of unit B over a short wire. A's
       hold check only requires its output not to change before 30 ps after
       the edge, and B's assumes its input does not change before 50 ps, so a
       value changing at 35 ps passes both unit sign-offs and reaches B
       15 ps earlier than B was checked for.
     - serious
     - Every unit input assumes a minimum delay of 30 ps, the hold that every
       unit output keeps, in the repair and the sign-off alike, and the
       sign-off refuses constraints in which an input assumes more.
     - ``make pnr`` on every unit, README, section Layout units.

Review of the ACL walk buffer
-----------------------------

The walk buffer of the ACL router was read by a reviewer who had no part in
it, with the interface specification and the microarchitecture. The reviewer
worked a walk write against an operation write of the same table, stash and
memory walk writes back to back in both orders, walk writes to one memory and
to several under lookups at every key spacing, the last write of a sweep
against the waiting OPEN or ABORT, register reads and lookups after the
commit point, reset with the buffer full and the first cycle after it, the
counts of a freeing write, and writes of table 5 behind table 1, and timed the
walk ready again. One case failed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - Table 1 holds one committed rule. A bundle deletes it and commits, and
       a KEY_SELECT of table 1 is taken in the cycle in which the sweep's
       only write enters the walk buffer. The command is judged two cycles
       later, when the bundle state is IDLE but the occupancy has not yet
       counted the freed slot, because the count followed the move out of the
       buffer, and it completes BUSY on an empty table.
     - minor
     - A freed slot is counted when the buffer takes the write, from the
       write taken, so the count is as early as before the buffer.
     - ``top_layout_sweep_end_select``, ``_mask`` and ``_owner``, and the
       count assertions of the ACL update unit's bound checker.


A reviewer with no part in the layout changes timed a small netlist of one
input, one register and one output under the per-corner timing modes of the
unit flow, compared each corner's slacks with a hand computation and read the
hooks. A second reviewer read the three RTL changes behind the layout fixes
cycle by cycle and ran the ACL and exact-match tests, with one case added.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - A unit with a WC latency of 260 ps and a BC latency of 150 ps is
       timed as one mode at both corners. At WC an input's hold check uses
       the BC launch, 110 ps too early, and an output's hold check 110 ps
       too late, so the repair pads inputs that meet hold and may leave an
       output that misses it.
     - serious
     - The clock tree and global routing stages time each corner in a mode
       of its own, read from the unit constraints with that corner's
       latency and the nominal hold budgets.
     - the small netlist of the review (eight slacks equal to the hand
       figures), and ``make pnr``
   * - In the global routing stage the BC mode keeps an ideal clock, because
       the mode's clock was looked up while the emptied mode was the mode of
       commands, so BC hold is repaired against the assumed latency and not
       the built tree.
     - serious
     - Each corner's mode is selected before its clock is looked up and set
       propagated.
     - the review's run of a placed 64-register design through the flow,
       both modes propagated after the fix
   * - An ACL_OWNER is followed at once by a second ACL_OWNER on the same
       memory. With the owner write registered in the ACL control unit, the
       second command's check reads the owner in the first cycle the memory
       shows it, with no cycle to spare, and the unit test left a cycle
       between commands, so one more cycle of delay went unseen.
     - minor
     - No RTL change is needed. The unit test now sends the next command at
       once behind an owner command and follows owner commands back to back
       on one memory; it failed on a copy with one more cycle of delay.
     - ``acl_s1``, ``acl_x``, ``top_layout_back_to_back``
