Dolomite-MAT interface specification
====================================

Dolomite-MAT classifies one parsed header vector at most every second cycle
through six match-action tables and returns the result exactly 96 cycles
after the key. The tables are updated by commands grouped into bundles. A
packet sees exactly one committed rule set, the one in force when it entered,
across every table and every miss policy it visits. Updates never stall,
delay or drop a lookup.

The block has one clock and one reset. Everything below is seen at the ports
of ``dmt_top``. Cycle numbers count rising edges of ``clk``.

Ports
-----

=========================  =====  =======  =====================================================
port                       dir    width    meaning
=========================  =====  =======  =====================================================
clk                        in     1        clock, 600 MHz
rst_n                      in     1        reset, active low, asserted asynchronously
hv_valid                   in     1        header vector present (no ready)
hv_tag                     in     16       opaque tag, returned with the result
hv_data                    in     512      header vector, byte i at bits 8i+7:8i
result_valid               out    1        result present (no ready)
result_tag                 out    16       tag of the key
result_action_ptr          out    6 x 20   action-set pointer of table t at bits 20t+19:20t
result_executed            out    6        bit t: table t was executed
result_hit                 out    6        bit t: table t hit
result_metadata            out    32       metadata after the last executed table
result_generation          out    16       generation the packet entered under
result_disposition         out    2        0 forward, 1 drop, 2 punt
result_deciding_table      out    3        the table whose hit or miss policy ended the packet
s_axil_*                   both            AXI4-Lite slave, 16-bit address, 32-bit data
s_axis_cmd_*               both   64       AXI4-Stream command slave (tvalid, tready, tdata, tlast)
m_axis_cpl_*               both   64       AXI4-Stream completion master (tvalid, tready, tdata,
                                           tlast)
irq                        out    1        level interrupt
=========================  =====  =======  =====================================================

The AXI4-Lite signals are ``awvalid``, ``awready``, ``awaddr``, ``awprot``,
``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``, ``rvalid``,
``rready``, ``rdata`` and ``rresp``, each prefixed with ``s_axil_``. The
protection inputs are ignored.

Lookup
------

Header vector
~~~~~~~~~~~~~

A key is the header vector presented with ``hv_valid`` high. Keys must be at
least two cycles apart. A key presented in the cycle right after an accepted
key is dropped: it produces no result, increments ``OVERRUN_COUNT`` and sets
``INT_STATUS.OVERRUN``. The key after a dropped one is accepted again.

Bytes 0 to 3 of the header vector are the initial metadata word (metadata bit
8m+k is header bit 8m+k). The rest of the header vector is opaque to the
block and is used only through the key selects.

Result
~~~~~~

Every accepted key produces exactly one result, in the cycle 96 cycles after
the key was presented. ``result_action_ptr`` is zero for a table that was not
executed. The result carries the generation that the packet entered under.

Tables and keys
~~~~~~~~~~~~~~~

======  ==============  =========  ===================================================
table   kind            key bytes  typical use
======  ==============  =========  ===================================================
0       exact match     8          port and VNI classification
1       ACL             40         ingress ACL
2       exact match     42         connection table
3       longest prefix  10         routes per VRF
4       exact match     18         neighbours and IPv6 /128 host routes
5       ACL             40         egress ACL
======  ==============  =========  ===================================================

The key of table t is built when the packet reaches that table, from the
table's key-select registers. Key byte j (key bits 8j+7:8j) is taken from the
source named by select j:

=============  =====================================================
select value   source
=============  =====================================================
0 to 63        header vector byte
64 to 67       byte 0 to 3 of the current metadata, which includes the
               writes of every table executed before this one
0x7f           constant zero (value after reset)
=============  =====================================================

Other select values are refused. The key of table 3 is interpreted as a VRF
(byte 0), an address family (bit 0 of byte 1: 0 for IPv4, 1 for IPv6; the
other bits of byte 1 are ignored) and a 64-bit address in key bits 79:16,
whose bit 79 is the first bit of the address. An IPv4 address sits in key
bits 79:48.

Packet walk
~~~~~~~~~~~

Every packet starts at table 0 with the initial metadata. A table executes
when the packet has not ended and the table is the packet's next table. A
table that does not execute is bypassed. Tables are visited in order 0 to 5,
and the next table only moves forward.

