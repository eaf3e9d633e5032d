Dolomite-MAT microarchitecture
==============================

The block runs on one clock (``clk``, 600 MHz) with one active-low reset. The
port ``rst_n`` is asserted asynchronously and released through
``dmt_reset_sync``, and every unit below uses the synchronized reset. The
shared types and parameters are in ``dmt_pkg``. This document fixes the unit
boundaries, the stage timing and the internal handshakes. What is seen at the
ports is specified in the interface specification.

Units
-----

=====================  ===========================  =========================================================
unit                   modules                      contents
=====================  ===========================  =========================================================
top                    dmt_top                      instances and wiring only
reset                  dmt_reset_sync               two-flop release synchronizer
sequencer              dmt_sequencer                input check, packet context, six slots, resolve, result
key builder            dmt_key_builder (x6)         key-select registers and the byte multiplexer
exact-match engine     dmt_em_engine (x3)           banks, stash, arbiters, memory clear, compare and select
primitives             dmt_ram_sp, dmt_hash,        RAM wrapper over flops or fakeram macros, CRC hash,
                       dmt_slot_arbiter             odd-slot arbiter of one memory
update engine          dmt_update_engine and        command execution, exact-match add and delete with
                       sub-units                    cuckoo moves, layout commands, write routing
bundle controller      dmt_bundle_ctrl,             generation, flag owner, commit point, drain, log,
                       dmt_bundle_log               sweep and rollback, double-buffered miss policies
host interface         dmt_cmd_rx, dmt_cpl_tx,      command framing and FIFO, commit hold, completion FIFO,
                       dmt_csr                      AXI4-Lite registers and interrupt
checkers               dmt_*_checker                bound assertion modules, one per unit
=====================  ===========================  =========================================================

Layout units
------------

Every instance that holds logic lies inside exactly one layout unit, which is
laid out whole with the modules below it. The shared primitives
(``dmt_ram_sp``, ``dmt_slot_arbiter``, ``dmt_hash`` and ``dmt_em_match``)
belong to the unit that instantiates them.

=========================  =================================================  =========
unit                       modules                                            instances
=========================  =================================================  =========
``dmt_reset_sync``         ``dmt_reset_sync``                                 1
``dmt_sequencer``          ``dmt_sequencer``, ``dmt_seq_slot``                1
``dmt_key_builder``        ``dmt_key_builder``                                6
``dmt_em_engine``          ``dmt_em_engine``, ``dmt_em_stash``,               3
                           ``dmt_em_compare``, primitives
``dmt_acl_control``        ``dmt_acl_control``                                2
``dmt_acl_memory``         ``dmt_acl_memory``, primitives                     32
``dmt_acl_stash``          ``dmt_acl_stash``, ``dmt_em_match``                2
``dmt_acl_priority``       ``dmt_acl_priority``                               2
``dmt_lpm_root_table``     ``dmt_lpm_root_table``, primitives                 1
``dmt_lpm_level``          ``dmt_lpm_level``, primitives                      8
``dmt_lpm_result_table``   ``dmt_lpm_result_table``, primitives               1
``dmt_upd_command``        ``dmt_upd_command``                                1
``dmt_upd_status``         ``dmt_upd_status``                                 1
``dmt_em_maint``           ``dmt_em_maint``, ``dmt_em_update``,               1
                           ``dmt_upd_router``, ``dmt_em_bucket_check``,
                           ``dmt_em_cuckoo_path``, primitives
``dmt_acl_update``         ``dmt_acl_update``, ``dmt_acl_router``,            1
                           ``dmt_acl_slot_check``, primitives
``dmt_lpm_update``         ``dmt_lpm_update``, ``dmt_lpm_walk``,              1
                           ``dmt_lpm_plan``, ``dmt_lpm_space``,
                           ``dmt_lpm_copy``, ``dmt_lpm_cow``,
                           ``dmt_buddy_alloc``, ``dmt_buddy_bitmap``,
                           ``dmt_buddy_pair``, primitives
``dmt_bundle_ctrl``        ``dmt_bundle_ctrl``, ``dmt_bundle_log``,           1
                           ``dmt_bundle_walk``, primitives
``dmt_cmd_rx``             ``dmt_cmd_rx``                                     1
``dmt_cpl_tx``             ``dmt_cpl_tx``                                     1
``dmt_csr``                ``dmt_csr``                                        1
=========================  =================================================  =========

The engine tops and the block top are not layout units. Each holds only
instances and the wires between them.

==========================  =====================================================
top                         content
==========================  =====================================================
``dmt_acl_engine`` (x2)     ``dmt_acl_control``, 16 ``dmt_acl_memory``,
                            ``dmt_acl_stash`` and ``dmt_acl_priority``
``dmt_lpm_engine``          ``dmt_lpm_root_table``, 8 ``dmt_lpm_level`` and
                            ``dmt_lpm_result_table``
``dmt_update_engine``       ``dmt_upd_command``, ``dmt_upd_status``,
                            ``dmt_em_maint``, ``dmt_acl_update`` and
                            ``dmt_lpm_update``. Its assigns only pick the
                            flags of each ACL stash entry.
``dmt_top``                 ``dmt_reset_sync``, ``dmt_sequencer``, the key
                            builders, the exact-match engines, the three engine
                            tops above, ``dmt_bundle_ctrl`` and the host
                            interface. Its assigns only split the result struct
                            and tie off the unused rollback flag of the walk.
==========================  =====================================================

``dmt_em_maint`` holds only instances and wires as well, but is laid out as
one unit. It keeps the exact-match update unit and the update router together,
so that the buses between them stay inside the unit and only the router's
engine-side ports and the command and walk ports reach its edge.

Stage timing
------------

Cycle 0 is the cycle in which a key is valid at the port. The input stage
registers it, so the first sequencer stage holds it in cycle 1. The result
port is driven from a register and shows the result in cycle 96. A table slot
begins at ``SLOT_START[t]`` and lasts ``SLOT_CYCLES[t]``.

=====  ======  ======  ==========================  ==================
table  start   cycles  engine input (key stage)    engine output
=====  ======  ======  ==========================  ==================
0      1       10      3                           8
1      11      12      13                          20
2      23      10      25                          30
3      33      36      35                          63
4      69      10      71                          76
5      79      12      81                          88
=====  ======  ======  ==========================  ==================

Inside a slot the sequencer presents the header vector and the current
metadata to the key builder in the slot's first cycle. The key builder takes
``KEY_BUILD_CYCLES`` (2), and the key goes straight to the engine together with
the sequencer's lookup valid and generation parity for that stage. The engine
returns hit and action ``EM_LOOKUP_CYCLES`` (5), ``ACL_LOOKUP_CYCLES`` (7) or
``LPM_LOOKUP_CYCLES`` (28) later. The sequencer resolves in
``RESOLVE_CYCLES`` (2) and the rest of the slot is margin. The output stage is
cycle 91, and four delay stages follow it.

Inside an exact-match engine, with the key in stage k, the hash is computed in
k and registered, the bank reads are issued in k+1 (the stash is compared in
the same cycle and the flag owner parity is sampled), the key is compared with
the read data in k+2 as it leaves the memory, in parts of 39 bits that are
registered apart, and the read data is registered in k+3, where the parts are
joined and the flags checked. The winner is selected against the stash result
in k+4, and hit and action are valid in stage k+5. The parts are the width of
a column of the 2048-row memory, so that each part's compare stays beside the
memory that holds its bits in table 2, whose 192 memories spread one cycle's
compare too far.

