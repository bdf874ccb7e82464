.. ===========================================================================
.. microarchitecture.rst : units, pipelines and storage of ebr_top
.. ===========================================================================

================================
Eindhoven-BRU microarchitecture
================================

1. Units
========

The block is built from the units in the table. Each unit has a bound
checker module in ``dv/checkers``.

======================== ========================= ====================================================
Unit                     Module                    Job
======================== ========================= ====================================================
Branch order queue       ``ebr_boq``               tags in program order, branch records, live and
                                                   resolved state, free at commit, squash at kill
Checkpoint store         ``ebr_checkpoint_store``  checkpoint policy, speculative map, capture,
                                                   checkpoint RAM, owner and valid per checkpoint
Restore engine           ``ebr_walker``            base select, log replay, restore pulse, rename block
Rename log               ``ebr_rename_log``        log by ROB index in W banks, ROB head copy,
                                                   committed map and free-list head
Resolution arbiter       ``ebr_resolve``           port intake, mispredict check, oldest select,
                                                   kill tag and squash mask, recovery statistics
Front-end repair         ``ebr_frontend_repair``   redirect PC and front-end state
Event collector          ``ebr_event_collector``   E1 filters, squash check, oldest event, false alarm,
                                                   mispredict-under-mispredict counter
Early-recovery control   ``ebr_early_recovery``    distance and indirect-target tables, E2 target pick,
                                                   new path, event records and training
Register block           ``ebr_csr``               register port, configuration, statistics counters
Reset synchronizer       ``ebr_reset_sync``        two-flop release of the asynchronous reset
RAM wrappers             ``ebr_ram_1r1w``,         flops or ASAP7 macros behind one interface
                         ``ebr_ram_1rw``
======================== ========================= ====================================================


2. Pipelines
============

2.1 Allocation and capture
--------------------------

The table follows a rename group accepted in cycle *a*.

====== ==================================================================================
Cycle  Work
====== ==================================================================================
a      tags from the tail, branch records written, log entries written, checkpoint
       policy picks at most one branch, the chosen checkpoint is marked valid with its
       owner, the group is registered
a+1    capture: speculative map (still before the group) with slots 0 to k of the
       registered group laid over it, written to the checkpoint RAM with the free-list
       head after slot k; the speculative map then takes the whole group
====== ==================================================================================

The speculative map is updated one cycle late so that the capture still sees
the mappings that later slots of the same group overwrite.

Branch records are banked by the low tag bits, and a group writes at most one
entry per bank. A slot's rank is the number of branches in the older slots of
its group, counted for each slot on its own. Each bank takes the slot whose
rank equals the bank's distance from the registered tail. The write window
holds the next W free tags from the tail and is formed from the registered
tail and free-tag count. Whenever the group
allocates a branch, every entry of the window is written, and an entry that
no slot reaches takes zeros. Such an entry is free and its record is never
read. Live and state bits are set for the allocated entries only.

Each bank is a module of its own inside the queue (``ebr_boq_bank``). Bank
b holds the entries whose tag index is b modulo W, entry e at row e / W. A
record read selects the row in every bank and then the bank by the low index
bits.

2.2 Resolution and recovery
---------------------------

The table follows a result presented in cycle *t*.

====== ==================================================================================
Cycle  Work
====== ==================================================================================
t      R1: record read per port, live check, mispredict check, resolved mark
t+1    R2: live checks, oldest select, winner record read, squash mask, checkpoint
       read and hit check; recovery applied to queue, policy and walker
t+2    K: kill and redirect visible, rename block high, base map chosen
t+3    restore pulse when no replay is needed
====== ==================================================================================

The R1 read of each port takes only the current direction, target and kind of
the record. The full record of the winner is read once in R2.

2.3 Oldest select
-----------------

The oldest select in R2 has ``PORTS + 1`` leaves: one per resolution port
and, last, the early-recovery candidate. The table gives the condition under
which each leaf is eligible.

=================== ==========================================================================
Leaf                Eligible when
=================== ==========================================================================
port *p*            a mispredict from port *p* was registered in R1 and its tag is still live
early candidate     the candidate is valid, its tag is live and unresolved, no result for
                    that tag is presented in the same cycle, and no eligible port leaf has a
                    ROB index older than the event's
=================== ==========================================================================

Every pair of leaves is compared straight from registers while the live
checks run, and the oldest eligible leaf wins as a one-hot vector. Of two
leaves with one tag the lower one wins, so a result beats the early
candidate for the same branch. The checkpoint store runs the hit check of
every leaf and reads the RAM whenever any leaf holds a candidate, with the
address picked by the one-hot winner. The front-end repair adds the
instruction length to the PC of every leaf and picks the winner's
fall-through the same way. The early candidate reaches both through its own
leaf, as a port mispredict does, and is never displaced by port traffic.

2.4 Recovery in progress
------------------------

The interface specification drops a mispredict in R2 when it is younger
than the recovery in progress (section 4.1). The arbiter has no separate
term for this rule, because the live check in R2 enforces it. A recovery at
branch P clears, at the end of its R2 cycle, the live bit of every tag
index outside the range from the queue head to P, including indices that
rename fills in that cycle. Rename block is high from the next cycle until
the restore cycle and the block ignores any group presented meanwhile, so no
tag is handed out while P is in progress, and a leaf younger than P finds
its tag index not live. The check by index alone
is exact, because two live tags never share an index and a result for a
squashed tag comes no later than one cycle after its kill, before the index
can be handed out again.

The table works through the cases in which the two checks could differ.

