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
                                                   kill tag and squash mask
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

2.2 Resolution and recovery
---------------------------

The table follows a result presented in cycle *t*.

====== ==================================================================================
Cycle  Work
====== ==================================================================================
t      R1: record read per port, live check, mispredict check, resolved mark
t+1    R2: live and in-progress checks, oldest select, winner record read, squash mask,
       checkpoint read and hit check; recovery applied to queue, policy and walker
t+2    K: kill and redirect visible, rename block high, base map chosen
t+3    restore pulse when no replay is needed
====== ==================================================================================

The R1 read of each port takes only the current direction, target and kind of
the record. The full record of the winner is read once in R2.

2.3 Restore
-----------

The restore engine loads its working map in K, either from the checkpoint
RAM or from the committed map, and then merges W log entries per cycle, one
from each bank. The last merge loads the restore output register directly,
so a walk of *n* entries ends in cycle *t+3+ceil(n/W)*. A new recovery or a
flush abandons the walk at any step.

2.4 Early recovery
------------------

The collector picks one event in E1 and forms the table index, and both
single-port tables are read at the clock edge. In E2 the early-recovery
control checks the entry, subtracts the distance from the event's ROB index,
reads the rename log entry and the branch record of the target through their
own read ports, and registers a candidate with its new path. In R2 the
candidate is one more leaf of the oldest select in the arbiter, so an early
recovery reuses the kill, redirect and restore of a normal one. Training
writes wait in the event records until a cycle without a lookup. A write sets
its table valid bit in the next cycle. The valid bits are read in E2 and a
lookup never shares its E1 cycle with a write, so every lookup sees exactly
the writes made before its E1.

2.5 Oldest unresolved branch
----------------------------

The queue finds the oldest live branch that is unresolved or marked with a
priority search over the registered live bits, states and head. The search
is split at the head index into an older and a younger half. The tag found
and the ROB index from its record are registered, and the register is
cleared in the cycle after a flush. The collector therefore sees the queue
as it was at the start of the previous cycle, as section 8.2 of the
Eindhoven-BRU interface specification states, and no result port, kill or
allocation reaches the search.

3. Storage
==========

The table lists the storage of the large build.

============================ ===================== ===========================================
Structure                    Size                  Kind
============================ ===================== ===========================================
Branch records               128 x about 330 bits  flops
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
