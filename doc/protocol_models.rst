Protocol models
===============

The bundle and visibility protocol is checked in two Murphi models before
the bundle controller is written. The first model,
``dv/protocol/bundle_messages.m``, covers the command and completion streams
exchanged by the host, the bundle controller and the update engine. The
second, ``dv/protocol/bundle_pipeline.m``, runs one exact-match table cycle
by cycle with packets in flight while bundles are opened, filled, committed,
swept and rolled back. Both are explicit-state models checked with rumur.
Each model is as small as it can be while a lookup and an update still
collide, and each one states what it leaves out.

``make model`` builds and runs both models and the pipeline variants
described below. It runs outside CI. A model that reports an error or a
deadlock, or that does not finish within ``MODEL_TIMEOUT`` (300 s), fails the
target. Build output goes to ``MODEL_BUILD`` (default ``build/model``).

Message model
-------------

The host sends commands into a command FIFO and takes completions from a
completion FIFO. The bundle controller takes one command at a time. It
answers bundle control itself, sends table operations to the update engine
as a request, and waits for the response. It also walks the bundle log and
sends the update engine one record at a time. The drain is a single event
between the commit and the sweep. The update engine executes an operation
against the table and the log in one step. Every message is checked on
arrival. A response without a request, an acknowledge outside a walk, or a
table operation during a walk is an assertion failure. Commands that the
protocol refuses in the current state complete with BAD_STATE.

The host keeps its own reference of the protocol: the committed rule set,
the rule set of the open bundle, the keys deleted in it, the number of log
records used and both miss policy values. It computes the expected status of
every completion from that reference alone, and it checks the order of the
completions, their opcode and the generation that each one reports.

.. table:: Message model sizes

   ============================ =====
   item                         size
   ============================ =====
   keys                         2
   table slots                  2
   log records                  2
   command FIFO                 1
   completion FIFO              1
   commands outstanding at most 3
   generation counter           modulo 3
   completion sequence tag      1 bit
   ============================ =====

Commands are open, add and delete of either key, miss policy, commit, abort
and a layout command. The miss policy command writes the value that differs
from the one visible under the new generation, so each policy change is
observable.

The following properties are checked:

* Every completion belongs to the oldest outstanding command, so none is
  lost, duplicated or reordered, and its status equals the reference.
* The reported generation equals the number of successful commits (modulo
  3), so G increments exactly once per successful commit and never
  otherwise.
* After a failure, later table operations complete with BUNDLE_FAILED, the
  closing commit with BUNDLE_FAILED and the closing abort with OK, each only
  after the rollback.
* An open, and a layout command, is accepted only when no sweep or rollback
  runs, and never finds a used log or a pending flag.
* When every command has completed, the table under each generation in use
  equals the reference. Once the walk is over no entry is pending, the log is
  empty and no miss policy is dirty.
* No key is visible twice under a generation that a packet can carry.
* No deadlock (stuttering detection). Every rule of the controller and the
  engine moves a command or a walk forward, and the host holds at most three
  commands, so a state from which no completion can ever arrive leads to a
  state with no enabled rule.

Pipeline model
--------------

One rule is one clock cycle. In that cycle the host may offer one packet key
and one command. Packets enter at most every second cycle. Values are read at
the start of the cycle and written at its end, so in every cycle the packet
stages see the table, the stash, F and the miss policy as the previous cycle
left them.

.. table:: Pipeline stages

   ======= ========================================================
   stage   action
   ======= ========================================================
   entry   tagged with G as seen at the port
   1       bank 0 and bank 1 read issued, stash read, F sampled
   2       read returns
   3       key compare and flag check against the sampled F
   4       result; on a miss the policy is chosen from dirty, pending,
           active and the F of this cycle, then checked
   ======= ========================================================

