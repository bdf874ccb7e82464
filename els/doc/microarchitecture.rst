.. ===========================================================================
.. microarchitecture.rst : units, pipelines and unit boundaries of els_top
.. ===========================================================================

================================
Eindhoven-LSU microarchitecture
================================

1. Units
========

The block is built from the units in the table. els_top holds only the
instances, the nets between them, the output reset gating and the wiring of
the statistics pulses. Each unit has a bound checker module.

================== =================== =========================================================================================================
Unit               Module              Job
================== =================== =========================================================================================================
Dispatch           ``els_dispatch``    slot indices, credits, tails and their roll-back, dispatch block
Load queue         ``els_load_queue``  load entries, parking and wake, replay scheduler, violation and line-loss compare, barriers, commit limit
Store queue        ``els_store_queue`` store entries, L2 search, L3 entry read, commit marking, drain, store replay scheduler, data completion
Load pipe          ``els_load_pipe``   L1 to L3 of one pipe, one instance per pipe
Store-address pipe ``els_store_pipe``  S1 to S4 of one pipe, one instance per pipe
Ordering unit      ``els_order``       one oldest replay pick, line-loss predecessor, outstanding replay, load-wait table
Atomic sequencer   ``els_atomic``      AMO, LR, SC and I/O loads at the ROB head, reservation
Register block     ``els_csr``         register port, configuration, statistics counters
Reset synchronizer ``els_reset_sync``  two-flop release of the asynchronous reset
================== =================== =========================================================================================================

Every queue is built from flops. The last load pipe (``PIPE`` equal to
``LOAD_PIPES - 1``) takes the replay and sequencer slot, and the last
store-address pipe takes the store replay slot. The top ties the slot input
of the other pipes to zero.

1.1 Signal names
----------------

A net between units is named source_destination_meaning, with a suffix for
the cycle in which it is valid. The table lists the suffixes.

========================= ==================================================
Suffix                    Valid in
========================= ==================================================
``_a``                    the dispatch cycle, combinational from the group
``_l1``, ``_l2``, ``_l3`` the load stage of that name
``_s1`` to ``_s4``        the store-address stage of that name
``_c1``                   cycle *c+1* of a line loss, from flops
``_q``                    any cycle, straight from a flop of the source unit
(none)                    a block input as presented, in its own cycle
========================= ==================================================

A signal with a stage suffix that another unit returns in the same stage is
combinational in both directions and lies on that stage's path. No other
combinational path crosses two unit boundaries.

2. Pipelines
============

2.1 Dispatch
------------

In cycle *a* els_dispatch computes each slot's queue indices from its tails
and passes the slots on as ``dispatch_allocation_a``, with ``load_valid`` and
``store_valid`` low when the group is dropped. The index that a slot takes
in one queue is also its boundary in the other. els_order reads the
load-wait table with every slot's PC hash in the same cycle. The load and
store queues write their entries at the end of *a*.

The free counts are computed from the tails after allocation and the queue
heads of the current cycle, and registered. On a kill in *k* each queue
compares every entry's ROB index at the end of *k*, finds its oldest
squashed entry in *k+1* and registers it as ``*_restore_q``. els_dispatch
loads its tail from it in *k+2*.

2.2 Load pipe
-------------

In L1 the pipe takes the core's issue, or the slot from els_load_queue on
the last pipe, and reads the entry's static fields through
``load_pipe_load_queue_index_l1``. A replay slot carries the virtual address
in place of base and immediate. A sequencer slot carries the final result,
which passes through L2 and L3 unchanged and sends no request.

In L2 the pipe sends the search (address bits [11:3], byte mask, store
boundary) and registers the answer. In L3 it sends the picked store's index,
compares the full address against the entry read back, merges and aligns
the data and writes the load-queue entry. It also checks the wake events of
its L2 and L3 cycles against the park condition and writes ``woken`` when
one matched. This is the only compare of those events. The load queue keeps
no copy of them and compares wake events only for entries already parked,
from the cycle after the write on.

2.3 Store-address pipe
----------------------

S1 adds, checks alignment and registers the translation request. S2
registers the response. S3 writes the address into the store queue and
sends the violation search to the load queue. S4 registers the address
completion. A translation miss writes ``parked`` in S3, with ``woken`` when a
refill came in S2 or S3, and sends no completion.

2.4 Violation and line-loss pick
--------------------------------