Every table has its engine in ``dmt_top``: ``dmt_em_engine`` for tables 0, 2
and 4, ``dmt_acl_engine`` for tables 1 and 5 and ``dmt_lpm_engine`` for table
3. Each takes the key of its table's key builder, the sequencer's lookup valid
and generation parity and the flag owner parity, and returns hit and action to
the sequencer.

Flag owner and generation
-------------------------

The bundle controller owns the committed generation G and the flag owner
generation F. An open sets F to G + 1, and the commit point makes G equal to
F. It exports G to the sequencer, and the parity of F to every engine and to
the sequencer. A lookup treats pending flags as committed exactly when the
parity of its generation equals the parity of F sampled in the cycle of its
bank read issue. The miss policy of a table is taken from the pending copy
when that copy is dirty and the packet's generation parity equals the parity
of F, evaluated in the cycle in which the sequencer resolves that table. Two
generations at most are in flight, so parity suffices.

Maintenance port
----------------

Every bank of an exact-match engine has one maintenance port, driven by the
update engine, with the request type ``em_maint_req_t``.

==========================  =====  ==================================================
signal                      dir    meaning
==========================  =====  ==================================================
upd_em_req_valid            in     request present
em_upd_req_ready            out    request taken in this cycle (no lookup read, memory
                                   cleared)
upd_em_req                  in     write or read, bucket, way enables, entry
em_upd_rsp_valid            out    read data valid, exactly ``MAINT_READ_CYCLES`` (2)
                                   after the accepted read
em_upd_rsp_entries          out    the four ways as ``em_entry_t``, key bits above the
                                   table's key width zero
==========================  =====  ==================================================

A write stores ``entry`` into every way whose enable is set, with no read.
The stash of each engine is a flop array written by the update engine
(``upd_em_stash_write``, one entry per cycle, any cycle) and exported whole
(``em_upd_stash``). Ready is low until the engine has cleared its memories
after reset, and ``em_init_done`` then rises and stays high.

Ready is driven from a register. A lookup valid at the key stage reads both
banks in the next cycle, so the engine sets the ready of cycle k+1 from the
lookup start of cycle k and the next state of the clear. Each ACL memory does
the same with its lookup valid of s1, the owner written in that cycle and
the next state of the clear, because its read issue follows in s2. After the
clear the value is the same as that of the slot arbiter in every cycle. The
bound checkers require it to equal the clear's done with no read issue in
that cycle, and the ACL checker compares it with the arbiter's ready as
well.

Update registers
~~~~~~~~~~~~~~~~

The update engine drives the maintenance ports, stash writes and layout
fields of the exact-match and ACL engines from registers, so that no decode
of an update sub-unit reaches a memory pin or a wide enable inside an engine.
The router of each engine kind holds one request per exact-match bank or ACL
memory and presents it until the engine takes it. A sub-unit, or the walk of
an exact-match table, sees its request taken when the register loads, which
it can do in the cycle in which the held request is taken. A held request
therefore reaches its memory one or two cycles after the handover, because
lookups leave every second cycle free, and a later request to the same
memory never overtakes it. A lookup takes both banks of its table in its read
issue cycle, so the walk writes to one bank pass one in each cycle without a
read issue in that table, which is one every two cycles while the table
executes a key every second cycle. The other bank, the other tables and the
stashes have registers of their own, and a walk whose writes go to tables 0,
2 and 4 in turn passes one write per cycle at any key spacing.

The ACL memories of one table share the entry and way enable of a held
write, so a second write to that table waits until the first has been taken.
A stash write of the walk waits until no memory write of its table is held
past its cycle, so a stash write and a memory write never reach the engine
together. A stash write is stored one cycle after its handover. The read data
of the operation's ACL table is registered in the router before it is
compared, which adds one cycle to every read of an ACL operation. Inside an
ACL engine the stash compares the keys in the read issue cycle, registers the
result with the flags of its entries and the flag owner parity of that cycle,
and applies the flags in the next cycle, so the parity port drives registers
only.

The ACL router takes the sweep and rollback writes into a walk buffer of one
entry. ``acl_upd_walk_ready`` is the empty flag of the buffer, a register. It
is high whether or not a write is presented, and the skid of the update
engine counts it only for an ACL write. By the rule of the operation side,
the buffer hands its write on to the request register of its memory, or to
the stash register of its table, in a cycle in which that register is empty
or its request is taken and no other write of the table is held past that
cycle. It does so only in a cycle in which the operation side presents
nothing to that table. The buffer is empty again in the next cycle, so the
walk passes one ACL write every two cycles at any key spacing. During a walk
a memory is ready at least every second cycle, so the write ahead has been
taken by the cycle after a take and each write leaves the buffer in that
cycle. A slot that a walk write empties is counted out when the buffer takes
the write, in its table, in its memory and in the mask of the memory's owner
or of the stash slot, and the counts follow one cycle later. Counting at the
move instead would leave the count of the last write of a sweep one cycle
behind the bundle state, and a KEY_SELECT judged in that cycle would complete
BUSY on a table the sweep has emptied.

The route sub-unit has one request register per memory in ``dmt_lpm_cow``.
Its address and kind load when the register is empty or its request is
taken, but its node or action data loads in every cycle in which it does not
hold a write, so the memory's ready steers no wide enable. A write is loaded
only into an empty register or one that holds a read, so two writes to one
memory are presented at least two cycles apart. The data presented with a
read has no meaning.

A write of a sweep or rollback lands at most two cycles after its unit takes
it from the walk skid of the update engine, and an ACL write at most three,
because it passes the walk buffer. An OPEN is accepted no earlier than two
cycles after the last walk write is taken by its unit, and the flag owner
changes at the end of that cycle, so a lookup that sees the new flag owner
issues its read three or more cycles after that take. An ACL memory takes a
write only in a cycle without a lookup read, and an ACL stash write is
stored by the end of the second cycle after the take, so such a lookup also
sees every write of the walk. Within an operation the moves of a cuckoo chain
are one MOVE cycle apart, which keeps their order across the two banks.

Update engine and bundle controller
-----------------------------------

The command receiver hands whole commands (``command_t``) to the update engine
with valid and ready. The update engine executes one command at a time and
hands one ``completion_t`` per command to the completion FIFO with valid and
ready. The command receiver holds a commit header at the port until the update
engine reports idle (no command in execution and no completion waiting) with
its own FIFO empty and the completion FIFO has room, and then pulses
``cmdrx_bundle_commit_accept`` in the acceptance cycle t. The bundle
controller increments G at the end of cycle t + 3 when a bundle is open and
has not failed, so a key in cycle t + 4 is tagged with the new value.

The update engine writes every log record through the bundle controller and
routes the controller's sweep and rollback writes onto the maintenance ports.
Sweep and rollback never overlap a command that writes a table, because an
open and every layout command wait for them, and operations outside a bundle
write nothing.

Host interface
--------------

``dmt_cmd_rx`` checks framing against the expected length of the opcode,
collects up to ``CMD_PAYLOAD_BEATS`` payload beats, and marks a command whose
tlast came early or late with ``framing_error``. It keeps ``s_axis_cmd_tready``
low while the block is in reset or the memories are being cleared.
``dmt_cpl_tx`` is an in-order completion FIFO. ``dmt_csr`` holds the
registers, counters and interrupt logic and takes event pulses and status
from the other units.