.. list-table:: Cases in which the two checks could differ
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome of the live check
   * - Mispredict whose R1 is the R2 cycle of an older recovery P
     - Its tag was cleared at the edge that ended P's R2, so it is dropped in
       its own R2.
   * - Younger mispredict during P's walk
     - Its tag was cleared with P's squash and no tag is handed out while
       rename is blocked, so it is dropped in R1 or R2.
   * - Flush during P's walk
     - Every live bit is cleared and the flush cancels R2.
   * - Tags handed out again after P's restore
     - Rename unblocks in the restore cycle, when P is no longer in progress,
       so neither check applies to them.
   * - Early candidate younger than P
     - Its event is younger still and was dropped in E1 or E2, and its target
       tag is not live.
   * - Mispredict on P itself (a marked branch resolving against its new
       path)
     - P survives its own squash, so the mispredict is kept and acted on, as
       finding DR-2 of the design review requires.

The arbiter's bound checker asserts that no eligible leaf is younger than
the last recovery for as long as no younger tag is live, a window that
contains every cycle in which rename is blocked for it.

2.5 Restore
-----------

The restore engine loads its working map in K, either from the checkpoint
RAM or from the committed map, and then merges W log entries per cycle, one
from each bank. The last merge loads the restore output register directly,
so a walk of *n* entries ends in cycle *t+3+ceil(n/W)*. A new recovery or a
flush abandons the walk at any step.

2.6 Early recovery
------------------

The collector picks one event in E1 and forms the table index, and both
single-port tables are read at the clock edge. The event valid and the false
alarm are formed beside the pick rather than from it. Each source is checked
against the recovery decided in R2 and against the registered oldest
unresolved branch, and the taken event is valid when some source is kept and
every kept source has that branch older than itself. Only the table address
then waits for the pick. In the small build the tables are flops, and the
wrapper registers the read address and reads the array in E2, so the
1,024-way read mux is not in E1. In E2 the early-recovery
control checks the entry, subtracts the distance from the event's ROB index,
reads the rename log entry and the branch record of the target through their
own read ports, and registers a candidate with its new path. In R2 the
candidate is the last leaf of the oldest select in the arbiter (section
2.3), so an early recovery reuses the kill, redirect and restore of a normal
one. Training writes wait in the event records until a cycle without a
lookup. A write sets its table valid bit in the next cycle. The valid bits
are read in E2 and a lookup never shares its E1 cycle with a write, so every
lookup sees exactly the writes made before its E1.

2.7 Statistics
--------------

Every statistics pulse is registered once, in a reset flop of the unit that
forms it, and the top level wires these outputs straight into the register
block. Each counter therefore advances at the end of the cycle after the
stage named in section 9 of the Eindhoven-BRU interface specification. The
table lists each pulse with its counter, the stage and unit that form it,
and its register.

====================================== =================== ====================== ===============================
Pulse                                  Counter             Formed in              Register
====================================== =================== ====================== ===============================
normal recovery acted on               ``MISPREDICTS``     R2, arbiter            ``resolve_csr_mispredict_q``
early recovery acted on                ``EARLY``           R2, arbiter            ``resolve_csr_early_q``
marked results on their new path       ``EARLY_CONFIRMED`` R1, arbiter            ``resolve_csr_confirmed_q``
winner is a marked branch's mispredict ``EARLY_UNDONE``    R2, arbiter            ``resolve_csr_undone_q``
restore loaded without replay          ``RESTORES``        restore engine         ``walker_csr_restore_q``
restore loaded after a replay          ``WALKS``           restore engine         ``walker_csr_walk_q``
false alarm                            ``FALSE_ALARMS``    E1, event collector    ``collector_csr_false_alarm_q``
events dropped                         ``EVENTS_DROPPED``  E1, event collector    ``collector_csr_dropped_q``
no free record                         ``NO_RECORD``       E2, early recovery     ``early_csr_no_record_q``
====================================== =================== ====================== ===============================

A marked result counts as confirmed unless the winner of the same cycle
squashes it. A live tag is squashed exactly when it is younger than the
winner, so the arbiter compares each marked tag with the winner's tag
instead of reading the 128-bit squash mask. A marked branch is undone when
the winning leaf is a port whose registered mispredict came from a marked
branch.

2.8 Oldest unresolved branch
----------------------------

The queue finds the oldest live branch that is unresolved or marked with a
priority search over the registered live bits, states and head. The search
is split at the head index into an older and a younger half. The tag found
and the ROB index from its record are registered. When the search finds
nothing, the first branch of the group accepted in the same cycle is
registered instead, which needs only the group's slot bits and no search.
The register is cleared in the cycle after a flush. The collector therefore
sees the queue as it was at the start of the previous cycle, as section 8.2
of the Eindhoven-BRU interface specification states, and no result port or
kill reaches the search.

3. Storage
==========

The table lists the storage of the large build.

============================ ===================== ===========================================
Structure                    Size                  Kind
============================ ===================== ===========================================
Branch records               128 x about 330 bits  flops, 8 banks of 16 by tag index
Checkpoint RAM               32 x 585 bits         13 ASAP7 1R1W register-file macros (32 x 46)
Speculative and committed    2 x 576 bits          flops
maps, working map            576 bits              flops
Rename log                   512 x 25 bits         flops, 8 banks of 64 by ROB index
Distance table               1024 x 11 bits        4 ASAP7 single-port macros (256 x 32)
Indirect-target table        256 x 64 bits         2 ASAP7 single-port macros (256 x 32)
Table valid bits             1024 + 256 bits       flops
Event records                8                     flops
============================ ===================== ===========================================

The small build keeps its 12 checkpoints of 520 bits in flops.