When a table executes, it looks up its key in the rule set that the packet
entered under:

* Hit: the entry's action pointer is reported for the table, the metadata
  becomes ``(metadata & ~mask) | (value & mask)`` with the entry's
  write-metadata value and mask, and the entry's goto table becomes the next
  table. A goto of 7 ends the packet with disposition forward.
* Miss: the table's miss policy applies and its action pointer is reported.
  The metadata is unchanged. Drop and punt end the packet with that
  disposition. Goto continues at the policy's table, and 7 ends the packet
  with disposition forward.

The deciding table is the last table executed. A goto always names a later
table or 7, because no other value is accepted when an entry or policy is
written. After reset every miss policy is goto the next table (table 5: 7)
with action pointer 0.

Matching
~~~~~~~~

An exact-match entry matches when its key equals the table key in every key
bit. At most one entry per key exists in a rule set.

An ACL rule has a mask index (0 to 7), a priority (16 bits, larger wins), a
rule id (12 bits) and a masked key. Mask m of an ACL table is a 320-bit
register. A rule matches when the table key ANDed with its mask equals its
masked key. At most one rule per mask and masked key exists. Of the matching
rules, the one with the highest priority wins, then the lowest rule id, then
the lowest mask index.

A route has a VRF, a family, a length (IPv4 0 to 32, IPv6 0 to 64) and a
prefix. It matches when the key's VRF and family are its own and the first
``length`` address bits equal the prefix. The longest matching route wins.
Length 0 is the default route of its VRF and family.

Commands
--------

Framing
~~~~~~~

A command is a sequence of 64-bit beats on the command stream ended by a beat
with ``tlast`` high. Beat 0 is the header.

==========  =====================================================
bits        header field
==========  =====================================================
7:0         opcode
10:8        table
15:11       reserved, ignored
31:16       tag, returned in the completion
63:32       argument, by opcode
==========  =====================================================

Every command returns exactly one completion, in command order, one beat with
``tlast`` high.

==========  =====================================================
bits        completion field
==========  =====================================================
7:0         opcode of the command (beat 0 bits 7:0)
15:8        status
31:16       tag of the command
47:32       committed generation after the command
63:48       zero
==========  =====================================================

A command whose beat count differs from the count its opcode and table
require completes with BAD_COMMAND. A command longer than nine beats is
consumed up to its tlast and completes with BAD_COMMAND. The stream never
wedges.

Action beats are shared by the add commands:

=====  ===========  ============================================
beat   bits         field
=====  ===========  ============================================
A1     19:0         action pointer
A1     22:20        goto table (a later table, or 7)
A2     31:0         write-metadata value
A2     63:32        write-metadata mask
=====  ===========  ============================================

Key beats carry key bit 64k+i in bit i of key beat k. Bits past the table's
key width are ignored. Reserved fields are ignored.

Command list
~~~~~~~~~~~~

=======  =============  ============  =====  ========================================================
opcode   name           tables        beats  contents
=======  =============  ============  =====  ========================================================
0x01     OPEN           any (0 to 7)  1      opens a bundle
0x02     COMMIT         any (0 to 7)  1      commits the open bundle
0x03     ABORT          any (0 to 7)  1      aborts the open bundle
0x10     EM_ADD         0, 2, 4       3+K    header, A1, A2, K key beats (K = 1, 6, 3)
0x11     EM_DELETE      0, 2, 4       1+K    header, K key beats
0x20     ACL_ADD        1, 5          8      header, A1, A2, 5 key beats; argument 2:0 mask,
                                             15:4 rule id, 31:16 priority
0x21     ACL_DELETE     1, 5          6      header, 5 key beats; argument 2:0 mask
0x30     ROUTE_ADD      3             4      header, A1, A2, address beat; argument 7:0 VRF,
                                             8 family, 22:16 length
0x31     ROUTE_DELETE   3             2      header, address beat; argument as ROUTE_ADD
0x40     MISS_POLICY    0 to 5        1      argument 19:0 action pointer, 22:20 goto table,
                                             25:24 kind (0 drop, 1 goto, 2 punt)
