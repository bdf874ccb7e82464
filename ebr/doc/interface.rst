.. ===========================================================================
.. interface.rst : ports, timing and meeting rules of ebr_top
.. ===========================================================================

=====================================
Eindhoven-BRU interface specification
=====================================

1. Overview
===========

Eindhoven-BRU (ebr_top) tracks every branch of an out-of-order RV64GC core
from rename to commit. It hands out branch tags at rename, checks each branch
result against the path that fetch followed, and recovers fetch and rename
from the oldest mispredict. Rename, the reorder buffer (ROB), the execute
units, fetch and the direction predictor sit outside the block.

The block has one clock (``clk_i``) and one active-low asynchronous reset
(``rst_ni``). Every output comes from a flop. Cycle names used below:

* cycle *a*: a rename group is presented and accepted,
* cycle *t*: a branch result is presented (stage R1),
* cycle *t+1*: the oldest mispredict is selected (stage R2),
* cycle *t+2*: kill and redirect are visible at the outputs (stage K),
* cycle *f*: a flush is presented on the commit port.

All state changes named "at the end of" a cycle take effect at the rising
clock edge that ends it and are visible in the next cycle.

2. Build parameters
===================

Each build selects its own copy of ``ebr_config_pkg``. The table lists the
values that change between builds.

=========================== ======= ======= ======
Parameter                   Large   Small   Formal
=========================== ======= ======= ======
``WIDTH`` (W)               8       4       2
``ROB_ENTRIES``             512     192     8
``PHYS_REGS``               384     192     12
``LOG_REGS``                64      64      4
``TAGS``                    128     48      8
``PORTS``                   4       2       2
``CHECKPOINTS``             32      12      2
``REPLAY_MAX`` (S)          64      64      7
``CHECKPOINT_RESERVE`` (R)  8       3       1
``RESTORE_LIMIT``           11      19      7
=========================== ======= ======= ======

The free list seen by the block has ``FREELIST_ENTRIES = PHYS_REGS -
LOG_REGS`` entries (320, 128 and 8). The program counter, return-stack entry
and event address are 64 bits wide. The folded history and history pointer
are 10 bits, the path history is 16 bits and the return-stack pointer 5 bits.

2.1 Tags and ROB indices
------------------------

A tag (``tag_t``) and a ROB index (``rob_t``) hold an index and one wrap
bit. The index counts from 0 to ``TAGS - 1`` (or ``ROB_ENTRIES - 1``), then
returns to 0 and the wrap bit toggles. Of two live values, the smaller index
is older when the wrap bits are equal, and the larger index is older when
they differ. Live values never span more than ``TAGS`` (or ``ROB_ENTRIES``)
positions, so the rule is exact.

3. Ports
========

The port types are packed structs of ``ebr_pkg``. The table lists the ports
of ebr_top.

=========================== ====== ========================== ======================================
Port                        Dir    Type                       Purpose
=========================== ====== ========================== ======================================
``clk_i``                   in     logic                      core clock
``rst_ni``                  in     logic                      asynchronous reset, active low
``rename_ebr_group_i``      in     ``rename_group_t``         rename group, up to W slots
``ebr_rename_status_o``     out    ``rename_status_t``        free tags, next tag, rename block
``ebr_rename_restore_o``    out    ``restore_t``              restored map and free-list head
``rob_ebr_commit_i``        in     ``commit_t``               commit count and flush
``execute_ebr_result_i``    in     ``resolution_t [PORTS]``   branch results
``ebr_core_kill_o``         out    ``kill_t``                 kill tag and squash mask
``ebr_fetch_redirect_o``    out    ``redirect_t``             fetch redirect with front-end state
``core_ebr_event_i``        in     ``event_t [5]``            wrong-path events
``csr_ebr_request_i``       in     ``csr_request_t``          register request
``ebr_csr_ready_o``         out    logic                      register request accepted
``ebr_csr_response_o``      out    ``csr_response_t``         register read data
=========================== ====== ========================== ======================================

