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
``formal/els_formal_tb.sv`` wraps els_top and holds four parts:

* an environment, which turns free choice inputs into port values that keep
  the rules of the interface specification,
* a shadow of the core's ROB and of the store queue, written from the
  interface specification,
* the end-to-end properties, which compare the shadow with the block's
  ports,
* the store-side invariants, which tie the shadow to the block's
  registers.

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
Store translation     every request answered in its cycle with a hit, a miss or a fault
Wake                  fills only for handles that a miss named and no fill has closed,
                      refills in any cycle, which also wake parked stores
Line loss             any line in any cycle
Drain and others      drain ready and non-speculative ready in any cycle, no
                      non-speculative response
===================== =================================================================

The store translation miss is chosen only where ``ELS_STORE_MISS`` is
defined. The tasks of ``formal/els_formal.sby`` and ``make formal-sim``
define it, and those of ``formal/els_load.sby`` do not. The shadow
then keeps a parked store's address unknown until the store's replay
from the queue's slot passes S3.

The environment leaves some operations out. Each cut is a weakness of the
proofs and is listed with what it leaves unproved.

===================================== =====================================================
Cut                                   Left unproved
===================================== =====================================================
No AMO, LR, SC or I/O access          the atomic entries of the store queue, their skip
                                      at commit, their release and the irrevocable entry
                                      that survives a kill
No store translation miss in the      parked stores and the store replay slot in the
load-side proofs                      load-side proofs only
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

The store-side invariants tie the shadow to the block's registers. Each
``inv_`` task proves one of them in one step of induction from all of them
held in the cycle before, and from reset in its base case, so together
they hold in every reachable state. The table lists them.

=============== ==========================================================
Task            Invariant
=============== ==========================================================
inv_reset       The harness's release flops equal the block's reset
                synchronizer and never read 10, and the shadow ROB and
                store queue are empty until release.
inv_pointers    The shadow head equals the queue's head. The shadow tail
                and the dispatch tail lie within one lap of it, the shadow
                tail is not past the dispatch tail, and the free-store
                count does not exceed the entries outside the range from
                the head to the dispatch tail. The shadow ROB tail is not
                behind its head.
inv_live        The live entries run from the head to the tail, and each
                holds its own position.
inv_entries     The queue's valid bits equal the live bits, and every live
                entry holds the shadow's ROB index and committed bit and is
                not atomic.
inv_commit      Committed entries lead from the head, and the queue's
                commit pointer is the head advanced by their count.
inv_rob         Every operation in the ROB window holds the store position
                that follows the stores before it, every store's entry
                holds its ROB index, and the position after the last store
                is the tail.
inv_restore     ``block`` is high while a kill's squash or restore is under
                way, and the dispatch tail, once those restores land, is
                the shadow tail. A pending restore lies between the shadow
                tail and the dispatch tail.
inv_drain       The drain port is valid only with a committed store at the
                head, and a committed store that waits with drain ready
                finds the port valid in the next cycle.
inv_sequencer   No AMO or SC sits in the load queue, in the sequencer's
                view of the load head, in its operation or in its request,
                and no store entry is held irrevocable.
=============== ==========================================================

The bounded tasks assume every invariant in every step. This removes no
reachable state, because the ``inv_`` tasks prove them, and it shortens
the search. In one measurement without store translation misses, the
drain obligation reached step 10 in 11 s with them and in 93 s without.

4. Properties
=============

The table lists the properties, the assertions that carry each one, the
task that proves it and its last result under ``make formal``. The
load-side properties of ``formal/els_load.sby`` take rows of the same form.
Each checker assertion also runs in every test of ``make test``, and every
harness assertion, checker assertion and store-side invariant runs in
``make formal-sim``. An unbounded result is a proof by one step of
induction from the invariants of section 3. The times come from one
``make formal FORMAL_JOBS=8`` run on a shared machine, which took 3 min
51 s of wall time with the load-side tasks and formal-sim, except the time
of ``forward_deep``, which comes from its own run outside CI.

=== ======================================= ============================== ============== ========= ====== ======
No. Property                                Assertions                     Task           Depth     Result Time
=== ======================================= ============================== ============== ========= ====== ======
1   A load forwards from the youngest older ``a_search_match``,            checkers       13        pass   123 s
    store that overlaps it, or parks        ``a_search_youngest``,
                                            ``a_forward_from_pick``,
                                            ``a_cache_without_pick``,
                                            ``a_pick_forwards_or_parks``
1   The same, end to end: a writeback       harness ``forward_property``   forward_deep   9         pass   362 s
    carries the picked store's bytes, or
    the cache word of its L2 cycle when
    there is no pick