0x50     KEY_SELECT     0 to 5        2      argument 5:0 first key byte, 11:8 count (1 to 8);
                                             beat 1 bits 8i+6:8i select of key byte first+i
0x51     ACL_MASK       1, 5          6      header, 5 beats of mask bits; argument 2:0 mask
0x52     ACL_OWNER      1, 5          1      argument 3:0 memory, 6:4 mask, 7 unowned
=======  =============  ============  =====  ========================================================

An ACL key (for ACL_ADD and ACL_DELETE) is ANDed with the rule's mask by the
block. A route's address beat holds the prefix from bit 63 down, and bits past
the length are ignored. In a KEY_SELECT beat, the select bytes from the count
on and bit 7 of every select byte are ignored.

A command is a bad command (BAD_COMMAND) when its opcode is unknown, its table
is not one the opcode takes, its beat count is wrong, a goto is not a later
table or 7 (the goto of a drop or punt policy is ignored), a miss-policy
kind is 3, a route length exceeds the family's maximum, a KEY_SELECT count
is not 1 to 8, a key select value is not listed above, or a key select reaches
past the table's key bytes.

Status codes
~~~~~~~~~~~~

======  ================  ===============================================================
code    name              meaning
======  ================  ===============================================================
0x00    OK                done
0x01    DUPLICATE         add of a key, rule or route present in the bundle's new set
0x02    NOT_FOUND         delete of a key, rule or route absent from the new set
0x03    TABLE_FULL        no slot for an exact-match or ACL add
0x04    NO_RESOURCES      no trie node or result block for a route operation
0x05    LOG_FULL          the operation would be the bundle's 1,025th
0x06    BUSY              layout change of a table, mask or memory that holds entries
0x07    BAD_COMMAND       malformed command (see above)
0x08    BUNDLE_FAILED     operation or commit of a bundle that has already failed
0x09    BAD_STATE         bundle control or table operation in the wrong bundle state
======  ================  ===============================================================

Bundles
-------

Rule sets and generations
~~~~~~~~~~~~~~~~~~~~~~~~~

The block keeps a committed generation G, 16 bits, zero after reset, which
counts successful commits and wraps. Each accepted key is tagged with G in the
cycle it is presented and is looked up in the rule set of that generation in
every table: entries, ACL rules, routes and miss policies.

An OPEN starts a bundle, whose rule set begins as a copy of the committed one.
Table operations and miss policies inside the bundle change only the bundle's
new set, in command order. COMMIT makes the new set the committed one and
increments G. ABORT discards it. One bundle is open at a time.

Bundle states
~~~~~~~~~~~~~

=========  ==================================================================
state      meaning
=========  ==================================================================
IDLE       no bundle open, nothing running
OPEN       a bundle is open
FAILED     a bundle is open and one of its operations failed
DRAIN      a commit has happened and packets of the previous generation are
           still in flight
SWEEP      the committed bundle's changes are being made permanent
ROLLBACK   a failed or aborted bundle is being undone
=========  ==================================================================

DRAIN, SWEEP and ROLLBACK are internal work with no bundle open. After a
failure the bundle is open in FAILED while its rollback runs. The state is
read in ``STATUS.BUNDLE_STATE``.

Outcome of each command by state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================  ===================================================================
command                     outcome
==========================  ===================================================================
OPEN                        IDLE: OK, the bundle is open. DRAIN, SWEEP, ROLLBACK: waits until
                            IDLE, then OK. OPEN or FAILED: BAD_STATE, no change.
COMMIT                      OPEN: OK, G increments at the commit point. FAILED: BUNDLE_FAILED
                            after the rollback has finished, the bundle is closed and G is
                            unchanged. Otherwise BAD_STATE, no change.
ABORT                       OPEN or FAILED: OK after the rollback has finished, the bundle is
                            closed. Otherwise BAD_STATE, no change.
table operation,            OPEN: executed, and on failure the bundle fails. FAILED:
MISS_POLICY                 BUNDLE_FAILED, not executed. Otherwise BAD_STATE, no change.
KEY_SELECT, ACL_MASK,       IDLE: executed. DRAIN, SWEEP, ROLLBACK: waits until IDLE. OPEN or
ACL_OWNER                   FAILED: BAD_STATE, no change, the bundle does not fail.
==========================  ===================================================================

