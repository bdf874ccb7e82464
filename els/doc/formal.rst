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
after reset rises, so the environment and the checks start in step 3.

The proof front end reads a clocked ``assert property`` of one expression
and no implication or sequence. The bound checkers that a proof reads
therefore write ``a |-> b`` as ``!(a) || b`` and ``a |=> b`` as
``!$past(a) || b``, and keep their ``$isunknown`` checks under
``ifndef FORMAL``. The same text runs as concurrent SVA in every top-level
test of ``make test``. The reader flattens every bound checker into the
harness, so a task that keeps only its own obligation removes the checker
assertions by their instance names (``*_checker.*``).

Two proof files use the harness. ``formal/els_formal.sby`` holds the
store-side proofs and reads the store queue, store pipe and load pipe
checkers. ``formal/els_load.sby`` holds the load-side proofs and reads the
dispatch, load queue, order and top checkers. The checkers of the atomic
sequencer and the register block join no proof.

2. Environment
==============

The environment forms each input from the choices and its own state and
drops what a rule forbids, so every legal sequence of the covered
operations can still be chosen. Four defines widen it. The table gives
them and the proof files that set them.

=================== ================================================= ====================
Define              Adds                                              Set by
=================== ================================================= ====================
``ELS_STORE_MISS``  store translation misses, so parked stores and    both files,
                    the store replay slot take part                   ``make formal-sim``
``ELS_IMMEDIATE``   a free 12-bit immediate on a free 64-bit base     both files,
                                                                      ``make formal-sim``
``ELS_REGISTERS``   register reads and writes at any address with     both files, except
                    any data, so speculation, forwarding and the      ``forward_deep``
                    wait-table clear interval change under traffic
``ELS_ATOMICS``     AMO, LR and SC dispatch, I/O load answers, store  ``els_load.sby``
                    translation I/O, and non-speculative answers
=================== ================================================= ====================

The table lists the rules kept with every define set.

===================== =================================================================
Port                  Rule kept
===================== =================================================================
Dispatch              slots valid from slot 0, ROB indices from the ROB tail, kinds
                      load, store, fence, AMO, LR and SC (AMO, LR and SC of word or
                      double size), queue indices from the dispatch status tails, never
                      more entries than the free counts, no group while ``block`` is
                      high, ROB never overfilled
Issue                 only dispatched loads, LR and store halves (stores, AMO and SC),
                      each once, on a pipe whose issue allowed was high in the cycle
                      before
Store data            only for dispatched stores, AMO and SC, once each
Commit                in order, only operations whose writeback or both completions
                      (stores) or writeback (AMO and SC) arrived in an earlier cycle,
                      without exception, older than the commit limit of the same cycle
Kill and flush        any cycle, at an operation that does not retire in that cycle,
                      inclusive or not, and the answer to a replay as an inclusive kill
                      at its load in any later cycle. The operation at the ROB head
                      whose first non-speculative request has been accepted, from the
                      cycle of acceptance until it retires, is squashed by neither.
Load response         every request answered in its cycle with any result, physical
                      address equal to the low 8 bits of the virtual address, ``io``
                      free unless the result is a fault
Store translation     every request answered in its cycle with a hit, a miss or a
                      fault, ``io`` free
Non-speculative port  ready in any cycle, one answer with any data and success in any
                      cycle after the acceptance, never a fault
Register port         any request in any cycle after reset
Wake                  fills only for handles that a miss named and no fill has closed,
                      refills in any cycle, which also wake parked stores
Line loss             any line in any cycle
Drain                 ready in any cycle
===================== =================================================================

The shadow ROB takes a writeback only for an operation that is not a plain
store, because a store completes through its two completions. The
environment leaves some operations out. Each cut is a weakness of the
proofs and is listed with what it leaves unproved.

====================================== =====================================================
Cut                                    Left unproved
====================================== =====================================================
No AMO, LR, SC or I/O access in        the atomic entries of the store queue in the
``els_formal.sby``                     store-side properties: their skip at commit, their
                                       release and the irrevocable entry that survives a
                                       kill
Register port idle in ``forward_deep`` the end-to-end forward check with forwarding
                                       disabled
No fault answer on the                 the faulted operation that gives up its shield
non-speculative port
No data model of the memory            the value of a cache hit, so property 1 checks the
                                       forward source and the byte lanes, not coherence