Update engine to bundle controller
----------------------------------

The bundle state (``bundle_state_e``) is exported by the controller. The
update engine decides BAD_STATE and BUNDLE_FAILED outcomes from it and sends
the controller only requests that are legal in that state.

==============================  =====  ===================================================
signal (controller side)        dir    meaning
==============================  =====  ===================================================
upd_bundle_req_valid            in     bundle request present
bundle_upd_req_ready            out    request taken
upd_bundle_req                  in     ``bundle_request_e``: OPEN (legal in IDLE, taken
                                       only when no walk runs), CLOSE (a commit whose
                                       bundle was open or failed), ABORT (open or failed),
                                       FAIL (open)
bundle_upd_req_done             out    pulse, the request has finished (OPEN at once,
                                       CLOSE after the commit point or, for a failed
                                       bundle, after the rollback, ABORT after the
                                       rollback, FAIL when the state is FAILED; the
                                       rollback of a FAIL runs on in the background)
bundle_upd_state                out    ``bundle_state_e``
bundle_upd_committed            out    the last CLOSE advanced the generation
bundle_upd_generation           out    G
bundle_upd_log_count            out    records in the open bundle (0 to 1024)
upd_bundle_log_append           in     append ``upd_bundle_log_record`` in this cycle,
                                       its index is ``bundle_upd_log_count``
upd_bundle_log_record           in     ``log_record_t``
upd_bundle_cancel               in     set the cancel bit of ``upd_bundle_cancel_index``
upd_bundle_cancel_index         in     log index carried by the entry
upd_bundle_policy_write         in     write the pending miss policy of a table
upd_bundle_policy_table         in     table 0 to 5
upd_bundle_policy               in     ``miss_policy_t``
bundle_upd_walk_valid           out    a sweep or rollback write is presented
upd_bundle_walk_ready           in     the write was taken into the walk skid
upd_bundle_walk_held            in     the walk skid holds a write that has not reached
                                       its maintenance port
bundle_upd_walk_write           out    ``walk_write_t``, a whole entry word at a location
==============================  =====  ===================================================

``dmt_upd_command`` drives the append, record, cancel, cancel index and
policy write from registers, one cycle after the update unit or the policy
command that made them. While an append is held, the log index and log full
that it passes to the update units come from the count after that append,
which is registered with it. Back-to-back appends therefore get consecutive
indices, and LOG_FULL still comes on the 1,025th operation. A bundle request
is not raised while an append or cancel is held, because the controller starts
a rollback on its count of the cycle in which it takes FAIL or ABORT. A commit
is accepted only when the update engine is idle, which is never the case while
an append is held.

A record of kind RECORD_EXACT holds the location and the entry's key and
action. For a bank location ``slot[1:0]`` is the way. The controller updates
``bundle_upd_generation`` and ``bundle_upd_committed`` no later than the
cycle after its ``bundle_upd_req_done`` pulse, and holds a walk write and its
valid until ``upd_bundle_walk_ready``. The sweep writes an added entry with flags active and a deleted entry
as all zero. The rollback writes an added entry as all zero and a deleted one
with flags active. Records with the cancel bit set and records of kind
RECORD_NONE (miss policies and the delete of a pending add) write nothing.
Miss policies flip at the end of the sweep and are discarded at the end of a
rollback. The walk presents at most one write per cycle, and every write goes
to one bank or one stash slot.

The update engine takes walk writes into a skid of two entries in
``dmt_upd_status``, which passes them on in order to the maintenance port of
their kind. ``upd_bundle_walk_ready`` is a register that is high while the
skid has a free entry, and ``upd_bundle_walk_held`` is a register that is high
exactly while the skid holds a write. The walk ends only once every write is
taken and ``upd_bundle_walk_held`` is low, so its done comes in the cycle after
the last write reaches its unit. The end of the sweep or rollback, the route
flip or discard and an OPEN behind the walk therefore never overtake a write
in the skid. The skid adds one cycle on the way to the unit, and one write per
cycle passes while the target unit is ready.

The skid keeps the header fields of its oldest write (``kind``, ``em_table``,
``in_stash``, ``bank``, ``bucket`` and ``slot``) in a register of their own,
which drives the unit ports directly, and reads the entry of that write
through a registered head pointer. Each unit has a valid flop of its own kind.
The unit readies choose only between two next values of the count, the valid
flops and the head header, and never reach the wide entries, which are written
on push alone.

Records of the ACL and route tables
-----------------------------------

Log records and walk writes have one layout for every table kind, selected by
``kind``. Fields that a kind does not use are zero. The flags and log index of an entry are never stored in a record,
because the walk writes them itself (active with index zero, or all zero).

=============  ==========================================================
kind           use of the record fields
=============  ==========================================================
RECORD_EXACT   ``em_table`` 0 to 2 for tables 0, 2, 4, ``bank``, ``bucket``,
               ``slot`` (way, or stash slot when ``in_stash``), ``entry``
RECORD_ACL     ``em_table`` 0 for table 1 and 1 for table 5, ``bucket``
               bits 11:8 the memory and 7:0 the bucket, ``slot`` the way or
               stash slot, ``entry`` bits 434:0 the rule as
               {priority, rule id, action, key}; for a stash slot
               ``bucket`` bits 2:0 hold the rule's mask. The walk passes
               the field unchanged for an active outcome and all zero for
               an empty one
RECORD_ROUTE   ``entry`` lists the blocks the route operation allocated and
               retired, at most one of each per level memory and one of
               each in the result memory; the walk hands them to the route
               sub-unit, which gives back the retired ones after a sweep
               and the allocated ones after a rollback
=============  ==========================================================

Route table
-----------

The route table (table 3) is built from ``dmt_lpm_engine``, which holds the
roots, the eight level memories, the result memory and the lookup pipeline,
and ``dmt_lpm_update``, the route sub-unit of the update engine, with its
sub-units. Their shared types are in ``dmt_lpm_pkg``.

Nodes and roots
~~~~~~~~~~~~~~~

A node (``lpm_node_t``, 792 bits) holds a 511-bit internal bitmap, a 256-bit
external bitmap, an 11-bit child base and a 14-bit result base. The prefix of
relative length l (0 to 8) and key byte b is internal bit 2^l - 1 + (b >> (8 -
l)). Bit 0 is used at level 0 only, for the default route. A route of length
L lives in the node of level max(0, ceil(L / 8) - 1). The children of a node
form one array at child base, in the order of their external bits, and its
results one array at result base, in the order of their internal bits. Level
7 stores no external bitmap and no child base (525 bits). Each of the 512
roots (index VRF x 2 + family) holds an active and a pending level 0 pointer
with valid bits and a dirty bit. Both pointers of a root are kept in one word
of the root RAM (512 words of two 11-bit lanes, behind ``dmt_ram_sp``). The
dirty bit and the lane of the active pointer are kept in flops, so a flip
swaps the lanes of every dirty root and a discard drops every dirty bit in
one cycle. A root write stores the pending pointer in the other lane.

Lookup timing
~~~~~~~~~~~~~