The table is one bucket in bank 0, which both keys share, and one bucket per
key in bank 1, each of one way, plus a one-entry stash. A lookup reads the
bank 0 bucket, its own bank 1 bucket and the stash in the same cycle. A bank
is written only in a cycle in which stage 1 is empty. The stash and the
policy flops can be written in any cycle.

An operation is decided when the controller accepts it, and its writes then
go out one per maintenance slot. An add writes pending-add into bank 0, then
into bank 1, then moves an active entry out of bank 0 to its own bank 1
bucket (the copy is written first, and the new entry then overwrites the old
slot), and otherwise uses the stash. A delete of an active entry writes
pending-delete. A delete of a pending-add empties the entry, sets the cancel
bit of its record and takes a no-op record. A failed operation, or an abort,
starts the rollback at once. A commit is accepted only after the last write
of the previous operation. It increments G at the end of the acceptance cycle
t, and keys that enter from t+1 to t+3 are still tagged with the old G. The
first sweep slot is at t+DRAIN. The walk handles one record per cycle and
waits for a maintenance slot only for a bank write. An open may arrive at any
time after the commit and is accepted in the cycle in which the walk writes
its last record, or in any later cycle.

Each generation's rule set is kept apart from the table: which keys are
present, with which value, and the miss policy. Generations are held as
parity, as in the engines.

.. table:: Pipeline model sizes

   ============================ ========================================
   item                         size
   ============================ ========================================
   keys                         2, each with a value of 1 bit
   table                        3 one-way buckets in two banks, stash 1
   log records                  3
   pipeline                     5 stages, read to flag check 2 cycles
   commit to entry tag          3 cycles of the old G (t+4 rule)
   DRAIN                        9 (5 stages plus the margin of 4)
   packets in flight            at most 3
   ============================ ========================================

The following properties are checked:

* Every packet gets the result of the rule set of its own generation: a hit
  with that generation's value, or a miss with that generation's policy.
* A packet never sees two visible copies of a key with different values.
* Under each generation in use, the visible copies of a key in the table
  agree. During a cuckoo move both copies are visible and identical.
* Once the sweep or rollback is over, no entry is pending, no policy is
  dirty, no key has a second copy, and the table equals the committed rule
  set.
* With an open bundle and no write outstanding, the table shows the new rule
  set under F and the old one under G.
* When the first sweep slot comes, and when the open changes F, no packet
  that will still read the table, F or the policy flops carries a generation
  other than G. With parity compares this condition also keeps two bundles
  from being confused.

Cover statements make the run fail if a case of interest never occurs. These
are cuckoo moves seen by a lookup, an add into the stash, cancelled records,
rollback of a deleted entry, a sweep waiting for a lookup, a commit in the
cycle a key enters, and an open accepted while a packet that read a
pending-add is still before its flag check.

Two constants select variants of the shipped logic, and ``DRAIN`` sets the
drain:

.. table:: Model switches

   ==================== ========= ==================================================
   constant             shipped   variant
   ==================== ========= ==================================================
   ``FLAG_F_AT_READ``   true      false compares the flags with F at the flag check
   ``POLICY_F_AT_READ`` false     true selects the miss policy with the F sampled at
                                  the read
   ``DRAIN``            9         6 is one cycle shorter than the pipeline needs
   ==================== ========= ==================================================

``make model`` runs each variant from a copy of the model in ``MODEL_BUILD``
in which only that constant is changed. The variant passes only if its
expected assertion fires.

Results
-------

The runs below were made on the project machine with ``make model``
(``cc -O2 -mcx16``, 8 threads). The machine was shared with other jobs, so
the table gives wall-clock times from a lightly loaded run and from a heavily
loaded one (load average about 15). The variants stop at their first error.
Because the search runs on several threads, that error and the number of
states explored before it change from run to run.