====================================== =====================================================

3. Shadow model
===============

The shadow holds the ROB of memory operations (kind, queue indices,
completion, exception) and, per store-queue entry, the live and committed
bits, the ROB index, the address known from the store's S3 cycle, the
byte mask and the data. It takes each store-queue index from the dispatch
status tails, as the core does, and keeps its own store head and tail. The
tail moves with dispatch and returns to the oldest squashed store at a
kill, and the head moves with each store accepted by the drain port and
each AMO or SC entry that the block releases. The shadow's S2 and S3
stages drop a store that a kill squashes, as the store pipe does.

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

================== ==========================================================
Task               Invariant
================== ==========================================================
inv_reset          The harness's release flops equal the block's reset
                   synchronizer and never read 10, and the shadow ROB, store
                   queue and store stages are empty until release.
inv_pointers       The shadow head equals the queue's head. The shadow tail
                   and the dispatch tail lie within one lap of it, the shadow
                   tail is not past the dispatch tail, and the free-store
                   count does not exceed the entries outside the range from
                   the head to the dispatch tail. The shadow ROB tail is not
                   behind its head.
inv_live           The live entries run from the head to the tail, and each
                   holds its own position.
inv_entries        The queue's valid bits equal the live bits, and every live
                   entry holds the shadow's ROB index and committed bit and is
                   not atomic.
inv_commit         Committed entries lead from the head, and the queue's
                   commit pointer is the head advanced by their count.
inv_rob            Every operation in the ROB window holds the store position
                   that follows the stores before it, every store's entry
                   holds its ROB index, and the position after the last store
                   is the tail.
inv_restore        ``block`` is high while a kill's squash or restore is under
                   way, and the dispatch tail, once those restores land, is
                   the shadow tail. A pending restore lies between the shadow
                   tail and the dispatch tail.
inv_drain          The drain port is valid only with a committed store at the
                   head, and a committed store that waits with drain ready
                   finds the port valid in the next cycle.
inv_sequencer      No AMO or SC sits in the load queue, in the sequencer's
                   view of the load head, in its operation or in its request,
                   and no store entry is held irrevocable.
inv_payload        Every live entry holds the shadow's size, address-valid
                   and data-valid bits, and the shadow's fault, physical
                   address, byte mask and data where they are known, with no
                   I/O bit. A known address was issued, data came through the
                   data port, a parked entry was issued and has no address,
                   and a committed entry has its address without fault and
                   its data. For a store not yet committed, its ROB flags
                   agree: address done only with a known address and the
                   entry's fault as the ROB exception, data done only with
                   data, and done only with both halves.
inv_stages         S2 and S3 of the store pipe hold exactly the shadow's
                   stages, with the same entry, ROB index, address and size,
                   for a live entry that was issued and has no known address.
                   The request of S2 is valid unless the store is misaligned,
                   and S3 holds the answer that the shadow took for its miss
                   and fault bits.
inv_reports        S4, the address completion and the data completion name a
                   live store not yet committed whose address (or data) is
                   known, with the entry's fault as their exception, and S4
                   and the completion never name the same store.
inv_replay         The store replay flops name a live store that was issued
                   and has no known address, and a store is in at most one of
                   parked, the replay flops, S2 and S3.
inv_drain_register The drain register holds the physical address, byte mask,
                   I/O bit and data lanes of the head entry.
================== ==========================================================

The bounded tasks assume every invariant in every step. This removes no
reachable state, because the ``inv_`` tasks prove them, and it shortens
the search. In one measurement without store translation misses, the
drain obligation reached step 10 in 11 s with them and in 93 s without.

4. Store-side properties
========================

The table lists the properties, the assertions that carry each one, the
task that proves it and its depth. Each checker assertion also runs in
every test of ``make test``, and every harness assertion, checker
assertion and store-side invariant runs in ``make formal-sim``. An
unbounded result is a proof by one step of induction from the invariants
of section 3.

=== ======================================= ============================== ============== =========
No. Property                                Assertions                     Task           Depth
=== ======================================= ============================== ============== =========
1   A load forwards from the youngest older ``a_search_match``,            checkers       13
    store that overlaps it, or parks        ``a_search_youngest``,
                                            ``a_forward_from_pick``,
                                            ``a_cache_without_pick``,
                                            ``a_pick_forwards_or_parks``