With the key in stage s0, the root RAM is read and the root index and
address are registered in s0. The lane is chosen in s1 from the dirty bit,
the active lane and the flag owner parity, and the pointer is taken from the
RAM output in s2, where level 0 issues its read. Level l issues its node
read in s2 + 3l. Its node arrives in s4 + 3l, where the child bit, the
longest matching length and both ranks are found. A rank is handed on as
popcounts of 64-bit chunks, and the next level adds them to the child base in
its issue cycle, together with the result index of the previous level's
match. The result read is issued in s26 and hit and action leave in s28. A
packet reads a level only while its walk goes on, and an IPv4 walk ends after
level 3. The engine clears the node memories after reset (2,048 cycles),
writes zero pointers into both lanes of every root in the same cycles, and
then raises ``lpm_init_done``. A lookup during the clear misses. The result
memory is not cleared, because a lookup reads only results that a written
node points to.

Maintenance and root ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

The sub-unit drives the engine through these signals. Node requests carry
``lpm_node_req_t`` and result requests ``lpm_result_req_t``. As at an
exact-match bank, a request is taken in a cycle in which its valid and ready
are both high, and read data follows exactly ``MAINT_READ_CYCLES`` after the
accepted read.

==============================  =====  ===================================================
signal (engine side)            dir    meaning
==============================  =====  ===================================================
upd_lpm_node_req_valid [8]      in     request to level l
lpm_upd_node_req_ready [8]      out    request taken
upd_lpm_node_req [8]            in     write, address, whole node
lpm_upd_node_rsp_valid [8]      out    read data valid
lpm_upd_node_rsp [8]            out    node read (``lpm_node_t``)
upd_lpm_result_req_valid        in     request to the result memory
lpm_upd_result_req_ready        out    request taken
upd_lpm_result_req              in     write, address, ``action_t``
lpm_upd_result_rsp_valid        out    read data valid
lpm_upd_result_rsp              out    result read
upd_lpm_root_index              in     root read and written
lpm_upd_root                    out    that root (``lpm_root_t``), valid while its ready bit is set
upd_lpm_root_write              in     set its pending pointer and dirty bit
upd_lpm_root_pending            in     the pending pointer written
upd_lpm_root_flip               in     every dirty root: active := pending, clean
upd_lpm_root_discard            in     every root: clean
==============================  =====  ===================================================

The ready of each level and of the result memory is driven from a register,
which is set one cycle ahead from the clear and from the walk that will reach
the memory. The engine passes these signals for it:

==========================  ===============================  ===========================================
signal                      from and to                      high in the cycle before
==========================  ===============================  ===========================================
root_level_clear_next       root table to every level and    a cycle of the clear
                            the result memory
root_level_read_next        root table to level 0            a lookup walk reaches level 0 after the
                                                             clear
level_downstream_read_next  level l to level l+1             a walk that read a node of level l reaches
                                                             level l+1 (IPv6 only past level 3)
level_downstream_read_next  level 7 to the result memory     a walk that read a node of level 7 or holds
                                                             a best match reaches the result memory
==========================  ===============================  ===========================================

Whether a walk reads a level depends on the node of the level above, and
whether it reads a result depends on the match of level 7. Both arrive too
late for the register, so ready is also low for a walk that could read but
does not. Ready is high in every cycle after the clear in which no walk
reaches the memory, and an IPv4 walk never lowers it at levels 4 to 7.
Because lookups come at most every second cycle, ready is high in at least
every second cycle once the clear has ended.

The root RAM has one port. The lookup owns its key stage cycle, and the
engine reads the root named by ``upd_lpm_root_index`` in the free cycles.
Its ready bit is set once a read of that index has returned and no root
write has been given since. That is at least three cycles after the index
changes, and at once when neither the index nor the root changed. The walk
waits for it in its root step. A root write that meets a lookup is held and
lands in the next cycle, which no lookup can use because lookups come at
most every second cycle. A flip or a discard in the landing cycle applies to
the held write as well.

Route operations
~~~~~~~~~~~~~~~~

An operation runs in these steps: checks (BAD_COMMAND, then LOG_FULL), a walk
of the pending path that reads one node per level, DUPLICATE or NOT_FOUND, a
plan, the allocations, the copies and the root write. The plan works from the
target node up. The target node's result array gains or loses one entry, a
new route may add a chain of new nodes, and a delete removes a node that is
left empty (no internal and no external bit) from its parent, up to the root.
Every array that changes is edited in place when it is private and keeps its
size, and is otherwise copied into a new block, which changes its parent's
child base and carries the change one level up. A private block is one that
an operation of the open bundle took for an array. A level 0 block that is
copied or removed sets the root's pending pointer and its dirty bit.

``dmt_lpm_update`` decodes the command, sequences the steps and builds the
log record. Its sub-units follow the steps.

=================  ===================================================================
module             contents
=================  ===================================================================
dmt_lpm_walk       root choice, one node read per level, and the rank of the child bit
                   or the internal bit in three cycles (bitmap, 64-bit chunk counts,
                   sum); it keeps the path nodes, array bases, counts and ranks
dmt_lpm_plan       the blocks to copy, allocate and retire per memory (combinational)
dmt_lpm_space      one per memory: the allocation sequence of an operation, the reserve
                   slots, the array counts, the private bits and the frees of the walk;
                   it drives that memory's ``dmt_buddy_alloc``
dmt_lpm_copy       the new path nodes, the node reads of the walk, the copy jobs (one
                   ``dmt_lpm_cow`` per memory) and the root write
=================  ===================================================================

The block sizes are not stored in the trie. An array of n entries always sits
in a block of the smallest order that holds n, which later operations derive
from n.

Trie free space
~~~~~~~~~~~~~~~

Every memory has a buddy allocator (``dmt_buddy_alloc``) with parameters
``LEAVES`` (1,024 for level 0, 2,048 for levels 1 to 7, 16,384 for results)
and ``ORDER_MAX`` (0, 8 and 9). A block of order m holds 2^m leaves and its
base is a multiple of 2^m. The free state is one bitmap per order, one bit per
aligned block of that order that is free as a whole and whose buddy is not,
kept as words with a summary bit per word that is set when the word has a set
bit. Nothing in the allocator grows with leaves times orders. These bitmaps
take the place of a free list, because they find a block of any order and
merge buddies on a free without searching.

Bitmaps above 4,096 bits (orders 0 and 1 of the result allocator) sit in one
``dmt_ram_sp`` per order, with 64 blocks to a word. The other orders are held
in flops in pairs, from the lowest of them up, and an order left over is held
alone. A pair stores a two-bit code for each block of its upper order: no part
free, lower half free, upper half free, or the whole block free. Both halves
are never free at once, because they would have merged, so a pair needs two
registers per upper block where two bitmaps need three. A word of the lower
order holds 64 blocks and a word of the upper order 32, so that the two words
of a row cover the same leaves and are read and written as one row.

An allocation takes the smallest order at or above the request that has a
set summary bit, the first such word and the first set bit of that word, and
splits the block down to the requested order, setting the upper half at every
order it passes. Those orders have no set bit, so the word of a split order is
written as its upper half alone, without being read. The steps are one cycle
each: order, word, read (two cycles more where a RAM holds the bitmaps), first
bit, prepare, and write back. The done pulse follows 6 cycles after the
request in an allocator without RAM and 8 cycles after it in the result
allocator, and 2 cycles after it when no block is large enough.

The first-bit step registers the base of the block. In the prepare step every
order takes its word address and bit position from bits of that base, and the
new word of each order is registered with its address: the taken order's word
with its block cleared, the upper half of a split order, and for the other
order of a pair whose row is written, its own word unchanged. The flop orders
are read at the base's row for this, and a RAM order that is taken keeps the
word that the read step returned. The write-back step drives only these
registers into the bitmaps, which keeps the state decode, the address select
and the read of the words off the path into the bitmap flops. No free is in
the pipeline during these two steps, so the prepared words need no
forwarding.