.. table:: Model runs

   =================================== ================= ============= =============== ==========================
   run                                 states            rules fired   time            result
   =================================== ================= ============= =============== ==========================
   bundle_messages                     28,441,440        93,477,804    64 s to 137 s   no error, all covers hit
   bundle_pipeline                     8,446,121         33,469,606    109 s to 183 s  no error, all covers hit
   variant ``FLAG_F_AT_READ`` false    15,076 to 37,988                1 s to 4 s      miss on a present key
   variant ``DRAIN`` 6                 441 to 965                      < 1 s           older generation in flight
   variant ``POLICY_F_AT_READ`` true   274 to 2,187                    < 1 s           wrong miss policy
   =================================== ================= ============= =============== ==========================

A complete ``make model`` took 3 min 18 s on the lightly loaded machine and
5 min 47 s on the loaded one.

The following were run by hand on the same versions of the models, each
with one line of the model changed, and are not part of ``make model``:

.. table:: Runs made by hand

   ============================================== =================== =============== ===================================
   run                                            states              time            result
   ============================================== =================== =============== ===================================
   pipeline with ``DRAIN`` 7                      7,136,057           91 s to 170 s   no error
   pipeline, sweep ignores cancel bits            20,830 to 56,118    < 1 s           pending flag left after the sweep
   message model, walk ignores cancel bits        39,332 to 45,981    < 1 s           record finds its entry gone
   pipeline, cuckoo move overwrites before copy   150,932 to 649,262  2 s to 39 s     miss on a present key
   ============================================== =================== =============== ===================================

The drain bound is therefore exact in the model. A drain of 7 cycles is the
3 cycles of the old tag plus the 4 cycles from entry to the result stage, and
one cycle less fails.

Decisions taken in the models
-----------------------------

The plan leaves the following open. The models fix them as below, and the
specification is expected to state them.

* A failing table operation completes with its own status at once while its
  rollback runs. Only the closing commit or abort waits for the rollback.
* The status of a table operation is chosen in this order: BAD_STATE outside
  a bundle, BUNDLE_FAILED in a failed bundle, LOG_FULL, then DUPLICATE or
  NOT_FOUND, then TABLE_FULL, as the interface specification has it. An
  operation that finds the log full does not search for a cuckoo path.
* An open in a failed bundle completes with BAD_STATE at once and does not
  wait for the rollback. A layout command in a failed bundle also completes
  with BAD_STATE.
* A commit increments G and emits its completion in one step, which happens
  only when the completion FIFO has room.
* The open may be accepted in the cycle of the last sweep or rollback write.
  F then changes at the end of that cycle.
* G increments at the end of the commit's acceptance cycle t, and the port
  tags keys with the old G for three more cycles. The drain is counted from
  t. The open waits for the drain even when the log is empty.
* The removal step of a cuckoo move is the write of the next entry over the
  victim's old slot. No separate empty write is needed.
* A cancelled record and a no-op record each take one walk cycle, but no
  maintenance slot.
* The plan's geometry of one bucket per bank cannot produce a cuckoo move,
  because the victim's other bucket is then the full bucket of the other
  bank. The model therefore uses two one-way buckets in bank 1, which keeps
  the four entry positions.

Counterexamples
---------------

Each case below was found by the models. The rule after it is proposed for
the specification, and the case should become a directed test.

F read at the flag check
~~~~~~~~~~~~~~~~~~~~~~~~

A bundle whose last record is an add of K2 commits as generation 8 at cycle
t, and an open is waiting.

.. table::

   ====== ===============================================================
   cycle  event
   ====== ===============================================================
   t      commit accepted, G = F = 8
   t+7    K2 enters, tagged 8
   t+8    bank read issued, K2 is pending-add in bank 0, F = 8
   t+9    first sweep slot, K2 written active, walk ends, open accepted,
          F = 9 from t+10
   t+10   flag check: 8 against the sampled 8 gives a hit; 8 against the
          live 9 makes the pending-add invisible
   t+11   with the live F the packet misses K2, which generation 8 holds
   ====== ===============================================================