A bad command completes with BAD_COMMAND in every state, before any state
check, and when a bundle is open and has not failed it fails that bundle.
Otherwise a table operation fails with the first of these that applies:
LOG_FULL, DUPLICATE or NOT_FOUND, TABLE_FULL or NO_RESOURCES. A failed
operation changes nothing, and the bundle fails: every change it made is
undone, later operations complete with BUNDLE_FAILED, and the bundle must be
closed by COMMIT (which returns BUNDLE_FAILED) or ABORT (which returns OK).

Every table operation and MISS_POLICY that completes OK counts towards the
bundle's limit of 1,024. The 1,025th fails with LOG_FULL.

Duplicate and not found are judged against the bundle's new set at that point
of the bundle: a delete then an add of one key in a bundle replaces its
entry, and an add then a delete leaves it absent. Two MISS_POLICY commands for
one table in a bundle leave the later one.

Commit point
~~~~~~~~~~~~

The command port holds ``s_axis_cmd_tready`` low while a COMMIT header beat is
presented until every earlier command has completed and the completion FIFO
has room. The COMMIT is accepted in the cycle t in which its beat is
transferred. Keys presented in cycle t+4 or later carry the new generation,
and keys presented in cycle t+3 or earlier carry the old one. Reads of
``GENERATION`` accepted in cycle t+4 or later return the new value, and
earlier ones the old value.

After the commit point the block drains packets of the old generation (100
cycles) and sweeps the committed changes into place. An OPEN that is waiting,
or arrives during this work, completes no later than 2N + 256 cycles after
cycle t, where N is the number of operations in the committed bundle, while
the completion stream is ready.

An ABORT, and the closing command of a failed bundle, complete after the
rollback of the bundle's operations and the release of route table reserve
blocks that follows it. They complete at most 2N + 64 cycles after the later
of their acceptance and the completion of the command before them, where N is
the number of operations in the bundle.

Layout commands
~~~~~~~~~~~~~~~

KEY_SELECT, ACL_MASK and ACL_OWNER configure how a table is keyed and laid
out. They take effect at once, are part of no rule set and are never undone.
They are accepted only with no bundle open. KEY_SELECT completes with BUSY if
its table holds any entry, rule or route. ACL_MASK completes with BUSY if its
mask holds any rule. ACL_OWNER completes with BUSY if the memory holds any
rule, or if the mask that owns it now holds any rule. BUSY is judged when the
command executes, after any walk it waited for.

Capacities
----------

Exact-match tables
~~~~~~~~~~~~~~~~~~

=====  =================  ============  ===================
table  bank slots         stash slots   admission limit
=====  =================  ============  ===================
0      4,096              16            3,840
2      32,768             16            30,720
4      16,384             16            15,360
=====  =================  ============  ===================

The occupancy of an exact-match table counts the slots that hold an entry,
and an add when the occupancy equals the admission limit fails with
TABLE_FULL. An entry holds its slot from its add. A deleted entry keeps its
slot until the sweep after its commit, so replacing a key (delete, then add,
in one bundle) holds a second slot. An entry that the same bundle added frees
its slot at the delete. A bundle that starts with occupancy N can therefore
add or replace at most L - N keys of the table, where L is its admission
limit.

An add takes a free way of its two buckets. Otherwise it walks from the
bucket of a random movable entry of its two buckets. At each bucket it looks
for a free way in the other bucket of each movable entry there, and otherwise
moves on through a random one of them, for at most 16 moves. An entry is
movable when the open bundle has not added or deleted it. When no entry of its
two buckets is movable or the walk finds no free way, the add takes a free
stash slot, and otherwise fails with TABLE_FULL. An entry stays in the stash
until it is deleted. The block is designed so that random keys fill each table
to 90% of its bank slots (3,686, 29,491 and 14,745 entries) with no such
failure.

Hash functions
~~~~~~~~~~~~~~

The candidate bucket of a key is the low bits of a 32-bit CRC of the key,
computed MSB first (key bit W-1 enters first) from an all-ones start value,
unreflected and with no final inversion. Bank 0 of an exact-match table uses
the polynomial 0x04C11DB7 and bank 1 the polynomial 0x1EDC6F41, taking 9, 12
and 11 index bits for tables 0, 2 and 4. ACL memory m (0 to 15) hashes the
masked 320-bit key with polynomial P(m) and takes 8 index bits.