A free reads, for its own order and every order above it, the word that holds
the buddy of the block's ancestor at that order, merges up to the first order
whose buddy is taken, and registers the changed words in the write registers
that an allocation's prepare step also loads. Each order decides its write
from the AND of the buddy bits of the orders below it, not from a carry
passed through the orders, and the bit positions of the freed block and its
buddy come from the registered base, so that only the merge decision arrives
late at the write registers. They are written back in the
next cycle. Every allocation and every free changes exactly one bit of each
word it writes. Flop bitmaps are read one cycle after the free, or three
cycles after it in the result allocator, at a word address registered in the
cycle before. A free one cycle behind another reads before the words of the
first are written back, so it takes the registered word instead wherever the
two address the same word (for a pair, the same row), and frees of buddies
back to back merge. In the result allocator a free issues its RAM reads in the
cycle after it, and the words come back two cycles later. Each RAM bitmap
holds its last write and forwards it to a read of the same word, which covers
the one write that a read can miss. The forwarding select is a register,
loaded from the next values of the write and read addresses. A write that meets a read is issued in the
next cycle.

Free ready is high in every cycle in which no allocation runs, except in the
result allocator in the cycle in which a RAM read is issued, so frees of
orders 0 and 1 are taken every second cycle. A single-port RAM takes a read
or a write in a cycle, and this spacing leaves a free cycle for every write.
An allocation waits for every free in the pipeline, including its write back,
and for the last RAM write, and a free is not presented while an allocation
runs. Ready is therefore low for two cycles after a free in an allocator
without RAM and for four cycles in the result allocator, longer while a RAM
write is held.

The free count adds a free from the first register of the free pipeline, a
cycle after the request. A free of a walk record is presented only when the
free ready of all nine allocators is high, and that ready left no time for the
add in the same cycle. The rules of the interface specification on when the
free counts settle and which register reads include a change (sections Route
table and Registers) leave room for a count a cycle late. With this change
``make synth-unit`` on ``dmt_lpm_update`` met the clock with 70 ps to spare,
and its latest path into a free count starts at that register and keeps
83 ps. The unit run of the revision before met it with 92 ps, so the unit
alone does not reproduce the miss of ``make synth``.

==========================  =====  ====================================================
signal                      dir    meaning
==========================  =====  ====================================================
alloc_update_ready          out    an allocation may be requested in this cycle: the
                                   bitmaps are initialized, no allocation runs and no
                                   free is in the pipeline
update_alloc_request        in     one-cycle request, only while ready
update_alloc_order          in     order asked for, 0 to ``ORDER_MAX``
alloc_update_done           out    one-cycle pulse that ends the request, at most
                                   ``LPM_ALLOC_CYCLES`` (12) cycles after it
alloc_update_ok             out    with done: a block was taken
alloc_update_base           out    with done and ok: the block's base
alloc_update_free_ready     out    a free may be presented in this cycle; high at least
                                   every second cycle while nothing else is requested
update_alloc_free           in     free the block below, only while free ready and no
                                   allocation runs
update_alloc_free_base      in     base, aligned to the order
update_alloc_free_order     in     order of the freed block
alloc_update_free_count     out    leaves in free blocks; reflects an allocation from
                                   its done pulse and a free from the second cycle
                                   after it
==========================  =====  ====================================================

After reset every leaf is free, as blocks of ``ORDER_MAX``. Flop bitmaps take
this state from the reset. The RAM bitmaps are cleared one word per cycle, so
ready and free ready of the result allocator rise 256 cycles after reset.
Freeing a block that is not allocated is a caller error. The bound checker
flags a free that finds the block, or a block that holds it, already free.

Reserve and private blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``dmt_lpm_space`` of levels 1 to 7 and of the result memory keeps one
reserve slot per order, with a base and a state (none, held or taken), and a
count per order of the arrays of the committed set. Level 0 has neither.

An operation starts the allocation in all nine memories at once, and each
memory proceeds independently:

#. The array's block is allocated at its new order n. When the slot of order
   n is empty, a second block of order n is allocated for the slot.
#. For an add, a failure of either allocation fails the memory.
#. For a delete, a failure frees the block already taken and falls back to
   the held reserve block of the array's present order p. When n = p the
   array is copied into that block. When the array shrank to n = p - 1 it is
   copied into the lower half (the block is trimmed). A delete whose slot of
   order p is not held fails the memory.

When all memories succeed the operation keeps its blocks: a new reserve block
makes its slot held, a fallback makes its slot taken, and the private bit at
the array block's base is set. When one memory fails, all memories free what
they took and nothing else changes, so the free bitmaps, slots and counts are
exactly as before and no record is appended. An add never takes a reserve
block.

The walk hands each route record to all nine memories in one cycle.

==========  ===================================================================
walk        action per memory
==========  ===================================================================
sweep       count the allocated array in at its order (one less when trimmed)
            and the retired array out; a retired block fills the slot of its
            order when that slot is not held and is freed otherwise; the upper
            half of a trimmed block is handled as a retired block of order p - 1
rollback    a block taken from the reserve returns to its slot, which is taken;
            the other allocated blocks are freed
==========  ===================================================================

A record frees at most two blocks in one memory. The second waits in a
register and is freed in a later cycle. ``lpm_upd_walk_ready`` is low while an
operation runs, while any allocator's free ready is low and while a second
free or a release waits, so a record is taken at least every second cycle.
After ``bundle_lpm_flip`` or ``bundle_lpm_discard`` each memory frees the
held slots of orders without a committed array, lowest order first and at
most one per free ready, and clears its private marks. This takes at most 24
cycles. An operation waits for it before it allocates.

``lpm_upd_releasing`` is high from the flip or discard while any memory still
has a block to free. The command unit holds each command at dispatch while it
is high, and holds the completion of a COMMIT or ABORT after its bundle
request is done until it falls, so no command, operation or further walk end
meets a release. A route record that frees two blocks of the result memory (a
retired block and the upper half of a trimmed one) costs two more cycles, for
at most nine records of a bundle, and the release adds at most 24 cycles,
which both fit inside the 2N + 256 cycles allowed for a waiting OPEN (1,650
cycles measured for 1,024 route records in the top_trie_reopen test).

A lone delete succeeds after any history. Before it starts, a slot is held for
each order that has a committed array, for no other order, and none is taken,
because each taken slot is refilled by the block that its record retired and
the release frees the rest. The delete changes at most one array per memory,
and that array is committed, so its present order p has a held slot. Level 0
needs no reserve, because the 512 roots and one copy of each fit its 1,024
nodes. The sweep of the delete then refills the slot from the retired block.

Trimming is needed because the block order is derived from the entry count.
Copying the shrunk array into the whole block of order p, as a plain reading
of the rule suggests, would leave an array whose count gives order p - 1 in a
block of order p, and a later operation would retire or free only half of it.

A private mark is kept for each block base of each memory. It is set when an
operation keeps its blocks and cleared at the end of each walk. The marks of
the path arrays are read in the judgement step (``update_space_query``) and
used by the plan two cycles later. A private block that an array outgrows
keeps its mark but is not freed at once. The record that took it lists it as
allocated and the record of the operation that replaced it lists it as
retired, so the rollback frees it once, through the first record, and the
sweep frees it once, through the second.

