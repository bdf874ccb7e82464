.. ===========================================================================
.. formal.rst : queue proofs on the formal build
.. ===========================================================================

=============================
Eindhoven-LSU formal proofs
=============================

1. Harness
==========

The proofs run on the formal build (``rtl/formal.f``): W = 2, 8 ROB
entries, a load queue of 4, a store queue of 3, 2 load pipes, 1 store pipe,
1 store-data port, 2 miss handles and 8-bit physical addresses. The harness
``formal/els_formal_tb.sv`` wraps els_top and holds three parts:

* an environment, which turns free choice inputs into port values that keep
  the rules of the interface specification,
* a shadow of the core's ROB and of the store queue, written from the
  interface specification,
* the end-to-end properties, which compare the shadow with the block's
  ports.

Reset is low in the first step. The block ignores its inputs for two edges
after reset rises, so the environment and the checks start in step 3. The
register port is idle, so speculation and forwarding stay enabled and the
load-wait table clears every 2^16 cycles.

The proof front end reads a clocked ``assert property`` of one expression
and no implication or sequence. The bound checkers that a proof reads
therefore write ``a |-> b`` as ``!(a) || b`` and ``a |=> b`` as
``!$past(a) || b``, and keep their ``$isunknown`` checks under
``ifndef FORMAL``. The same text runs as concurrent SVA in every top-level
test of ``make test``. ``formal/els_formal.sby`` reads the store queue,
store pipe and load pipe checkers. The other checkers joined no proof of
this file at the last run.

2. Environment
==============

The environment forms each input from the choices and its own state and
drops what a rule forbids, so every legal sequence of the covered
operations can still be chosen. The table lists the rules kept.

===================== =================================================================
Port                  Rule kept
===================== =================================================================
Dispatch              slots valid from slot 0, ROB indices from the ROB tail, kinds
                      load, store and fence, queue indices from the dispatch status
                      tails, never more entries than the free counts, no group while
                      ``block`` is high, ROB never overfilled
Issue                 only dispatched loads and stores, each once, on a pipe whose issue
                      allowed was high in the cycle before, base address of 8 bits and
                      a zero immediate
Store data            only for dispatched stores, once each
Commit                in order, only operations whose writeback or both completions
                      arrived in an earlier cycle, without exception, older than the
                      commit limit of the same cycle
Kill and flush        any cycle, at an operation that does not retire in that cycle,
                      inclusive or not, and the answer to a replay as an inclusive kill
                      at its load in any later cycle
Load response         every request answered in its cycle with any result, physical
                      address equal to the low 8 bits of the virtual address
Store translation     every request answered in its cycle with a hit or a fault
Wake                  fills only for handles that a miss named and no fill has closed,
                      refills in any cycle
Line loss             any line in any cycle
Drain and others      drain ready and non-speculative ready in any cycle, no
                      non-speculative response
===================== =================================================================

The environment leaves some operations out. Each cut is a weakness of the
proofs and is listed with what it leaves unproved.

===================================== =====================================================
Cut                                   Left unproved
===================================== =====================================================
No AMO, LR, SC or I/O access          the atomic entries of the store queue, their skip
                                      at commit, their release and the irrevocable entry
                                      that survives a kill
No store translation miss             parked stores and the store replay slot, so the
                                      store pipe never takes a block-issued S1
Register port idle                    forwarding disabled, speculation disabled and other
                                      wait-table clear intervals
Immediate of zero, 8-bit base         the upper address bits and the address adder carry
No data model of the memory           the value of a cache hit, so property 1 checks the
                                      forward source and the byte lanes, not coherence
===================================== =====================================================

3. Shadow model
===============

The shadow holds the ROB of memory operations (kind, queue indices,
completion, exception) and, per store-queue entry, the live and committed
bits, the ROB index, the address known from the store's S3 cycle, the
byte mask and the data. It takes each store-queue index from the dispatch
status tails, as the core does, and keeps its own store head and tail. The
tail moves with dispatch and returns to the oldest squashed store at a
kill, and the head moves with each store accepted by the drain port.

For property 1 the shadow finds, in every cycle and for every load-queue
entry, the youngest store before the load's store boundary whose address is
known without fault, on the same 8-byte word and with a byte in common. The
pick is carried from the L2 cycle to the writeback cycle together with the
store's data and byte mask as they stand in L3, and the load response of
the L2 cycle is carried per pipe.