The load queue registers one candidate mask per store pipe at the end of S3
and one line-loss snapshot at the end of *c*. In *c+1* els_order finds the
oldest predecessor and registers the matching performed loads younger than
it. In the next cycle (S4 of a store, *c+2* of a loss) els_order ORs all
masks, removes the entries squashed by a kill of that cycle, picks the
oldest in queue order from the head and registers the replay with the ROB
index of that entry. The pick and the ROB index select are the longest path
of the unit.

2.5 Commit limit
----------------

The load queue forms the union of its unperformed entries, its registered
violation masks, its registered line-match mask of *c+1* and
``order_load_queue_hold_q`` (the line-loss mask of *c+2* and the load of the
outstanding replay). It picks the oldest entry and registers its ROB index.

2.6 Atomic sequencer
--------------------

The sequencer watches registered views of the load-queue head and the
store-queue head. It starts when the section 6 conditions of the interface
specification hold, drives the non-speculative port, and presents its result
on ``atomic_load_queue_result_q`` until ``load_queue_atomic_taken_l1``. From
acceptance of its first request until the operation retires it drives
``atomic_irrevocable_q``, which the queues exclude from every squash, and
``atomic_head_performing_q``. The flop rises only in the cycle after the
acceptance, so both queues also read the non-speculative request and its
ready, and keep the head entry of the operation through a kill in the
acceptance cycle itself. A release of the store entry that meets a kill
squashing it is dropped.

3. Unit boundaries
==================

The tables list the signals between units. Types are those of ``els_pkg``,
and arrays are per pipe or port.

3.1 Dispatch and the queues
---------------------------

The table lists the signals of els_dispatch.

=========================== =========== ============================== ========== ================================================
Signal                      From        To                             Stage      Contents
=========================== =========== ============================== ========== ================================================
``dispatch_allocation_a``   dispatch    load queue, store queue, order *a*        slot fields, load and store valid, queue indices
``order_load_queue_wait_a`` order       load queue                     *a*        load-wait table bit per slot
``dispatch_status_q``       dispatch    top                            flop       free counts, tails, block
``load_queue_head_q``       load queue  dispatch, order                flop       oldest entry
``store_queue_head_q``      store queue dispatch, load queue           flop       oldest undrained entry
``load_queue_restore_q``    load queue  dispatch                       *k+1* flop oldest squashed entry
``store_queue_restore_q``   store queue dispatch                       *k+1* flop oldest squashed entry
=========================== =========== ============================== ========== ================================================

3.2 Load pipe and load queue
----------------------------

The table lists the signals between each load pipe and the load queue.

================================== ========== ============== ======= ===========================================================================
Signal                             From       To             Stage   Contents
================================== ========== ============== ======= ===========================================================================
``load_pipe_load_queue_index_l1``  load pipe  load queue     L1      index of the load in L1
``load_queue_load_pipe_static_l1`` load queue load pipe      L1      kind, size, sign, FP word, ROB index, destination, store boundary, wait bit
``load_queue_load_pipe_slot_l1``   load queue last load pipe L1 flop replay (index, virtual address) or sequencer result
``load_queue_issue_allowed_q``     load queue top            flop    last pipe's issue allowed
``load_pipe_load_queue_write_l3``  load pipe  load queue     L3      address, mask, performed, forward source, park condition, handle, woken
================================== ========== ============== ======= ===========================================================================

3.3 Load pipe and store queue
-----------------------------

The table lists the signals between each load pipe and the store queue.

=================================== =========== =========== ===== ========================================================
Signal                              From        To          Stage Contents
=================================== =========== =========== ===== ========================================================
``load_pipe_store_queue_search_l2`` load pipe   store queue L2    address bits [11:3], byte mask, store boundary
``store_queue_load_pipe_search_l2`` store queue load pipe   L2    match, store index, data valid, older unknown, AMO or SC
``load_pipe_store_queue_pick_l3``   load pipe   store queue L3    index of the picked store
``store_queue_load_pipe_entry_l3``  store queue load pipe   L3    word address, data in byte lanes, byte mask, data valid
=================================== =========== =========== ===== ========================================================

3.4 Store pipe and the queues
-----------------------------

The table lists the signals of each store-address pipe.