====  ==========  ====  ==========  ====  ==========  ====  ==========
m     P(m)        m     P(m)        m     P(m)        m     P(m)
====  ==========  ====  ==========  ====  ==========  ====  ==========
0     0x741B8CD7  4     0xF4ACFB13  8     0x32C00699  12    0x0B72AC3B
1     0x32583499  5     0x8001801B  9     0xF1922815  13    0x2A1D7F5D
2     0x814141AB  6     0x5A0849E7  10    0x3AFF2FAD  14    0x27673637
3     0xA833982B  7     0x93A409EB  11    0x6938392D  15    0xD120C3B7
====  ==========  ====  ==========  ====  ==========  ====  ==========

ACL tables
~~~~~~~~~~

Each ACL table has 16 memories of 1,024 slots (256 buckets of 4 ways) and a
16-entry stash shared by its masks. Each memory is owned by one mask or by
none (after reset, by none). An ACL add places the rule in the candidate
bucket with the most free ways among the memories its mask owns (ties: lowest
memory index), then in the stash, and fails with TABLE_FULL otherwise. Rules
never move. A deleted rule keeps its way or stash slot until the sweep after
its commit. A rule that the same bundle added frees its way or stash slot at
the delete. With a single memory a mask holds far fewer rules than 1,024
before its bucket overflows. Software should give every mask that holds rules
at least two memories and keep each mask below about 80% of its memories'
slots.

Route table
~~~~~~~~~~~

The route table has 512 roots (256 VRFs by two families), 1,024 trie nodes at
level 0, 2,048 at each of levels 1 to 7, and 16,384 results. Each memory hands
out blocks of 2^k nodes or results aligned to their size, as a buddy system:
a request of order k takes the lowest-addressed free block of the smallest
order at or above k that has one, and splits it down to k, keeping its lower
part; a freed block merges with its buddy while the buddy is free. A request
therefore fails only when no free block of order k or above exists, even if
enough smaller blocks are free. The children of a
node form one child array and the routes of a node one result array, each in
the smallest block that holds it (1 to 256 nodes, 1 to 512 results). A level 0
array is one node, and a root with no routes holds no level 0 node.

A bundle never writes an array that the committed set uses. It copies the
array into a new block, and the old block is freed by the sweep after the
commit. Blocks that a bundle allocates are freed by its rollback. An array
that a bundle has already copied is edited in place while it keeps its block
size, and is otherwise copied again, and the outgrown block is also freed only
when the bundle ends. Each route operation therefore leaves at most one block
of garbage in each memory until the bundle ends. A route added and deleted
again in one bundle leaves its copies behind as garbage too, so a bundle of
many operations on the same arrays can fail with NO_RESOURCES while its final
rule set would fit.

Each memory of levels 1 to 7 and the result memory keeps a reserve of one
block of every size at which the committed set holds an array. Level 0 keeps
no reserve, because 512 roots and one copy of each fit its 1,024 nodes, so a
bundle that changes each root once never runs out of level 0 nodes. An add
never uses a reserve block. An add or a delete that creates the first array of
a size must set that size's reserve block aside from the free blocks too, and
otherwise fails with NO_RESOURCES. The array's block is taken first and the
reserve block after it, each by the buddy rule above. A delete places every array it changes in
the smallest block that holds it. When that block, or the reserve block that
its size would need, is not free, it places the array in the reserve block of
the array's present size instead, and the sweep refills the reserve from the
block the delete retired. An array that has shrunk to half that size takes the
lower half of the reserve block, and the sweep keeps the upper half as the
reserve block of the smaller size or frees it. Until that sweep the upper
half is no reserve block, so no later delete of the same bundle falls back on
it. In a bundle whose only route
operation is one ROUTE_DELETE of a present route, that delete therefore never
fails with NO_RESOURCES, whatever the history. In a bundle of several route
operations, whether an operation fails with NO_RESOURCES follows from where
the earlier operations placed their blocks under these rules, and the failed
bundle leaves nothing visible. The reserve takes at most 511 nodes of
each level memory and 1,023 results, and these count against the sizes above.