Rule: F is sampled in the cycle in which the bank and stash reads are issued
and travels with the read data to the flag check.

F sampled at the read for the miss policy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a commit F equals G, so a packet that reads before the next open
samples F equal to its own generation.

.. table::

   ====== ===============================================================
   cycle  event
   ====== ===============================================================
   c      K1, absent from every rule set, enters under generation 8
   c+1    read issued, F = 8 sampled
   c+2    open accepted, F = 9 from c+3
   c+3    miss policy command writes the pending value, dirty set
   c+4    result: the packet misses, and dirty with 8 equal to the sampled
          F selects the pending policy of generation 9
   ====== ===============================================================

Rule: the miss policy (and an LPM root) is selected from the dirty bit, the
pending and active values and F as they are in one cycle. It never uses the F
carried from the bank read.

Drain shorter than the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The variant with ``DRAIN`` 6:

.. table::

   ====== ===============================================================
   cycle  event
   ====== ===============================================================
   t      commit accepted, G = 8
   t+3    K1 enters, still tagged 7
   t+4    bank read issued
   t+6    first sweep slot, while the packet tagged 7 is at its flag
          check and reaches the result stage in t+7
   ====== ===============================================================

A policy flip written by the sweep in t+6 is seen by that packet in t+7. With
an empty log the walk also ends in t+6, and a waiting open sets F = 9. The
generations 7 and 9 have the same parity, so the packet would then take the
new bundle's pending flags and policy as its own. Both cases were found in
different runs. Rule: the first sweep slot lies at least the tag lag plus the
stages from entry to the result after the commit point (7 cycles in the
model, 100 in the design with its margin), and the open waits for the drain
even when the log is empty.

Rollback shows a key twice under the abandoned generation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first run of the message model checked for a single copy under both
generations at all times and failed:

#. A bundle adds K2 and commits, so K2 is active in slot 0.
#. The next bundle deletes K2 (slot 0 becomes pending-delete, record 0) and
   adds it again (slot 1 becomes pending-add, record 1), then aborts.
#. The rollback walks record 0 first, so slot 0 is active again while slot 1
   is still pending-add. Under the abandoned generation F, K2 is visible
   twice until record 1 empties slot 1.

No packet carries F during a rollback, and the walk after a commit does the
same to the old generation, which no packet carries after the drain. The
invariant now checks only the generations in use. Rule: during a rollback
only G is meaningful, so no lookup and no engine check may evaluate flags
under F until the rollback has finished. The open already waits for the
rollback, and a failed bundle's later operations do not execute. The walk
order is then free, and both walks go forward.

What the models leave out
-------------------------

The message model leaves out entry values, placement, cuckoo moves and the
stash (slots are interchangeable), the length of the drain, the ACL and LPM
tables with their trie blocks, the register port and reset. Failures for
bad commands and missing resources are represented by DUPLICATE, NOT_FOUND,
TABLE_FULL and LOG_FULL, which roll back the same way. The FIFOs hold one
command each, so a host that stops reading completions while it waits to
send was not modelled. Liveness is checked through deadlock detection only.
The liveness properties of rumur could not finish at this size within the
time limit.

The pipeline model leaves out the command and completion streams and their
statuses, closing a failed bundle (a rollback ends the bundle), layout
commands, the bucket reads of the update engine (it decides on acceptance),
cuckoo paths longer than one move, buckets of more than one way, ACL and LPM
tables, trie copy-on-write and block freeing, and reset. TABLE_FULL cannot
be reached with two keys and three log records. Generations are kept as
parity, so the 16-bit counter itself is checked only in the message model.

Formal proofs
=============

Two SymbiYosys proofs check the flag protocol on the RTL at small sizes.
Each wraps an unchanged unit in an abstract environment whose inputs the
solver chooses, and states its properties as immediate assertions in the
harness. The same properties are written as concurrent assertions in a
checker bound to the harness, and the simulator runs that checker with random
stimulus. Harnesses, checkers and ``.sby`` files are in ``dv/formal``.