A bundle holds, besides the arrays of both sets and the reserve, the blocks
it outgrew. For a child array that grows from one node to 2^k nodes these are
2^k - 1 nodes, less than its final size. In a bundle of 512 IPv6 /64 and IPv4
/32 routes with random addresses over 16 VRFs the 32 child arrays of level 1
grow to 16 or 32 nodes. In the route unit's testbench they held 816 nodes
after the sweep and 1,567 of the 2,048 at the end of the bundle. The earlier
allocator refused the last free block of 256 nodes to every add, which is why
such a bundle failed with NO_RESOURCES while hundreds of nodes were free. The
per-order reserve sets aside at most 63 nodes for these sizes, and the bundle
completes.

Route records
~~~~~~~~~~~~~

A record of kind RECORD_ROUTE carries ``lpm_blocks_t`` (312 bits) in bits
311:0 of ``entry.key`` and ``is_delete`` for a ROUTE_DELETE. Every other field
and every unused bit is zero. A block is given by a valid bit, its order (the
block holds 2^order entries) and its base, which is aligned to its size.

==========  =====================================================
bits        field
==========  =====================================================
311:303     trimmed, bit 303 + m for memory m (8 is the result memory)
302:294     from the reserve, bit 294 + m for memory m
293:166     allocated node block of level l at bits 166 + 16l + 15 : 166 + 16l
165:38      retired node block of level l at bits 38 + 16l + 15 : 38 + 16l
37:19       allocated result block
18:0        retired result block
==========  =====================================================

A node block has its valid bit at bit 15, the order at 14:11 and the base at
10:0. A result block has them at 18, 17:14 and 13:0. An allocated block taken
from the reserve carries the order of the reserve block, and a trimmed one
holds its array in the lower half. The bits of level 0 in both masks are
always zero. The walk write of a route record carries the record's ``entry``
with ``flags`` set to FLAGS_ACTIVE in a sweep and to FLAGS_EMPTY in a
rollback. ``bundle_lpm_flip`` and ``bundle_lpm_discard`` end the walk: they
flip or drop the dirty roots, start the release of unused reserve blocks,
clear every private bit, and set the route count of the committed set or
restore it.

Paths across units
------------------

A path that leaves a register of one layout unit and ends at a register of
another is met at the top only if the shares of every unit it passes and the
wires between them add up to the period of 1,667 ps. Each unit's layout sees
its own share through the delays on its ports. A port that is driven from a
register or ends at one keeps the flat budgets (400 ps maximum input and
output delay). A port on a path that passes through a unit from an input to
an output with no register takes the budget that the rule below gives it. The
units are those of the section on layout units.

Note that the flat budgets check a path between two units only at its ends.
The source unit is allowed 1,267 ps to its output and the destination unit
1,267 ps from its input, so such a path is timed whole only by full-size
synthesis (``make synth``).

Registered paths
~~~~~~~~~~~~~~~~

These paths crossed units without a register in an earlier form of the RTL
and left less than 250 ps per border, so a register now cuts each of them:

* The bundle walk holds its writes in a ring written on push alone, with the
  header of the oldest write in a register that drives the port, so the walk
  ready of the update engine reaches only narrow flops (downstream share
  349 ps, from 911 ps).
* The update engine takes the walk writes into a two-entry skid in
  ``dmt_upd_status`` (section Update engine to bundle controller). The valid
  of each unit, the write header, the ready and the held flag leave the skid
  from registers, so the loops of the ACL and exact-match walk readies and the
  route walk valid are cut.
* The ACL router takes the walk writes into a buffer of one entry whose empty
  flag is the ACL walk ready (section Update registers), so the ready of the
  ACL memories does not reach the skid.
* The update command unit registers the log append, record, cancel, cancel
  index and policy write of the update units toward the bundle controller.
* The maintenance ready of every route level and of the route result memory
  is a register set one cycle ahead (section Maintenance and root ports).

The paths that these registers create cross one border each. Their shares,
from ``make synth-paths``:

=====================================================  ===================  ========  ==========
path                                                   shares ps            sum ps    left ps
=====================================================  ===================  ========  ==========
ACL walk ready into the skid                           548 / 606            1,154     513
skid write into the ACL walk buffer                    106 / 439            545       1,122
ACL memory ready to the ACL request registers          98 / 1,225           1,323     344
exact-match walk ready into the skid                   94 / 380 / 380       854       406 per
                                                                                      border (2)
route walk ready into the skid                         477 / 377            854       813
skid valid to the route space counts                   101 / 1,131          1,232     435
bundle walk write into the skid                        415 / 201            616       1,051
skid ready to the bundle walk                          100 / 354            454       1,213
skid held flag to the bundle walk                      94 / 1,199           1,293     374
log append of the route unit to the command register   439 / 493            932       735
command register to the log count                      235 / 807            1,042     625
command register to the cancel flags                   105 / 697            802       865
route level ready to the copy steps (level 2, worst)   106 / 917            1,023     644
root read look-ahead to level 0                        562 / 50             612       1,055
level 7 read look-ahead to the result memory           885 / 49             934       733
=====================================================  ===================  ========  ==========

The exact-match row still passes through a unit. The skid header reaches the
exact-match unit, whose ready returns to the skid in the same cycle, so it
crosses two borders. The ACL walk buffer loads the request registers on the
ready of the memories by the rule of the operation side, and the last ACL row
is the longest path from that ready in the ACL update unit. The write data of
the skid leaves ``dmt_upd_status`` at 106 ps, and its share in the receiving
units other than the ACL update unit was not timed.

Paths through a unit
~~~~~~~~~~~~~~~~~~~~

The table lists the paths from an input to an output of a unit that have no
register in the present RTL. The list was first found by tracing the input
cone of every output of each unit's elaborated RTL in Yosys, stopping at
registers and memories. The rows that the registers above removed were
timed again with ``make synth-paths``, which reports no path for them. The
trace itself was not repeated on the present RTL.

The upstream share is the arrival at the output of the source unit. The
feed-through share is the time from the input of the unit to its output. The
downstream share is the time from the input of the destination unit to its
register or macro pin, setup included. Wires between units are not counted.
A block port is given the 400 ps of the block constraints. Every share is
timed with an ideal clock and before repair on the synthesis of ``make
synth-unit``, path by path with ``make synth-paths``: an upstream share as
``PATHS=:OUTPUT`` on the source module, a feed-through share as
``PATHS=INPUT:OUTPUT`` and a downstream share as ``PATHS=INPUT:`` on the
destination module (for example ``make synth-paths UNIT=dmt_acl_memory
PATHS=init_memory_done_next:``). A bus takes the share of its worst bit.

========================  ================================  ==========================  ======================  ==========================  ========
unit                      output and inputs                 upstream ps                 feed-through ps         downstream ps               sum ps
========================  ================================  ==========================  ======================  ==========================  ========
``dmt_upd_status``        occupancy and stash counts to     177 (exact-match            22                      326 and 335 (``dmt_csr``    at most
                          ``dmt_csr`` and                   occupancy), 97                                      read data), 615             814
                          ``dmt_upd_command``               (exact-match stash use),                            (``dmt_upd_command``
                                                            124 (ACL occupancy), 155                            status)
                                                            (route count)
``dmt_acl_control``       ``init_memory_done_next`` from    98 (clear ready of a        532                     59 (maintenance ready)      689
                          ``memory_init_ready``             memory)