==================================== =========== =============== ======= ===================================================
Signal                               From        To              Stage   Contents
==================================== =========== =============== ======= ===================================================
``store_pipe_store_queue_index_s1``  store pipe  store queue     S1      index of the store in S1
``store_queue_store_pipe_static_s1`` store queue store pipe      S1      kind, size, ROB index, load boundary
``store_queue_store_pipe_slot_s1``   store queue last store pipe S1 flop parked store (index, virtual address)
``store_queue_issue_allowed_q``      store queue top             flop    last pipe's issue allowed
``store_pipe_store_queue_write_s3``  store pipe  store queue     S3      addresses, mask, I/O, exception, parked, woken
``store_pipe_load_queue_search_s3``  store pipe  load queue      S3      word address, byte mask, load boundary, store index
==================================== =========== =============== ======= ===================================================

3.5 Store queue and load queue
------------------------------

The table lists the store-queue state read by the load queue for parked
loads and fences. Each is a level.

================================ =========== ========== ===== ===================================
Signal                           From        To         Stage Contents
================================ =========== ========== ===== ===================================
``store_queue_data_valid_q``     store queue load queue flop  data present, per entry
``store_queue_oldest_unknown_q`` store queue load queue flop  oldest store with unknown address
``store_queue_head_q``           store queue load queue flop  a store before the head has drained
================================ =========== ========== ===== ===================================

3.6 Load queue and ordering unit
--------------------------------

The table lists the signals between the load queue and els_order.

================================= ========== ========== ========== ======================================
Signal                            From       To         Stage      Contents
================================= ========== ========== ========== ======================================
``load_queue_order_violation_s4`` load queue order      S4 flop    candidate mask per store pipe
``load_queue_order_loss_c1``      load queue order      *c+1* flop performed matching loads, predecessors
``load_queue_rob_q``              load queue order      flop       ROB index per entry
``load_queue_pc_hash_q``          load queue order      flop       PC hash per entry
``order_load_queue_hold_q``       order      load queue flop       entries the commit limit must not pass
``load_queue_commit_limit_q``     load queue top        flop       commit limit
``order_replay_q``                order      top        flop       replay
================================= ========== ========== ========== ======================================

3.7 Atomic sequencer
--------------------

The table lists the signals of els_atomic.

================================ =========== ======================= ===== =====================================================================================================
Signal                           From        To                      Stage Contents
================================ =========== ======================= ===== =====================================================================================================
``load_queue_atomic_head_q``     load queue  atomic                  flop  head entry: kind, size, ROB index, AMO function, waiting for the sequencer, addresses, store boundary
``store_queue_atomic_head_q``    store queue atomic                  flop  head entry: kind, address and data valid, addresses, data, mask, I/O, exception
``atomic_store_queue_release_q`` atomic      store queue             flop  release the AMO or SC entry at the head
``atomic_load_queue_result_q``   atomic      load queue              flop  result, held until taken
``load_queue_atomic_taken_l1``   load queue  atomic                  L1    result is in the last pipe's L1
``atomic_irrevocable_q``         atomic      load queue, store queue flop  entries no kill or flush may squash
``atomic_nonspec_request_q``     atomic      load queue, store queue flop  request on the non-speculative port, with the port's ready for the acceptance cycle
================================ =========== ======================= ===== =====================================================================================================

3.8 Register block
------------------

The table lists the signals of els_csr. The statistics pulses come from
flops of their units and are gathered into ``unit_csr_statistics`` by the
top.

============================================================================== =========== ================= ===== =====================================================
Signal                                                                         From        To                Stage Contents
============================================================================== =========== ================= ===== =====================================================
``csr_config_q``                                                               csr         load pipes, order flop  speculation enable, forwarding enable, clear interval
``load_pipe_csr_statistics_q``                                                 load pipe   csr               flop  load, forward and park pulses
``store_pipe_csr_tlb_park_q``                                                  store pipe  csr               flop  store TLB park
``store_queue_csr_drain_q``                                                    store queue csr               flop  store drained
``order_csr_violation_q``, ``order_csr_ordering_q``, ``order_csr_line_loss_q`` order       csr               flop  replays sent, line loss
``atomic_csr_amo_q``, ``atomic_csr_sc_failure_q``                              atomic      csr               flop  AMO performed, SC failed
============================================================================== =========== ================= ===== =====================================================

Every unit also takes ``core_kill`` (the kill port as presented), and the
queues and the sequencer take ``core_commit``. ``memory_wake`` goes to the
load pipes, store pipes and both queues, ``memory_line_loss`` to the load
queue, els_order and the sequencer.