``make formal`` runs every task of every ``.sby`` file except the fault
tasks, each under ``FORMAL_TIMEOUT`` (900 s), and fails on any result other
than PASS (FAIL, ERROR, UNKNOWN or a time-out). ``make formal-faults`` plants
each fault listed below in a copy of one RTL file and passes only when the
fault task then fails. Output goes to ``FORMAL_BUILD`` (default
``build/formal``).

Both proofs run at bit level (``memory_map`` and ``techmap`` before the
solver), so that entry fields outside the cone of the properties drop out.
``dmt_formal_ff_map.v`` turns one-bit gate flops back into word-level ones,
because the trace writer of this Yosys release fails on a boolean state and
would report a failing proof as ERROR without a trace.

Exact-match engine
------------------

``dmt_em_flag_env`` instantiates ``dmt_em_engine`` with ``KEY_W`` 2 and
``BUCKET_W`` 1: four keys, two buckets of four ways in each bank and the
16-entry stash. A key's value is one bit, stored in the lowest bit of the
action pointer. The other action bits and the log index are written as zero
and are not compared. The environment writes ways 0 and 1 and stash slots 0
and 1 only, ten slots in all, while every property covers all 32 slots. The
simulation uses all four ways and four stash slots.

The environment keeps the bundle phase (idle, open, drain, sweep or
rollback), the parities of G and F, which it drives onto the engine, and a
shadow of the rule set of each generation parity: for each key, whether it is
present and its value. It reads the table back through the hierarchy (the
bank memories and the exported stash). It makes at most one maintenance step
a cycle, and a bank step takes effect only in a cycle in which the engine
accepts it.

.. table:: Maintenance steps of the environment

   ============== ========================================== ==========================
   step           allowed when                               shadow
   ============== ========================================== ==========================
   add            bundle open, key absent from the new set,  key present in the new
                  target empty (or the vacated source of a   set with the written
                  move) in one of the key's two buckets or   value
                  in the stash; written pending-add
   delete         bundle open, no move in progress, target   key absent from the new
                  active (written pending-delete) or         set
                  pending-add (written empty)
   move           bundle open, source active, target empty   unchanged
                  (or the vacated source of the previous
                  move) and a place of the key; the copy is
                  written first
   remove         a move in progress; its source is written  unchanged
                  empty
   sweep write    after the drain, target pending:           unchanged
                  pending-add becomes active, pending-delete
                  empty
   rollback write after an abort, target pending:            unchanged
                  pending-add becomes empty, pending-delete
                  active
   read           any cycle, any bank bucket                 unchanged
   ============== ========================================== ==========================

An open is allowed in idle, or in the cycle of the last sweep or rollback
write. It sets F to G + 1 and starts the new set as a copy of the committed
one. A commit (G becomes F) and an abort are allowed in an open bundle with no
move in progress and no table step in that cycle. The drain and the walk may
end in any cycle, the walk only once no pending flag is left. A lookup can be
presented every second cycle. It carries G, and during the drain either G or
the previous generation. The harness thus asks less of the drain than the
design gives it: a packet of the old generation may still issue its bank read
in the first cycle of the sweep.