``LPM_FREE_NODES(l)`` and ``LPM_FREE_RESULTS`` count the nodes and results in
free blocks. Blocks of arrays in either set, blocks waiting for the sweep and
reserve blocks are not free. The counts change when a route operation
completes OK, while a sweep or rollback runs, and in the release that follows
it, which frees the reserve blocks of sizes the committed set no longer holds.
They are settled before a command starts that follows a completed route
operation, sweep or release. In FAILED they move while the rollback runs.
Before an ABORT or the closing COMMIT of a failed bundle completes, they are
settled at their values before the bundle opened. While a route operation
runs they may also count the blocks it holds as taken, and a failed route
operation leaves them as they were before it. Once no bundle is open and no
walk runs, a memory's count equals its size less the blocks of the committed
arrays and less one reserve block of each size that the committed arrays use
(level 0 has no reserve).

Registers
---------

Registers are 32 bits wide at byte addresses on the AXI4-Lite port. Counters
are 32 bits, zero after reset, and wrap. Unlisted bits read as zero.

==========================  ======  ======  ====================================================
register                    offset  access  contents
==========================  ======  ======  ====================================================
ID                          0x000   RO      0x444d5431
VERSION                     0x004   RO      0x00010000
STATUS                      0x008   RO      0 INIT_DONE, 6:4 BUNDLE_STATE, 26:16 LOG_COUNT
GENERATION                  0x00c   RO      15:0 committed generation G
INT_STATUS                  0x010   RW1C    sticky event bits, see below
INT_ENABLE                  0x014   RW      enable of each INT_STATUS bit, zero after reset
OVERRUN_COUNT               0x020   RO      dropped keys
COMMIT_COUNT                0x024   RO      successful commits
ABORT_COUNT                 0x028   RO      completed aborts
FAIL_COUNT                  0x02c   RO      bundles that failed
RESULT_COUNT                0x030   RO      results delivered
DROP_COUNT                  0x034   RO      results with disposition drop
PUNT_COUNT                  0x038   RO      results with disposition punt
LOOKUP_COUNT(t)             0x100   RO      packets that executed table t, at 0x100 + 0x10 t
HIT_COUNT(t)                0x104   RO      hits of table t, at 0x104 + 0x10 t
MISS_COUNT(t)               0x108   RO      misses of table t, at 0x108 + 0x10 t
OCCUPANCY(t)                0x200   RO      15:0 occupied slots of table t, at 0x200 + 0x10 t
STASH_USED(t)               0x204   RO      4:0 occupied stash slots of table t, at 0x204 + 0x10 t
ACL_MASK_OCCUPANCY(a, m)    0x300   RO      15:0 slots held by rules of mask m of ACL table a
                                            (0 for table 1, 1 for table 5), at 0x300 + 0x20 a
                                            + 4 m
LPM_FREE_NODES(l)           0x380   RO      15:0 free nodes of level l, at 0x380 + 4 l
LPM_FREE_RESULTS            0x3a0   RO      15:0 free results
==========================  ======  ======  ====================================================

``BUNDLE_STATE`` reads 0 IDLE, 1 OPEN, 2 FAILED, 3 DRAIN, 4 SWEEP and 5
ROLLBACK. ``LOG_COUNT`` is the number of operations in the open bundle, and
during a drain, sweep or rollback that of the bundle being walked. It reads
zero when no bundle is open and no walk runs. ``OCCUPANCY`` of the route table
counts the routes of the open bundle's new set while a bundle is open, and of
the committed set otherwise. Registers of tables and memories that are not
built read as zero.

===  ==============  ===========================================================
bit  INT_STATUS      set by
===  ==============  ===========================================================
0    OVERRUN         a dropped key
1    FRAMING         a command of a known opcode and a table that the opcode
                     takes whose beat count is wrong, and any command longer
                     than nine beats. An unknown opcode or a table the opcode
                     does not take, in up to nine beats, does not set it.
2    COMMAND_ERROR   any completion whose status is not OK
3    BUNDLE_FAIL     a bundle entering FAILED
4    COMMIT          a successful commit
5    INIT_DONE       the end of memory initialization
===  ==============  ===========================================================