3.1 Rename group
----------------

A rename group is presented in cycle *a*. The table lists the fields of one
slot (``rename_slot_t``).

=========================== ============ ================================================
Field                       Width        Meaning
=========================== ============ ================================================
``valid``                   1            slot holds an instruction
``rob``                     ``rob_t``    ROB index of the instruction
``destination_valid``       1            instruction writes a renamed register
``destination_logical``     6 (2)        logical register (x0-x31, f0-f31)
``destination_physical``    9 / 8 (4)    physical register taken from the free list
``branch``                  1            instruction takes a branch tag
``info.pc``                 64           branch PC
``info.kind``               3            conditional, jump, indirect, call, return
``info.compressed``         1            two-byte instruction
``info.predicted_taken``    1            predicted direction
``info.predicted_target``   64           predicted target (see below)
``info.low_confidence``     1            predictor confidence is low
``info.folded_history``     10           folded global history
``info.frontend``           95           history pointer, path history, return-stack pointer and top entry
=========================== ============ ================================================

The group also carries ``freelist_head``, the free-list head before the
group. Rename must keep these rules:

* Valid slots are contiguous from slot 0, and their ROB indices are
  consecutive (slot *i* holds slot 0's index plus *i*).
* The group's branch count never exceeds ``free_tags`` of the same cycle.
  A branch slot gets tag ``next_tag`` plus the number of branch slots below
  it.
* No group is presented while ``block`` is high. The block also ignores
  slots presented then.
* Each slot with ``destination_valid`` takes one free-list entry, so the
  head after slot *k* is ``freelist_head`` plus the number of such slots from
  0 to *k*, modulo ``FREELIST_ENTRIES``.
* For a conditional branch, ``predicted_target`` is always the decoded
  taken target (PC plus immediate), whatever the predicted direction. Jumps
  and calls are predicted taken.
* ``frontend`` is fetch's state before the branch. On a redirect fetch
  applies the branch itself again, using the kind and direction it is given.

After reset the rename map is the identity (logical register *r* maps to
physical register *r*) and the free-list head is 0. The block's own copies
start from the same values.

3.2 Rename status and restore
-----------------------------

The table lists the rename status fields (``rename_status_t``), all
registered.

=============== ================ ===============================================
Field           Width            Meaning
=============== ================ ===============================================
``free_tags``   8 / 6 (4)        free tags in this cycle
``next_tag``    ``tag_t``        tag of the first branch of a group this cycle
``block``       1                rename must not present a group
=============== ================ ===============================================

``free_tags`` is exact for the cycle in which it is seen. A tag freed at
commit or squashed by a kill at the edge that ends cycle c is counted from
cycle c+1.

``ebr_rename_restore_o`` (``restore_t``) is a one-cycle pulse with the map
(``LOG_REGS`` physical register numbers) and the free-list head that rename
must take. In a cycle with ``restore.valid`` high, ``block`` is low and
rename applies the restore before it renames a group presented in the same
cycle.

3.3 Commit
----------

``rob_ebr_commit_i`` (``commit_t``) carries ``count``, the number of
instructions committed in this cycle (0 to W), counted from the block's own
copy of the ROB head, and ``flush`` with ``flush_head``. On a flush the count
of the same cycle is applied first and the ROB head copy then becomes
``flush_head``. The ROB head copy starts at 0 after reset.

The ROB must keep two rules:

* Every committed branch has been resolved.
* A branch whose result was presented in cycle *t* commits no earlier than
  *t+3*, and no younger instruction commits or traps before then. A kill for
  that branch has then been applied to the ROB.

3.4 Resolution
--------------

Each port of ``execute_ebr_result_i`` (``resolution_t``) carries ``valid``,
``tag``, ``taken`` and ``target``. Every valid result is taken in the cycle
it is presented. There is no backpressure. Execute must keep three rules:

* At most one valid result for one tag in one cycle, and one result per
  branch in its life.
* ``target`` is the actual target when ``taken`` is set. Jumps, calls,
  indirect branches and returns always report taken.
* No result for a squashed tag is presented later than one cycle after the
  kill or flush that squashed it. With the kill visible in cycle *k*, such
  results may come in *k* and *k+1* and never from *k+2*. The block drops
  them, and a tag squashed in *k* is handed out again no earlier than *k+1*,
  resolvable from *k+2*.

3.5 Kill and redirect
---------------------

The table lists the kill fields (``kill_t``). ``valid`` is a one-cycle
pulse in cycle *t+2*.

=============== ================ ===============================================
Field           Width            Meaning
=============== ================ ===============================================
``valid``       1                a recovery starts
``tag``         ``tag_t``        the mispredicted branch
``rob``         ``rob_t``        its ROB index
``squash_mask`` ``TAGS``         one bit per tag index, set for squashed tags
``early``       1                recovery started by a wrong-path event
=============== ================ ===============================================

Bit *i* of ``squash_mask`` is set for every tag index outside the circular
range from the queue head to the winner, both ends included. The winner and
every older live tag survive. Tags handed out in cycles *t* and *t+1* are
younger than the winner and are covered. The core squashes the ROB entries
younger than ``rob`` and every operation whose tag bit is set.

The table lists the redirect fields (``redirect_t``). ``valid`` is high in
exactly the cycles in which the kill is valid.

=============== ================ ===============================================
Field           Width            Meaning
=============== ================ ===============================================
``valid``       1                fetch restarts
``pc``          64               actual target if taken, else PC + 2 (compressed) or PC + 4
``frontend``    95               the branch's front-end state from its rename slot
``kind``        3                the branch kind
``taken``       1                actual direction
=============== ================ ===============================================

4. Resolution and recovery
==========================

4.1 Resolution
--------------

In R1 (cycle *t*) each valid result is checked against the live tags. A
result for a tag that is not live is dropped. A kept result marks its branch
resolved at the end of *t*. The result is a mispredict when the actual
direction differs from the branch's current direction, or when both are
taken and the targets differ. The current direction and target are the
predicted ones until a recovery replaces them. The comparison is the same
for every kind.

In R2 (cycle *t+1*) each mispredict of R1 is dropped if its tag is no longer
live, or if a recovery is in progress and the tag is younger than that
recovery's branch. A mispredict on the branch of the recovery in progress
itself is kept. The oldest of the rest wins. A mispredict that loses is not
acted on (the winner's kill squashes it).

4.2 Recovery
------------

At the end of R2 the winner's recovery is applied inside the block:

* every tag in the squash mask is freed, and the next tag becomes the
  winner's tag plus one,
* the winner's current direction and target become the actual ones and the
  winner stays resolved,
* the checkpoint policy's replay counter and covering pointer are set from
  the winner's record (section 5),
* the restore engine abandons any walk or restore in progress and starts
  the winner's.

In cycle *t+2* the kill and redirect are visible and ``block`` is high.
``block`` stays high through the cycle before the restore pulse and is low in
the restore cycle. A new recovery in the cycle a restore would have been
loaded cancels that restore and keeps ``block`` high, so a second recovery of
the same branch restarts from its base.

4.3 Restore
-----------

Every restore replays the rename log on top of a base map. The base is the
winner's covering checkpoint when all of these hold:

* the winner's covering pointer is valid,
* the checkpoint is valid and its owner is the tag recorded with the
  pointer, checked in R2,
* that owner lies between the queue head in R2 and the winner, both
  included.

The checkpoint holds the map and free-list head right after its owner's slot,
and the replay runs from the entry after the owner to the winner's entry.
Otherwise the base is the committed map and committed free-list head in
*t+2*, and the replay runs from the ROB head of *t+2* to the winner's entry.
Let *n* be the number of entries replayed (0 when the winner owns its
checkpoint). The restore engine replays W entries per cycle, and the youngest
write to a logical register wins. The free-list head is counted forward by
one for each replayed entry with a destination.

The restore pulse carries exactly the rename map right after the winner's
own slot (a jump or call link included) and the free-list head after it. It
is visible in cycle *t+3+ceil(n/W)*. Section 5 bounds *n* by ``REPLAY_MAX``,
so the restore comes no later than *t+11* in the large build and *t+19* in
the small build.

4.4 Flush
---------

A flush in cycle *f* is the oldest recovery of all:

* results presented in *f* and mispredicts in R2 in *f* are dropped, and
  no kill or redirect is loaded in *f*,
* any walk or restore in progress is abandoned,
* every tag is squashed at the end of *f*, and the next tag is unchanged, so
  a group presented in *f* hands out no tag,
* every checkpoint is freed, the covering pointer becomes invalid and the
  replay counter is cleared.

In *f+1* the restore pulse carries the committed map and committed free-list
head, including the commits of cycle *f*, and ``block`` is low. The block
never kills or redirects for a flush.

5. Checkpoint policy
====================

A replay counter counts the log entries renamed since the last checkpoint on
the current path. It saturates at ``REPLAY_MAX + 1``. For a branch in slot
*k* of a group, with counter value *C* at the start of the group, the replay
length is *C + k + 1*.

* The first branch of the group whose replay length exceeds ``REPLAY_MAX``
  gets a forced checkpoint.
* With no forced checkpoint in the group, the first low-confidence branch
  gets a checkpoint when more than ``CHECKPOINT_RESERVE`` checkpoints are
  free.
* At most one branch per group gets a checkpoint.

A branch that gets a checkpoint owns it and has replay length 0. A later
branch of the same group is covered by it, with the slot distance as its
replay length. The other branches are covered by the covering pointer of the
previous groups with replay length *C + k + 1*. After the group the counter
holds the entries since the last checkpoint.

A checkpoint taken in cycle *a* holds the map after its owner's slot and is
readable from *a+1*. It is freed at the end of the cycle after its owner
stops being live (committed or squashed), and at a flush. Forced checkpoints
that are live together are more than ``REPLAY_MAX`` entries apart within one
ROB span, so at most ``CHECKPOINT_RESERVE`` of them exist and a forced
checkpoint always finds a free one. The restore rules of section 4.3 then
bound *n* by ``REPLAY_MAX``.

6. Reset
========

While ``rst_ni`` is low, and for two clock edges after it rises, the block
is in reset: ``free_tags`` is 0, ``block`` is high, ``ebr_csr_ready_o`` is
low, no pulse output is valid and every input is ignored. The first cycle
after that accepts a full group, results and a commit. After reset
``free_tags`` equals ``TAGS``, ``next_tag`` is tag 0 with wrap bit 0, the maps
are the identity, the free-list heads are 0, the ROB head copy is 0,
every checkpoint is free, and every distance and indirect-target entry is
invalid.

7. Meeting rules
================

The table lists what happens where two requests meet on one tag, checkpoint,
map entry or RAM.

====================================================== =========================================================
Case                                                   Outcome
====================================================== =========================================================
Results on several ports in one cycle                  all taken; the oldest mispredict wins in R2
Two valid results for one tag in one cycle              protocol error, flagged by the checker
Result for a tag being squashed at the same edge        the squash wins; the branch stays free
Older mispredict during a younger walk                 the walk is abandoned and the older recovery starts
Younger mispredict during a walk                       dropped
Mispredict on the branch of the recovery in progress   acted on again, restore restarts from its base
Flush with a mispredict in R1 or R2, or during a walk  flush wins; nothing of the mispredict leaves the block
Commit and recovery in one cycle                       both applied; commits only free older tags
Group and recovery at the same edge                    the group's tags are squashed with its checkpoint
Capture write and restore read of one checkpoint       only after reallocation; the hit check fails, data unused
Restore and a group in one cycle                       rename applies the restore first
Speculative map update and restore at the same edge    the restore wins
====================================================== =========================================================

8. Wrong-path events and early recovery
=======================================

8.1 Event ports
---------------

``core_ebr_event_i`` has five ports: load-store 0 and 1, TLB, execute and
fetch. Each carries ``valid``, ``event_class``, ``rob``, ``pc``,
``folded_history``, ``address`` and ``tlb_misses``. Events are taken every
cycle with no backpressure. Fetch reports an event once its instruction has
a ROB index. Like results, an event for a squashed instruction may come in
the kill cycle and the next one, and never later. The table lists the event
classes and the condition under which each is accepted.

=== ============================ ==========================================================
Id  Class                        Accepted when
=== ============================ ==========================================================
0   null-page access             ``address`` is below the null-page limit
1   store to a read-only page    always
2   access outside mapped range  always
3   several TLB misses           ``tlb_misses`` is at least the TLB threshold
4   mispredict under mispredict  raised inside the block only, never taken from a port
5   return-stack underflow       always
6   misaligned fetch target      always
7   divide by zero               always
=== ============================ ==========================================================

An event is also accepted only when its class is enabled in the class
enable mask. A wrong-path event never causes a trap. The instruction that
raised it keeps its exception in the ROB and traps only if it reaches
commit. Early recovery never changes architectural state.

8.2 Mispredict under mispredict
-------------------------------

The collector keeps a registered copy of the oldest unresolved branch, so
that the search over all tags stays out of E1. In cycle *c* the copy holds
the oldest live branch that was unresolved or marked at the start of cycle
*c-1*. When there is none, it holds the first branch of the group accepted
in cycle *c-1*, if that group has one. The results, recoveries decided in
R2 and commits of cycle *c-1* are not yet seen. The copy holds no branch in
the cycle after a flush or in the first cycle after reset.

A counter rises by one for each normal recovery (``kill.early`` low) whose
branch is younger than the branch in the copy in its R2 cycle. When the
branch in the copy changes, the counter clears first.
When the counter reaches the threshold, an event of class 4 is raised with
the ROB index, PC and folded history of the mispredicted branch that reached
it, and the counter clears. This event
enters E1 in the kill cycle (cycle *t+2* of that branch's result) beside the
port events. The threshold is reached when the count is at least
the threshold, so a threshold of 0 acts as 1. The class enable mask applies
to this event too, and the counter keeps counting while class 4 is masked. A
recovery decided in a flush cycle is not counted.

8.3 Pipeline
------------

The table follows an event presented in cycle *e*.

====== ===== ===================================================================================
Cycle  Stage Work
====== ===== ===================================================================================
e      E1    class and filter checks, squash check, oldest accepted event, false-alarm check,
             table index formed and both tables read
e+1    E2    entry check, target ROB index, log entry and branch record of the target,
             new path formed, record taken
e+2    R2    target checked again, joins the oldest select
e+3    K     kill (``early`` set) and redirect leave the block
====== ===== ===================================================================================

In E1 an event is dropped when a recovery decided in R2 in cycles *e-2*, *e-1*
or *e* has a branch older than the event's instruction, or when a flush
comes in cycle *e*. Of the events left, the oldest by ROB index is taken and
the others are dropped and counted. Of two events with one ROB index, the one
on the lower port wins, and the internal event of class 4 comes last. The
event is a false alarm when the copy of section 8.2 holds no branch in
cycle *e* or its branch is not older than the event's instruction. A false
alarm is counted and nothing else happens. A result presented in cycle
*e-1* is not yet seen, so an event whose only older unresolved branch
resolved in *e-1* is not a false alarm. It takes a record and is trained as
any other event.

The table index is ``pc[10:1] XOR folded_history`` (10 bits) for the
distance table. The indirect-target table uses the low 8 bits of the same
index. The formal build uses the low bits of both at its smaller sizes.

In E2 a prediction is made when early recovery is enabled, the distance
entry is valid and its confidence is at least 2. The target ROB index is the
event's ROB index minus the distance. No recovery is made when any of these
holds:

* the target lies outside the live window (older than the ROB head, or not
  older than the event's instruction),
* the target's log entry is not a branch,
* the target branch is resolved or marked,
* the target is a jump or a call,
* the target is an indirect branch or a return and the indirect-target
  entry is not valid,
* a recovery decided in R2 in cycle *e+1* squashes the event's instruction,
  or a flush comes in *e+1*.

A conditional target gets the other direction. Its target stays the decoded
taken target, so the new redirect goes to the taken target or to the
fall-through. An indirect target or return gets the taken direction and the
target held in the indirect-target table.

In R2 the candidate is dropped when its branch is no longer live or not
unresolved, when a result for its tag is presented in the same cycle (the
resolution wins), when a flush comes, or when a port mispredict of the same
cycle that is kept in R2 is older than the event's instruction (the evidence
is squashed). Otherwise it joins the oldest select with its branch's tag.
When it wins, the recovery proceeds as in section 4.2, except that the
branch is marked instead of resolved, its current direction and target
become the new path, the record number is stored with it and ``kill.early``
is set. The redirect carries the new path.

A marked branch resolves like any other. Its result is checked against the
new path. A match confirms the early recovery. A mismatch is an ordinary
mispredict and causes the second recovery, which is acted on even while the
early recovery's restore is still running (section 4.1).

8.4 Event records and training
------------------------------

Eight event records (two in the formal build) hold what training needs: the
table index, the event's ROB index and the distance entry read in E1. A
record is taken in E2 for every event that is not a false alarm. With no
record free, the prediction is still made, the training is lost and
"records unavailable" is counted.

A record is trained at the first outcome below:

* A recovery at another, older branch B (normal or early, from another
  record) squashes the event's instruction. The distance from B to the
  event is written. When the entry was valid and held the same distance the
  confidence rises by one (saturating at 3). When it held another distance,
  the confidence falls by one, and when it was already 0 the distance is
  replaced and the confidence stays 0. An invalid entry is written with the
  distance and confidence 1. A normal recovery at
  an indirect branch or return also writes its actual target into the
  indirect-target table and sets that entry valid.
* The record caused the early recovery that squashed its own event. It is
  not trained by that squash and waits for its marked branch. The confidence
  rises when the branch resolves on the new path and falls when it does not
  (an indirect branch or return then writes its actual target). The record
  is freed untrained if the marked branch is squashed.
* The event's instruction commits (it is older than the ROB head). The
  confidence falls by one. A record whose entry was invalid is freed with no
  write. This outcome is taken at the end of the cycle after the commit,
  once the ROB head copy has passed the event's instruction.

A flush frees every record untrained. A training write due in the flush
cycle is dropped with its record. Training writes go through the same
single port as the lookups. A lookup has priority and a training write waits
in its record, except that with no record free the oldest waiting write
(by event age) goes first and the lookup of that cycle is lost. The write
uses the entry that the record read at its lookup, so the last write to an
entry wins. The rules below settle the timing of records:

* An outcome is taken at the end of the cycle in which it happens (R2 for a
  recovery, R1 for the result of a marked branch), and the write can go from
  the next cycle. A squash and a marked result at the same edge free the
  record untrained.
* A record is taken in E2 even when the recovery decided in R2 in that cycle
  squashes the event, and it is then trained at once with the distance to
  that recovery's branch. A record is also taken when early recovery is
  disabled.
* A false alarm and a dropped event make no lookup, so a waiting write can
  go in that cycle. A lookup lost to a forced write ends its event (no record,
  no prediction, nothing counted).
* Waiting writes go oldest first by event ROB index (wrap rule), ties to the
  lower record number. Free records are taken lowest number first. A record
  freed at an edge can be taken from the next cycle.
* A candidate younger than a recovery in progress is dropped in R2, as any
  mispredict is (section 4.1).
* Every register field that acts on an event (the enable, the class mask,
  the limit and the thresholds) is taken from the register values at the
  start of the event's E1 cycle and travels with the event.

9. Register map
===============

Registers are 64 bits wide at 8-byte aligned addresses on a 12-bit byte
address. ``ebr_csr_ready_o`` is high in every cycle after reset, so one
request is accepted per cycle. A read returns its data in the cycle after
the request (``ebr_csr_response_o.valid``). A write takes effect at the end
of its cycle, so an event in the same cycle sees the old value. Addresses
not in the map read 0 and ignore writes. The table lists the registers.

======= ==================== ====== ======================================================
Address Name                 Access Contents
======= ==================== ====== ======================================================
0x000   ``CONTROL``          RW     bit 0 early recovery enable, bits 15:8 class enable mask
0x008   ``NULL_PAGE_LIMIT``  RW     null-page limit (64 bits)
0x010   ``THRESHOLDS``       RW     bits 3:0 mispredict-under-mispredict threshold,
                                    bits 11:8 TLB threshold
0x100   ``MISPREDICTS``      RW     normal recoveries acted on
0x108   ``RESTORES``         RW     restores straight from a checkpoint (no replay)
0x110   ``WALKS``            RW     restores that replayed the log
0x118   ``EARLY``            RW     early recoveries
0x120   ``EARLY_CONFIRMED``  RW     marked branches resolved on the new path
0x128   ``EARLY_UNDONE``     RW     marked branches that caused a second recovery
0x130   ``FALSE_ALARMS``     RW     false alarms
0x138   ``EVENTS_DROPPED``   RW     events dropped by the one-per-cycle pick
0x140   ``NO_RECORD``        RW     events that found no free record
======= ==================== ====== ======================================================

The fields of ``CONTROL`` (0x000) are listed in the table below.

========= ================== ===== =============================================
Bits      Field              Reset Meaning
========= ================== ===== =============================================
0         ``EARLY_ENABLE``   1     predictions may start early recoveries
15:8      ``CLASS_ENABLE``   0xFF  bit *n* accepts events of class *n*
========= ================== ===== =============================================

``NULL_PAGE_LIMIT`` (0x008) holds one 64-bit field. A null-page event is
accepted when its address is below it. The reset value is 0x1000.

The fields of ``THRESHOLDS`` (0x010) are listed in the table below.

========= ====================== ===== =========================================
Bits      Field                  Reset Meaning
========= ====================== ===== =========================================
3:0       ``NESTED_THRESHOLD``   3     mispredicts under an unresolved branch
                                       that raise an event of class 4
11:8      ``TLB_THRESHOLD``      4     outstanding TLB misses that make a TLB
                                       event acceptable
========= ====================== ===== =========================================

Each counter (0x100 to 0x140) holds one 64-bit field, described in the
register table above, with reset value 0.

The table lists the reset values. Bits not named read 0.

==================== ====================
Register             Reset value
==================== ====================
``CONTROL``          0x0000_0000_0000_FF01
``NULL_PAGE_LIMIT``  0x0000_0000_0000_1000
``THRESHOLDS``       0x0000_0000_0000_0403
counters             0
==================== ====================

A counter counts up by the events of each cycle and wraps at 2^64. Each
event is counted at the end of the cycle after the cycle of its stage,
because the pulses are registered once. The stages are: MISPREDICTS, EARLY and
EARLY_UNDONE in R2 (EARLY_UNDONE when the recovery of a marked branch's
mispredict is acted on), EARLY_CONFIRMED in R1, FALSE_ALARMS and
EVENTS_DROPPED in E1, NO_RECORD in E2, and RESTORES (no entry replayed) and
WALKS (at least one entry replayed) in the cycle that loads the restore pulse
of a recovery. Cancelled restores and the restore after a flush are not
counted. A write gives no response, and an address that is not a multiple of
8 is unmapped. A write
to a counter loads the written value. A write and a count in the same cycle
load the written value. A read returns the value held at the start of its
cycle, so the counts of that cycle are not included.