.. table:: Properties of the exact-match proof

   =============================== ==========================================================
   assertion                       property
   =============================== ==========================================================
   ``a_result_matches_generation`` five cycles after each lookup, a hit with the value held
                                   by the rule set of the lookup's generation, or a miss when
                                   that set lacks the key (no mixed state)
   ``a_table_matches_shadow``      under each generation a packet can carry, the visible
                                   entries are those of the shadow rule set, with its values
   ``a_copies_identical``          the visible copies of a key agree
   ``a_single_copy``               a key has one visible copy at most, or two during a move
   ``a_move_source_held``          during a move the source is active and the key has
                                   exactly two active copies
   ``a_flags_legal``               every slot is empty, active, pending-add or
                                   pending-delete
   ``a_no_pending_when_idle``      no pending flag outside a bundle, a drain or a walk
   ``a_placement``                 every bank entry lies in its key's bucket
   ``a_unused_empty``              slots the environment never writes stay empty
   ``a_owner_generation``          F differs from G in parity from the open to the commit
                                   and through a rollback, and equals it in the drain and
                                   the sweep
   ``a_clean_before_init``         before the table opens, the cleared buckets and the stash
                                   are empty and no bundle has started
   ``a_maint_progress``            a maintenance request refused in one cycle is taken in
                                   the next
   ``a_init_in_time``              the table opens within two cycles (one per bucket) of
                                   reset
   =============================== ==========================================================

Eight cover statements must be reached as well: a lookup that sees a
pending-add under the new generation, an old-generation lookup that sees a
pending-delete, a lookup of a key during its move, a stash hit, an open with
a lookup between its read and its flag check, a commit in the cycle a key is
presented, a rollback write that restores an entry, and a maintenance read
right after a lookup read.

Bundle controller
-----------------

``dmt_bundle_gen_env`` instantiates ``dmt_bundle_ctrl`` at full size. The log
holds 1,024 records, so the proof cuts the log's read data and cancel bits
(Yosys ``cutpoint``) into values that are free in every cycle. The walk then
runs its real count, pacing and skid buffer over arbitrary records, which is
enough because the properties concern timing only. The environment plays the
update engine. It sends one request at a time and holds it until taken: OPEN
in IDLE, CLOSE only after a commit taken with a bundle open, ABORT with a
bundle open or failed, FAIL with a bundle open and not failed. A commit is
taken only with no request in flight, and a CLOSE it owes blocks every other
request. Appends, cancels of a logged index and miss-policy writes come only
in OPEN, never in the cycle of a commit or a request. The walk's ready is
free.

.. table:: Properties of the bundle controller proof

   ============================ ==============================================================
   assertion                    property
   ============================ ==============================================================
   ``a_generation_at_commit``   G changes exactly four cycles after a commit taken in OPEN
                                (at the end of cycle t + 3), and at no other time
   ``a_generation_step``        G changes by one
   ``a_owner_at_open``          F changes only in the cycle after an open is taken
   ``a_owner_after_open``       after an open, F is G + 1 in parity
   ``a_owner_generation``       F differs from G in parity in OPEN, FAILED and ROLLBACK and
                                equals it in DRAIN and SWEEP
   ``a_sweep_after_drain``      no sweep write within 100 cycles (``DRAIN_CYCLES``) of the
                                change of G
   ``a_walk_state``             sweep writes only in SWEEP, rollback writes only in ROLLBACK
                                or FAILED
   ``a_open_without_walk``      an open is taken only in IDLE with no walk write presented
   ``a_drain_bounded``          DRAIN ends within 100 cycles of the change of G
   ============================ ==============================================================

Only the unbounded proof adds invariants on the controller's own registers
(``FORMAL_INDUCTION``): the commit stages match the harness's history of
commits, the drain counter plus the cycles since the change of G equal 99 in
DRAIN, the walk is busy exactly in the states that own it, and every commit
stage is followed by its CLOSE. The bounded runs leave them out, so that a
fault is reported by the property it breaks.

Results
-------

The proofs were run with ``make formal`` and the faults with ``make
formal-faults`` on the project machine, which was shared with other jobs
(load average 8 to 40). Times are wall-clock and include building the model.
Under a heavier load the exact-match proof took 119 s.