``dmt_acl_control``       ``layout_stash_mask_value`` from  98 (stash mask register)    553                     71 (stash mask value)       722
                          ``upd_acl_stash_mask``
``dmt_acl_control``       ``lookup_stash_committed_s2``     104 (flag owner parity)     44                      62 (committed register)     210
                          from ``bundle_acl_flag_parity``
``dmt_lpm_root_table``    ``lpm_upd_root`` from             112 (root index register)   238                     260 (route walk state)      610
                          ``upd_lpm_root_index``
``dmt_bundle_ctrl``       ``bundle_upd_req_ready`` from     100 (request register)      73                      316 (``dmt_upd_command``    489
                          ``upd_bundle_req``                                                                    state)
``dmt_upd_command``       log index and log full from       174 (log count)             59 to 97                63 (ACL and route units),   334
                          ``bundle_upd_log_count``                                                              62 (exact-match unit)
``dmt_upd_command``       ``upd_cmdrx_ready`` from          93 (init done of            27                      155 (FIFO count)            275
                          ``init_done``                     ``dmt_upd_status``)
``dmt_cmd_rx``            ``s_axis_cmd_tready`` from the    400 (block input), 299      352, 105 and 106        400 (block output)          1,152
                          command beat,                     (completion room), 198
                          ``cpltx_cmdrx_room`` and          (update idle)
                          ``upd_cmdrx_idle``
``dmt_cmd_rx``            ``cmdrx_bundle_commit_accept``    400, 299 and 198            475, 228 and 229        91 (close pending)          966
                          from the same inputs
``dmt_lpm_update``        ``lpm_upd_releasing`` from the    98 (flip and discard        538                     456 (``dmt_upd_command``    1,092
                          flip and discard                  registers)                                          status)
``dmt_lpm_update``        root flip and root discard from   98 (flip and discard        23                      383 (flip) and 218          504
                          the flip and discard              registers)                                          (discard), root dirty bits
``dmt_acl_memory``        ``memory_lookup_read_s2`` and     ACL control and lookup      29 (read)               no reader                   none
                          ``memory_lookup_way_hit_s4``      registers
``dmt_acl_stash``         ``stash_lookup_match_s2``         ACL control and lookup      646                     no reader                   none
                                                            registers
========================  ================================  ==========================  ======================  ==========================  ========

The sum of a row with several sources is that of its longest path. The
outputs of the last
two rows are read only by the bound checker of the ACL engine, so no
register-to-register path of the block passes them, and they need no budget.

Port budgets
~~~~~~~~~~~~

Each unit border that a path crosses is given a wire allowance of 150 ps, and
the wire between a block port and a unit counts as a border. A path whose
shares leave less than 250 ps per border must be registered. For every other
path, the slack

S = 1,667 ps - (sum of the shares) - 150 ps x (borders)

is split equally among the layout units of the path, so each unit's budget is
its share plus S divided by the number of units, and the budgets and the wire
allowances add up to exactly 1,667 ps. A block port is not a unit and keeps its
400 ps. Budgets are whole picoseconds, and the remainder of the division goes
1 ps each to the first units of the path.

Each port of the path then gets a maximum delay:

* the output of an upstream unit, 1,667 ps less the unit's budget,
* the input of a feed-through unit, the sum of the budgets and wire allowances
  before it,
* the output of a feed-through unit, the sum of the wire allowances and
  budgets after it,
* the input of a downstream unit, 1,667 ps less the unit's budget.

Where one port lies on several paths, the largest delay wins. Every other port
keeps the flat 400 ps, and the minimum delays are not changed. The delays are
listed in ``syn/pnr/ports.txt``, one row per port under the path that sets it.
A bus port takes the delay of its tightest path for every bit. The four outputs of the update
command unit on the log count path take the share of the slowest of them.

The shares were taken under the flat port delays. Synthesis trades spare time
for area, so a share with room under the flat delays may come out shorter
once its port carries the budget. The layout of a unit then adds its input
and output buffers, the wires inside its die and the spread of its clock
leaves around the assumed insertion delay to its share, which the budget must
also hold. The allowance was first 200 ps, which left a unit on the tightest
paths about 60 ps for these (the flip and discard outputs of the bundle
controller missed their budget by 24 ps from a register). At 150 ps every
budget grows or stays, so a layout that met the earlier budgets also meets
these.

An owner write of the ACL update unit once crossed the ACL control unit to the
memories in the same cycle, with budgets of 1,168 ps for the owner write and
1,387 ps for the owner's mask at the memory inputs. Each memory loads its
320-bit mask register from them, and the layout of ``dmt_acl_memory`` missed
setup on that load, because the hold repair of the fast mask inputs padded the
same register pins. The ACL control unit now registers the decoded owner
write, the owner and the owner's mask, and the memories load them one cycle
later. An owner write is accepted only while the memory and its mask hold no
rule, so no lookup can tell the old owner from the new one. The update unit
issues the write in the cycle after its check state and can reach the check
state of its next command two cycles later at the earliest, which is the
first cycle in which the memories show the new owner.

The lookup start crossed the ACL control unit to the memories in the same way,
where it enabled the 320-bit masked key register of each memory. That
register now loads in every cycle and the start no longer leaves the control
unit, because the hash of the masked key is taken only in s1 of a lookup.

================  =====  =================  ==================================================================
shares ps         S ps   budgets ps         path
================  =====  =================  ==================================================================
177 / 22 / 326    842    458 / 303 / 606    ``dmt_em_maint`` ``router_occupancy``, ``dmt_upd_status``,
                                            ``dmt_csr`` ``upd_csr_occupancy``
177 / 22 / 615    553    362 / 206 / 799    ``dmt_em_maint`` ``router_occupancy``, ``dmt_upd_status``,
                                            ``dmt_upd_command`` ``upd_command_occupancy``
124 / 22 / 326    895    423 / 320 / 624    ``dmt_acl_update`` ``acl_upd_occupancy``, ``dmt_upd_status``,
                                            ``dmt_csr`` ``upd_csr_occupancy``
124 / 22 / 615    606    326 / 224 / 817    ``dmt_acl_update`` ``acl_upd_occupancy``, ``dmt_upd_status``,
                                            ``dmt_upd_command`` ``upd_command_occupancy``
155 / 22 / 326    864    443 / 310 / 614    ``dmt_lpm_update`` ``lpm_upd_route_count``, ``dmt_upd_status``,
                                            ``dmt_csr`` ``upd_csr_occupancy``
155 / 22 / 615    575    347 / 214 / 806    ``dmt_lpm_update`` ``lpm_upd_route_count``, ``dmt_upd_status``,
                                            ``dmt_upd_command`` ``upd_command_occupancy``
97 / 22 / 335     913    402 / 326 / 639    ``dmt_em_maint`` ``router_stash_used``, ``dmt_upd_status``,
                                            ``dmt_csr`` ``upd_csr_stash_used``
98 / 532 / 59     678    324 / 758 / 285    ``dmt_acl_memory`` ``memory_init_ready``, ``dmt_acl_control``,
                                            ``dmt_acl_memory`` ``init_memory_done_next``
98 / 553 / 71     645    313 / 768 / 286    ``dmt_acl_update`` ``upd_acl_stash_mask``, ``dmt_acl_control``,
                                            ``dmt_acl_stash`` ``layout_stash_mask_value``