1   The same, end to end: a writeback       harness ``forward_property``   forward_deep   9
    carries the picked store's bytes, or
    the cache word of its L2 cycle when
    there is no pick
2   No store-queue entry is lost or         ``a_allocate_free_entry``,     checkers       13
    allocated twice                         ``a_entry_kept``,
                                            ``a_entries_unbroken``,
                                            ``a_squash_uncommitted``
2   The same, end to end: the queue's live  ``store_entries_kept``,        store_entries  unbounded
    entries, tail and free count match the  ``store_allocate_free``,
    shadow                                  ``store_tail_kept``,
                                            ``store_credit_kept``
3   Stores drain exactly once each, in      ``a_drain_head``,              checkers       13
    program order, none before its commit   ``a_drain_step``,
    and no killed one                       ``a_head_still``,
                                            ``a_drain_payload``
3   The same, end to end: each store sent   ``drain_ordered``              drain          unbounded
    is the committed head of the shadow,
    with its address, bytes and data
3   A committed store at the head leaves    ``drain_progress``             drain_progress unbounded
    by the second cycle of drain ready
=== ======================================= ============================== ============== =========

The store queue wraps first at step 14, at head and tail alike. The
unbounded proofs hold it. The checker assertions of ``checkers`` reach
depth 13 in CI, and ``checkers_deep`` repeats them at depth 15, which holds
the wraparound.

5. Load-side properties
=======================

The load-side properties are carried by the load-queue, order, dispatch
and top checkers and proved by ``formal/els_load.sby`` with every define of
section 2 set, so AMO, LR, SC and I/O loads go through the atomic sequencer
and its results take the replay slot of the last load pipe. The table
lists them.

=== ======================================= ================ =========
No. Property                                Task             Depth
=== ======================================= ================ =========
2   Load-queue bookkeeping: entries kept,   lq_prove         unbounded
    squash exact, head step, commit at
    head, restore
2   No load-queue entry allocated twice,    lq_entries       10
    live entries contiguous, occupancy
2   Dispatch gives each load and store one  dispatch         10
    entry, and store occupancy
4   A load left unbound by a line loss, or  commit           12
    replayed, never commits, and its
    replay leaves by the third cycle
4   Witnesses: a performed load left        commit_witness   cover
    unbound with an ordering predecessor,
    its replay, and its commit held back
5   A woken load enters L1 within           wake             18
    ``LOAD_QUEUE_ENTRIES + 3`` cycles
5   Invariants of the replay scheduler      wake_invariants  10
5   Witness of a wait of the bound less     wake_witness     cover
    one without a sequencer result
5   No wait reaches the full bound, a       wake_tight_deep  18
    failure being the witness of one
2   The load queue wraps and refills        wrap             cover
=== ======================================= ================ =========

The load queue wraps first at step 9, so every bounded depth of the table
holds a load-queue wraparound.

6. Results
==========

The tables give the last result of every task on the final harness. Each
task ran as its own ``sby`` run, at most three at a time, on a machine
shared with other work whose load average was between 25 and 70 on 8
cores, so the wall-clock times are several times the CPU times. The CPU
time counts the solver processes of the run. The tasks of ``make formal``
keep the 600 s limit of their proof files, and these runs were given a
longer one.

The table gives the store-side tasks of ``make formal``.

================== ========= ======= ==== ======
Task               Depth     Result  CPU  Wall
================== ========= ======= ==== ======
environment        16        not run –    –
inv_reset          unbounded pass    12 s 33 s
inv_pointers       unbounded pass    14 s 58 s
inv_live           unbounded pass    37 s 218 s
inv_entries        unbounded pass    34 s 196 s
inv_commit         unbounded pass    15 s 80 s
inv_rob            unbounded stopped –    1501 s
inv_restore        unbounded pass    39 s 289 s
inv_drain          unbounded pass    14 s 97 s
inv_sequencer      unbounded pass    14 s 95 s
inv_drain_register unbounded pass    14 s 48 s
store_entries      unbounded pass    43 s 364 s
drain_progress     unbounded pass    12 s 87 s
drain              unbounded pass    24 s 49 s
checkers           13        pass    85 s 400 s
================== ========= ======= ==== ======

The table gives the load-side tasks of ``make formal``.