``irq`` is high while any bit is set in both INT_STATUS and INT_ENABLE.

A read is placed by the cycle in which its read address is accepted. A read
accepted after the cycle in which a command's completion is transferred
includes that command in OCCUPANCY, STASH_USED, ACL_MASK_OCCUPANCY,
LPM_FREE_NODES, LPM_FREE_RESULTS, COMMIT_COUNT, ABORT_COUNT, FAIL_COUNT and
INT_STATUS. A read includes a sweep or rollback when it is accepted after the
cycle in which the completion of the OPEN, ABORT or closing COMMIT that waited
for it is transferred. An earlier read may or may not include the command,
sweep or rollback.

Counter timing
~~~~~~~~~~~~~~

The table gives, for a key presented with ``hv_valid`` high in cycle k, the
first cycle in which an accepted read includes the key. A read accepted in an
earlier cycle does not include it. The key's result is at the result port in
cycle k + 96.

=====================================  ==========================================  ==========
counter                                counts the key when                         first read
=====================================  ==========================================  ==========
OVERRUN_COUNT                          it is dropped                               k + 2
RESULT_COUNT                           its result is delivered                     k + 98
DROP_COUNT, PUNT_COUNT                 its result has that disposition             k + 98
LOOKUP_COUNT(t)                        its result shows table t executed           k + 98
HIT_COUNT(t), MISS_COUNT(t)            its result shows a hit, or a miss, in t     k + 98
=====================================  ==========================================  ==========

The table counters are taken from the result, so they move in the same
cycle as RESULT_COUNT, and ``LOOKUP_COUNT(t)`` equals ``HIT_COUNT(t) +
MISS_COUNT(t)`` (modulo 2^32) in every read.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

One read and one write are handled at a time. A write needs its address and
data, which may arrive in either order, and returns one response. Address
bits 1:0 are ignored. A write lane whose strobe is low leaves its byte
unchanged, which for INT_STATUS means its bits are not cleared. Writes to
read-only registers are ignored and return OKAY. An access to an unlisted
offset returns SLVERR, and a read of it returns zero. A write is seen by every
read accepted in or after the cycle in which its response is first valid, and
by no read accepted earlier. When an event sets an INT_STATUS bit in the cycle
a write clears it, the bit stays set.

Reset and initialization
------------------------

``rst_n`` low resets the whole block at once (the block has a single clock
domain): every packet in flight is lost without a result, a command in
transfer is discarded with no completion, completions not yet transferred are
lost, G returns to zero, every register, counter, key select, mask, owner,
stash and miss policy returns to its reset value, and every table becomes
empty.

The reset is released inside the block at the second rising edge of ``clk``
at which ``rst_n`` is high. Until that edge every ready output is low,
``result_valid``, ``m_axis_cpl_tvalid`` and ``irq`` are low, and header
vectors are ignored. In the cycle after that edge the register port accepts
transfers and a key is accepted.

The block then clears its table memories, which takes at most 8,400 cycles.
Until ``STATUS.INIT_DONE`` is set, every table misses and
``s_axis_cmd_tready`` stays low. Keys are accepted and produce results
throughout.

Requests that meet
------------------

=============================================  ===================================================
requests                                       outcome
=============================================  ===================================================
key and COMMIT in the same cycle t             the key carries the old generation; keys from
                                               t+4 carry the new one
key and any other command                      the key sees the committed set of its generation;
                                               commands of an open bundle are never seen
two operations on one key in a bundle          applied in command order
operation and sweep or rollback                cannot meet: OPEN and layout commands wait, and
                                               operations outside a bundle change nothing
OPEN or layout command during a walk           waits for the walk, then executes
register read and write in one cycle           the read returns the old value
INT_STATUS event and its clear in one cycle    the bit stays set
counter event and read in one cycle            the read returns the value before the event;
                                               a key or result is counted from the second
                                               cycle after it is seen at its port
key counted by the tables it executed          a read accepted two or more cycles after the
                                               key's result is at its port sees the key in
                                               LOOKUP, HIT and MISS; an earlier read does not
key in the cycle after an accepted key         dropped and counted
reset and anything                             reset wins
=============================================  ===================================================