104 / 44 / 62     1,157  490 / 430 / 447    ``dmt_bundle_ctrl`` ``bundle_flag_parity``, ``dmt_acl_control``,
                                            ``dmt_acl_stash`` ``lookup_stash_committed_s2``
112 / 238 / 260   757    365 / 490 / 512    ``dmt_lpm_update`` ``upd_lpm_root_index``, ``dmt_lpm_root_table``,
                                            ``dmt_lpm_update`` ``lpm_upd_root``
100 / 73 / 316    878    393 / 366 / 608    ``dmt_upd_command`` ``upd_bundle_req``, ``dmt_bundle_ctrl``,
                                            ``dmt_upd_command`` ``bundle_upd_req_ready``
174 / 97 / 63     1,033  519 / 441 / 407    ``dmt_bundle_ctrl`` ``bundle_upd_log_count``, ``dmt_upd_command``,
                                            the log full and log index inputs of the three update units
93 / 27 / 155     1,092  457 / 391 / 519    ``dmt_upd_status`` ``upd_csr_init_done``, ``dmt_upd_command``,
                                            ``dmt_cmd_rx`` ``upd_cmdrx_ready``
400 / 352 / 400   215    400 / 567 / 400    block input, ``dmt_cmd_rx``, block output
299 / 105 / 400   563    581 / 386 / 400    ``dmt_cpl_tx`` ``cpltx_cmdrx_room``, ``dmt_cmd_rx``, block output
198 / 106 / 400   663    530 / 437 / 400    ``dmt_upd_command`` ``upd_cmdrx_idle``, ``dmt_cmd_rx``, block
                                            output
400 / 475 / 91    401    400 / 676 / 291    block input, ``dmt_cmd_rx``, ``dmt_bundle_ctrl``
                                            ``cmdrx_bundle_commit_accept``
299 / 228 / 91    749    549 / 478 / 340    ``dmt_cpl_tx`` ``cpltx_cmdrx_room``, ``dmt_cmd_rx``,
                                            ``dmt_bundle_ctrl`` ``cmdrx_bundle_commit_accept``
198 / 229 / 91    849    481 / 512 / 374    ``dmt_upd_command`` ``upd_cmdrx_idle``, ``dmt_cmd_rx``,
                                            ``dmt_bundle_ctrl`` ``cmdrx_bundle_commit_accept``
98 / 538 / 456    275    190 / 630 / 547    ``dmt_bundle_ctrl`` ``bundle_lpm_flip`` or ``bundle_lpm_discard``,
                                            ``dmt_lpm_update``, ``dmt_upd_command`` ``lpmupd_command_releasing``
98 / 23 / 383     863    386 / 311 / 670    ``dmt_bundle_ctrl`` ``bundle_lpm_flip`` or ``bundle_lpm_discard``,
                                            ``dmt_lpm_update``, ``dmt_lpm_root_table`` ``upd_lpm_root_flip``
98 / 23 / 218     1,028  441 / 366 / 560    ``dmt_bundle_ctrl`` ``bundle_lpm_flip`` or ``bundle_lpm_discard``,
                                            ``dmt_lpm_update``, ``dmt_lpm_root_table`` ``upd_lpm_root_discard``
================  =====  =================  ==================================================================

Full-size synthesis builds the logic across the unit borders, where every
path is timed as a whole. The ACL router registers the count enables of its
occupancy counters, so the counts follow an accepted write one cycle later and
no request decode of the ACL update unit reaches their adders. The ACL walk
ready is the empty flag of the walk buffer of the ACL router, so it does not
depend on the ready of the ACL memories. The buffer passes one write every two
cycles, which puts the next open after an ACL-only commit of 1,024 operations
at 2,162 cycles (``make test``, top_reopen_acl, bound 2,304).

Large flop groups
-----------------

Every table of more than 4,096 bits is held behind ``dmt_ram_sp``, with the
exceptions below. The table lists the largest groups of flops that remain in
the full-size netlist of synthesis, summed over all instances, and why each
stays in flops.

===============================  ========================  ======  ==============================================
group                            module                    bits    kept in flops because
===============================  ========================  ======  ==============================================
route private marks              ``dmt_lpm_space``         15,360  one bit per block base of levels 0 to 7, each
                                                                   level under 4,096 bits and all cleared at the
                                                                   end of each walk
route allocator bitmaps          ``dmt_buddy_alloc``       34,103  summaries and flop orders of the nine
                                                                   allocators, read by every allocation and free
                                                                   (all registers of the instances, ``make synth``)
ACL read data registers          ``dmt_ram_sp``            57,344  output register of the two-cycle read of the
                                                                   ACL memories, a pipeline stage
ACL update read data             ``dmt_acl_router``        28,672  the 64 ways of the operation's table, registered
                                                                   between the engine and the compare of the update
                                                                   unit
header vector                    ``dmt_sequencer``,        40,448  a 512-bit delay line from the input stage
                                 ``dmt_seq_slot``                  through slots 0 to 4, read whole by the key
                                                                   builder at the start of each slot
ACL stashes                      ``dmt_acl_stash``         24,576  all 16 entries and their mask values are
                                                                   compared with every key
ACL masks                        ``dmt_acl_control``,      15,360  applied to every key by every memory
                                 ``dmt_acl_memory``
exact-match stashes              ``dmt_em_stash``          13,504  all 16 entries are compared with every key
other RAM read data registers    ``dmt_ram_sp``            13,280  output registers of the exact-match banks,
                                                                   the route levels and the bundle log
route copy buffers               ``dmt_lpm_cow``           12,138  eight buffers of two nodes, each under
                                                                   4,096 bits
ACL masked keys                  ``dmt_acl_memory``        10,100  a pipeline stage of the lookup
cuckoo path                      ``dmt_em_cuckoo_path``     6,976  16 entries, read at two indexes in one cycle
route copy requests              ``dmt_lpm_cow``            6,543  the request of each route memory, registered
                                                                   before the engine's memory ports
route update nodes               ``dmt_lpm_update``         6,325  one node of each level of the current path
===============================  ========================  ======  ==============================================

The private marks of levels 0 to 7 are flops, one per block base (1,024 for
level 0 and 2,048 for each of levels 1 to 7), cleared at once by the flip or
discard that ends a walk. The result memory's 16,384 marks are a 256 x 64
``dmt_ram_sp`` with one valid flop per row. A row whose valid flop is clear
reads as all zero, so the end of a walk clears every result mark in one cycle
by clearing the 256 valid flops, and the release that follows is not
lengthened. The RAM has a single lane of 64 bits, because each lane of one
bit would take a macro of its own. A set therefore reads its row in the keep
cycle and writes it back two cycles later with the new bit, taking the old
row as zero when its valid flop is clear, and then sets the valid flop. The port serves a query, the read of a
set or the write of a set in a cycle. These never meet, because a query comes
in the judgement step of an operation and a set at its keep, and the space unit
holds its ready and walk ready low until the write of a set is done. A set that
meets the end of a walk is dropped. The RAM needs no clear after reset, because
every valid flop is reset.

The route roots are held behind ``dmt_ram_sp`` in four 256 x 32 macros, with
1,024 flops for the dirty bits and active lanes in place of 11,776. The unit
synthesis of ``dmt_lpm_engine`` gives 63,806 cells, 9,475 registers and 268
macros. Its worst slack before repair is on the result memory's address path
(-282 ps), and the root paths keep at least 170 ps.