4. Properties
=============

The table lists the properties, the assertions that carry each one, the
task that proves it and its last result under ``make formal``. The
load-side properties of ``formal/els_load.sby`` take rows of the same form.
Each checker assertion also runs in every test of ``make test``, and every
harness assertion and checker assertion runs in ``make formal-sim``.
Every result is bounded at the depth given. No task has an unbounded
proof: a PDR run of the store-entry, drain and checker obligations was
stopped undecided after about five minutes. The times come from one
``make formal FORMAL_JOBS=3`` run on a shared machine, where the CI tasks
took 1 min 51 s of wall time together and formal-sim about 5 s.

=== ======================================= ============================== ============== ===== ====== ======
No. Property                                Assertions                     Task           Depth Result Time
=== ======================================= ============================== ============== ===== ====== ======
1   A load forwards from the youngest older ``a_search_match``,            checkers       9     pass   21 s
    store that overlaps it, or parks        ``a_search_youngest``,
                                            ``a_forward_from_pick``,
                                            ``a_cache_without_pick``,
                                            ``a_pick_forwards_or_parks``
1   The same, end to end: a writeback       harness ``forward_property``   forward_deep   9     pass   391 s
    carries the picked store's bytes, or
    the cache word of its L2 cycle when
    there is no pick
2   No store-queue entry is lost or         ``a_allocate_free_entry``,     checkers       9     pass   21 s
    allocated twice                         ``a_entry_kept``,
                                            ``a_entries_unbroken``,
                                            ``a_squash_uncommitted``
2   The same, end to end: the queue's live  ``store_entries_kept``,        store_entries  10    pass   88 s
    entries, tail and free count match the  ``store_allocate_free``,
    shadow                                  ``store_tail_kept``,
                                            ``store_credit_kept``
3   Stores drain exactly once each, in      ``a_drain_head``,              checkers       9     pass   21 s
    program order, none before its commit   ``a_drain_step``,
    and no killed one                       ``a_head_still``,
                                            ``a_drain_payload``
3   The same, end to end, and a committed   ``drain_ordered``,             drain          11    pass   92 s
    store at the head leaves by the second  ``drain_progress``
    cycle of drain ready
=== ======================================= ============================== ============== ===== ====== ======

The ``environment`` task (depth 16, 95 s) reaches a forward, a park on a
fill, a refill, a retry, a store that cannot forward and store data, a
drain, a kill, a replay, both queues full, and both queues handing out an
index of their second lap, first at step 14. A park on unknown store
addresses needs a trained load-wait table and was not reached. The CI
depths stop short of that wraparound. The ``_deep`` tasks repeat the
bounded tasks at depth 16, which holds it, and run with
``make formal-deep``. The end-to-end forward check is a ``_deep`` task
even at depth 9, the first depth at which a load can write back forwarded
data, because it takes longer than CI allows. Its time was measured as a
CI task of ``make formal`` with ``FORMAL_JOBS=3`` before it moved. The
table gives the last result of each.

=================== ===== ======================================================
Task                Depth Last result (``make formal-deep``)
=================== ===== ======================================================
forward_deep        9     pass in 391 s
store_entries_deep  16    not run to the end
drain_deep          16    not run to the end
checkers_deep       16    not run to the end
=================== ===== ======================================================

5. Running
==========

``make formal`` runs ``formal-proofs`` and then ``formal-sim``.
``formal-proofs`` runs every task of every ``formal/*.sby`` file, as listed
in the file's ``[tasks]`` section, one proof run per task and
``FORMAL_JOBS`` at a time, except the tasks whose names end in ``_deep``.
``make formal-deep`` runs those. Each run has its own folder under
``$(BUILD_DIR)/formal`` and, in CI, a limit of 600 s. A failed, undecided or
timed-out task makes the target fail.

``formal-sim`` runs the harness in the simulator under random choices
(``formal/els_formal_sim.sv``) for 20,000 cycles on each of four seeds,
with every bound checker of ``dv/checkers`` and the harness assertions as
concurrent SVA. A run that saw no forward, drain, kill or replay fails.