.. table:: Formal results

   ============ ======== ============= ============================================ =======
   harness      task     engine        result                                       time
   ============ ======== ============= ============================================ =======
   exact match  prove    smtbmc Yices  PASS, k-induction: base case to depth 10,    73 s
                                       induction step of 5 cycles
   exact match  cover    smtbmc Yices  PASS, 8 of 8 covers reached, steps 4 to 10   36 s
   bundle       prove    smtbmc Yices  PASS, k-induction: base case to depth 12,    3 s
                                       induction step of 4 cycles
   bundle       cover    smtbmc Yices  PASS, 4 of 4 covers reached, steps 8 to 10   4 s
   ============ ======== ============= ============================================ =======

Both proofs are unbounded. The bundle covers stop at depth 24, so a sweep
write and an open after a commit, which lie beyond the 100-cycle drain, are
not among them: a cover that deep took 7 minutes on this machine. The fault
run ``drain_cut_short`` reaches a sweep write at step 102, and the simulation
counts thousands of them.

Each fault task uses ABC: ``pdr`` for the exact-match engine and ``bmc3`` to
depth 112 for the controller. Every planted fault is caught.

.. table:: Planted faults

   ========================== ========================= ============================================== ================================= ===== =====
   fault                      file                      change                                         first failing assertion           step  time
   ========================== ========================= ============================================== ================================= ===== =====
   ``live_owner``             ``dmt_em_engine.sv``      flags compared at s3 against the live F        ``a_result_matches_generation``   11    26 s
                                                        instead of the F sampled at the read
   ``pending_delete_visible`` ``dmt_pkg.sv``            pending-delete visible to the owner            ``a_result_matches_generation``   15    37 s
                                                        generation
   ``write_in_lookup_slot``   ``dmt_slot_arbiter.sv``   maintenance granted in the lookup read cycle   ``a_placement``                   5     19 s
   ``drain_cut_short``        ``dmt_bundle_ctrl.sv``    drain counter loaded 10 cycles short           ``a_sweep_after_drain``           102   12 s
   ``commit_early``           ``dmt_bundle_ctrl.sv``    commit point one cycle early                   ``a_generation_at_commit``        7     3 s
   ``owner_is_generation``    ``dmt_bundle_ctrl.sv``    an open sets F to G instead of G + 1           ``a_owner_after_open``            3     2 s
   ========================== ========================= ============================================== ================================= ===== =====

In the ``live_owner`` trace a bundle adds K0 and commits in cycle 5. In cycle
6 a lookup of K0 under the old generation is presented and the drain ends. In
cycle 7 its bank read finds K0 pending-add and samples F, which makes the
entry invisible. In cycle 8 the sweep makes K0 active and a new bundle opens,
which flips F. At the flag check in cycle 9 the faulty engine compares the old
generation with the new F, finds them equal, and the packet hits K0, which its
rule set does not hold.

Simulation of the same properties
---------------------------------

The tests ``formal_em_flags`` and ``formal_bundle_gen`` of ``dv/tests.list``
run each harness in the simulator for 200,000 and 400,000 cycles with random
choices and one reset half way, and the ``_x`` rows start the engine or the
controller from a random state. The bound checkers hold the concurrent form
of every property above. A run fails on any assertion and also when too few
cases of interest occurred. With seed 1 the exact-match run made 82,241
lookups (34,795 hits, 3,696 under the previous generation, 723 during a
move), 1,076 commits, 356 aborts and 466 moves, and the controller run made
632 commits, 131 failed and 195 aborted bundles and 5,595 sweep writes. Each
planted fault above also fails its simulation run.

What the proofs leave out
-------------------------

The exact-match proof leaves out the bundle log: the environment ends a walk
when no pending flag is left, rather than after the last record, and does not
model cancel bits or the order of the walk. It makes one maintenance step a
cycle, moves entries only within an open bundle, and keeps generations as
parity. The ACL and LPM engines, the miss policies and the sequencer, which
carries the generation tag across tables, are not in either proof. The
controller proof leaves out record contents, so it says nothing about what a
walk writes, only when. The 16-bit generation counter is checked there alone.