2   No store-queue entry is lost or         ``a_allocate_free_entry``,     checkers       13        pass   123 s
    allocated twice                         ``a_entry_kept``,
                                            ``a_entries_unbroken``,
                                            ``a_squash_uncommitted``
2   The same, end to end: the queue's live  ``store_entries_kept``,        store_entries  unbounded pass   55 s
    entries, tail and free count match the  ``store_allocate_free``,
    shadow                                  ``store_tail_kept``,
                                            ``store_credit_kept``
3   Stores drain exactly once each, in      ``a_drain_head``,              checkers       13        pass   123 s
    program order, none before its commit   ``a_drain_step``,
    and no killed one                       ``a_head_still``,
                                            ``a_drain_payload``
3   The same, end to end: each store sent   ``drain_ordered``              drain          12        pass   120 s
    is the committed head of the shadow,
    with its address, bytes and data
3   A committed store at the head leaves    ``drain_progress``             drain_progress unbounded pass   15 s
    by the second cycle of drain ready
=== ======================================= ============================== ============== ========= ====== ======

The load-side properties are carried by the load-queue, order, dispatch
and top checkers and proved by ``formal/els_load.sby`` on the same harness,
which it reads without store translation misses. The table lists them with
the results of one run of its tasks, three at a time, on a shared machine.

=== ======================================= ================ ========= ================= ======
No. Property                                Task             Depth     Result            Time
=== ======================================= ================ ========= ================= ======
2   Load-queue bookkeeping: entries kept,   lq_prove         unbounded pass              20 s
    squash exact, head step, commit at
    head, restore
2   No load-queue entry allocated twice,    lq_entries       10        pass              25 s
    live entries contiguous, occupancy
2   Dispatch gives each load and store one  dispatch         10        pass              35 s
    entry, and store occupancy
4   A load left unbound by a line loss, or  commit           12        pass              84 s
    replayed, never commits, and its
    replay leaves by the third cycle
4   Witnesses: a performed load left        commit_witness   12        reached at steps  26 s
    unbound with an ordering predecessor,                              8, 10 and 11
    its replay, and its commit held back
5   A woken load enters L1 within           wake             18        pass              31 s
    ``LOAD_QUEUE_ENTRIES + 3`` cycles
5   Invariants of the replay scheduler      wake_invariants  10        pass              19 s
5   Witness of the longest wait the         wake_witness     16        reached at step   25 s
    harness can make                                                   14
2   The load queue wraps and refills        wrap             cover     reached at step 9 17 s
=== ======================================= ================ ========= ================= ======

The harness makes no sequencer result, so its longest wait is one cycle
shorter than the stated bound. The load queue wraps at step 9, inside the
depths of ``lq_entries``, ``dispatch``, ``commit`` and ``wake``. Three
load-side tasks run outside CI. ``lq_entries_deep`` (pdr) was undecided at
600 s, ``commit_deep`` (depth 14) passed steps 0 to 12 and was stopped in
step 13 after about 35 min, and ``wake_deep`` (pdr with the scheduler
invariants) was stopped undecided after about 37 min.

The nine ``inv_`` tasks pass in 495 s of task time together, the longest
(``inv_rob``) in 228 s. The end-to-end drain order stays bounded. Its
induction would also need invariants of the store pipe stages, the store
data and the completions, and a writeback that names only loads, which
takes invariants of the load queue and load pipes that the harness does
not state.

The ``environment`` task (depth 16, 169 s) reaches a forward, a park on a
fill, a refill, a retry, a store that cannot forward and store data, a
drain, a kill, a replay, a parked store (step 7), a store replay (step 9),
a load parked on unknown store addresses after a violation replay trained
the load-wait table (step 12), both queues full, and both queues handing
out an index of their second lap. The store queue wraps first at step 14,
at head and tail alike, so a bounded proof must reach depth 15 to hold it.
The CI depths of ``drain`` and ``checkers`` stop short of the wraparound,
and each step past them costs about seven times the one before. The
``_deep`` tasks repeat them at depth 15 and run with ``make formal-deep``.
The table gives the last result of each, from runs of the same task
command with two or three tasks at a time on a shared machine.

=================== ===== ======================================================
Task                Depth Last result (``make formal-deep``)
=================== ===== ======================================================
forward_deep        9     pass in 362 s
drain_deep          15    not run to the end: steps 0 to 13 passed in 1733 s,
                          and the run was stopped in step 14
checkers_deep       15    pass in 1284 s, which holds the wraparound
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
concurrent SVA. A run that saw no forward, drain, kill, replay or store
replay fails.