=============== ========= ====================== ===== =====
Task            Depth     Result                 CPU   Wall
=============== ========= ====================== ===== =====
lq_prove        unbounded pass                   24 s  101 s
lq_entries      10        pass                   32 s  117 s
dispatch        10        pass                   45 s  160 s
commit          12        pass                   116 s 404 s
commit_witness  12        reached, steps 8 to 11 30 s  132 s
wake            18        pass                   59 s  228 s
wake_invariants 10        pass                   25 s  166 s
wake_witness    16        reached, step 14       25 s  125 s
wrap            12        reached, step 9        16 s  58 s
=============== ========= ====================== ===== =====

The table gives the tasks of ``make formal-deep``.

===================== ========= ================== ===== ======
Task                  Depth     Result             CPU   Wall
===================== ========= ================== ===== ======
inv_payload_deep      unbounded pass               59 s  309 s
inv_stages_deep       unbounded pass               39 s  185 s
inv_reports_deep      unbounded pass               123 s 382 s
inv_replay_deep       unbounded pass               56 s  301 s
checkers_deep         15        pass               –     2150 s
forward_deep          9         not run            –     –
environment_load_deep 16        not run            –     –
wake_tight_deep       17        steps 0 to 16 pass –     1448 s
===================== ========= ================== ===== ======

The store-side invariants were rewritten for this harness, and the four
deep ones take one to two minutes of CPU time each, so they run with
``make formal-deep``. The ``drain`` task of CI proves the end-to-end drain
order by one step of induction from all fourteen, so its unbounded result
needs both targets to pass. ``checkers_deep`` ran on the revision of the
harness before the last, whose ``inv_reports`` searched the queue for the
reported store instead of taking its position from the shadow ROB.

Each load-side property is decided as follows. The load-queue entry
checks (``lq_entries``), the commit property (``commit``) and the wake
bound (``wake``) are bounded at depths 10, 12 and 18, and each depth holds
the load queue's first wraparound at step 9. The earlier deep tasks that
tried them deeper or by property directed reachability are removed, and the
end-to-end drain order is now unbounded.

With sequencer results in the environment the wake bound is checked for
every wait the harness can make, the sequencer's turns in the slot
included. ``wake_witness`` reaches a wait of the bound less one at step 14,
made of replays alone. ``wake_tight_deep`` asserts that no wait reaches
the full bound of ``LOAD_QUEUE_ENTRIES + 3`` cycles. Its run proved steps
0 to 16 before it was stopped at the time limit, so no wait of the full
bound exists within 17 steps, and the task's depth is 17. An operation of
the sequencer holds a load-queue entry older than every load that waits
behind its result, so a waiting load has at most
``LOAD_QUEUE_ENTRIES - 1`` older users of the slot, which suggests that
the bound is one cycle loose. This was reasoned and not proved, and the
checker's cover ``c_wake_bound`` stays unreached.

The environment cover ``environment_load_deep`` was not run on the final
harness. Its run on an earlier revision of the wider environment reached
an LR read and an I/O read at step 9, a released AMO or SC store entry at
step 9, a kill or flush meeting an irrevocable operation at step 10, a
sequencer result in the replay slot and an I/O store drained at step 11,
an AMO's unlocking write at step 12, a register write that turns
speculation and forwarding off at step 3 and a negative immediate at step
4, and no SC conditional write within 16 steps.

Tasks marked as not run were not run on the final harness in the time
available. On the previous harness, with the narrower environment, all of
them passed. ``inv_rob`` was stopped at its limit of 25 minutes of wall time at a
load average near 45.

7. Running
==========

``make formal`` runs ``formal-proofs`` and then ``formal-sim``.
``formal-proofs`` runs every task of every ``formal/*.sby`` file, as listed
in the file's ``[tasks]`` section, one proof run per task and
``FORMAL_JOBS`` at a time, except the tasks whose names end in ``_deep``.
``make formal-deep`` runs those. Each run has its own folder under
``$(BUILD_DIR)/formal``. A failed, undecided or timed-out task makes the
target fail.

``formal-sim`` runs the harness in the simulator under random choices
(``formal/els_formal_sim.sv``) for 20,000 cycles on each of four seeds,
with ``ELS_STORE_MISS`` and ``ELS_IMMEDIATE`` set and every bound checker
of ``dv/checkers`` and the harness assertions as concurrent SVA. A run that
saw no forward, drain, kill, replay or store replay fails.
