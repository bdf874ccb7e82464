.. ===========================================================================
.. formal.rst : branch-stream proofs on the formal build
.. ===========================================================================

=============================
Eindhoven-BRU formal proofs
=============================

1. Harness
==========

The proofs run on the formal build (``rtl/formal.f``): W = 2, 8 ROB
entries, 12 physical and 4 logical registers, 8 tags, 2 resolution ports,
2 checkpoints and ``REPLAY_MAX`` = 7. The harness ``ebr_formal_tb`` wraps
ebr_top and holds three parts:

* an environment model of rename, the ROB and execute, which turns free
  choice inputs into stimulus that keeps the rules of the interface
  specification,
* a shadow model of the branch stream, written from the interface
  specification, which predicts tags, the live set, the kill winner, the
  squash mask and the restore map,
* the properties, which compare the shadow model with the block's outputs
  and with the live bits of the branch order queue.

Reset is held low in the first step and high after it. The block ignores
its inputs for two edges after reset rises. In the next cycle the harness
writes zero to the control register (section 6 of the interface
specification), which clears the early enable and every class enable. The
environment and the checks start in the cycle after that, so reset and
setup take steps 0 to 3 of a proof. The event ports and the rest of the
register port are tied to zero. Branch PCs and targets take one of two
values, which is enough for every kind of mispredict.

The setup write is needed because the mispredict-under-mispredict event is
raised inside the block. With the early enable at its reset value, three
acted-on mispredicts under one unresolved branch can train the distance
table and start an early recovery with every event port idle, and the
shadow model does not model early recovery. This reachability was found by
reading the collector and early-recovery RTL. No trace of it was produced.

2. Environment
==============

The environment forms each input from the choices and its own state, and
nullifies what a rule forbids, so every legal input sequence can still be
chosen. The rules are also written as assumptions. The table lists them.

=========================== ===========================================================
Port                        Rule kept
=========================== ===========================================================
Rename group                valid slots contiguous from slot 0, consecutive ROB
                            indices from the ROB tail, no group while ``block`` is high,
                            branch count within ``free_tags``, ROB never overfilled,
                            ``freelist_head`` and the map taken from the restore pulse
                            first when one is present
Commit                      only entries that were renamed, in order, every branch
                            resolved and its result presented at least 3 cycles earlier
Flush                       any cycle, ``flush_head`` is the ROB head after the commits
                            of that cycle
Resolution                  at most one result per tag per cycle and one per branch,
                            only for live tags, for tags killed in the two previous
                            cycles, or for tags flushed in the previous cycle
Register port               one write of zero to the control register in the setup
                            cycle, idle otherwise
=========================== ===========================================================

The progress property adds two fairness rules, enabled by
``EBR_FORMAL_FAIR``. Every branch gets its result no later than
``RESULT_WAIT`` - 1 = 3 cycles after the cycle it was renamed in, and the ROB
commits everything it may after at most ``COMMIT_WAIT`` = 2 cycles of
holding back. Tags that meet their result deadline together were renamed
together, so the two ports always suffice. Under these rules a branch can
commit 6 cycles after the cycle it was renamed in, and the up to 8 entries
up to it commit at 2 per 3 cycles, so ``LIFE_BOUND`` = 20 leaves two cycles
for the live bit to clear.

3. Shadow model
===============

The shadow model keeps, per tag, the live bit, the wrap bit of its latest
allocation, its ROB index, its kind and its current direction and target,
and per ROB entry the rename map and free-list head right after that
entry. It repeats the resolution rules of the interface specification
(section 4.1) cycle by cycle: a kept result that differs from the current
path is a mispredict, a mispredict in R2 is dropped when its tag is no
longer live or is younger than the recovery in progress, and the oldest of
the rest wins. A flush cancels R1 and R2, squashes every tag and leaves the
next tag where it was before a group of the same cycle.

4. Properties
=============

The table lists the five properties. Each is a task of
``formal/ebr_formal.sby``. ``make formal-proofs FORMAL_TASKS=<task>`` runs
one of them, and the unbounded ones also need the lemma and invariant tasks
of section 5 to pass.

=== ======================================= ================= ================ ============= ==========
No. Property                                Checks            Engine           Depth         Task
=== ======================================= ================= ================ ============= ==========
1   The kill acts on the oldest reported    kill valid, tag,  smtbmc yices,    unbounded     oldest
    mispredict that is still live           ROB index, early  1-step induction
                                            flag, redirect
2   No squashed tag survives a kill or      ``free_tags``,    smtbmc yices,    unbounded     squash
    flush                                   live bits,        1-step induction
                                            squash mask
3   No live tag is handed out again         ``next_tag``,     smtbmc yices,    unbounded     reuse
                                            tags of each      1-step induction
                                            group
4   The restore carries the map and         restore pulse     smtbmc yices,    9 steps       restore
    free-list head right after the          expected, map,    BMC
    winner's slot, or the committed ones    free-list head
    after a flush
5   Every tag leaves the queue within       life of each      smtbmc yices,    9 steps       progress
    ``LIFE_BOUND`` = 20 cycles, every       live bit, restore BMC, fairness
    restore comes no later than             age, flush        rules
    *t* + ``RESTORE_LIMIT``, and a flush    restore
    restores in *f+1*
=== ======================================= ================= ================ ============= ==========

Properties 1 to 3 hold in every reachable state of the harness. Properties
4 and 5 are bounded at 9 steps, which leave 5 cycles of traffic after reset
and setup. These hold a group, its result, the kill and a restore from the
branch's own checkpoint, or a flush and its restore, but no replay of the
rename log and no tag wraparound. The
``wraps`` task covers two full tag wraparounds with a walk in progress and
first reaches them at step 16. A tenth step of the property 4 BMC did not
finish in two minutes, so a depth of 17 was out of reach. A tag cannot
exceed ``LIFE_BOUND`` within 9 steps, so the bounded run of property 5
checks only the restore age and the flush restore. The tag-life bound has
held in simulation only.

5. Proof structure
==================

5.1 Lemmas and cut points
-------------------------

The ``lemmas`` task proves two facts on the whole block by 4-step
induction: the early candidate (``early_resolve_candidate_q.valid``) stays
low after the setup write, and while the walker's block is high the queue
tail is the tag right after the one in the kill register. Every other task
assumes both. The order, squash, reuse and invariant tasks also cut the early
candidate and the walker's block free, so that the early-recovery unit, the
event collector, the walker and the checkpoint store drop out of their
models. The cut block is a free input under the lemma, which covers every
sequence the walker can produce.

5.2 Invariant split
-------------------

Each invariant task asserts one invariant of section 5.3 in one step of
induction and assumes that every invariant held in the cycle before. Each
property task does the same for its property. Because every invariant holds
after reset and each one follows from all of them one cycle earlier, their
conjunction is inductive and holds in every reachable state. One task per
invariant keeps each solver call to seconds or minutes, where one task
asserting all of them together had not finished after 15 minutes.

5.3 Invariants
--------------

The table lists the invariants. Each is also a concurrent assertion of the
harness under ``EBR_FORMAL_SIM`` (``g_invariant``), so ``make formal-sim``
checks it on every cycle. Those that hold for the block alone are also
written in the bound checker of their unit, named in the last column.

=================== ================================================================ ===========================
Task                Invariant                                                        Bound checker
=================== ================================================================ ===========================
inv_reset           the block's reset synchronizer matches the harness release
                    stages
inv_idle            before the environment starts, the shadow model is at its
                    reset values
inv_setup           once started, the early enable and every class enable are
                    clear
inv_tag_range       the shadow live set is the range from the head tag to the next
                    tag, at most 8 long, and each live tag's wrap bit follows the
                    head tag
inv_rob_entries     every branch entry in the ROB window names a live tag with the
                    same wrap bit, and the live count equals the tag range
inv_rob_back        the ROB index recorded for that tag is the entry itself
inv_rob_tags        every live tag points at a branch entry in the window that
                    names it
inv_rob_links       the tag before a live tag is live and older in the ROB with no
                    branch between, and no branch lies before the head tag's entry
inv_rob_pairs       tag order and ROB order agree for every pair of live tags
inv_result_age      a tag has a result exactly when its result age is not zero
inv_shadow_pipe     a shadow R2 mispredict whose tag is live has that tag's wrap
                    bit and a result age of 1, and two ports never hold one tag
inv_queue           the queue's live bits, head, tail and free count equal the       ``a_free_span``, boq
                    shadow's
inv_records         each live tag's current direction, target and ROB index, and
                    its resolved state, equal the shadow's
inv_candidates      the arbiter's R2 registers hold the shadow's mispredicts, with
                    the same tag, direction, target and, for a live tag, ROB index
inv_progress        the shadow's tag of the recovery in progress equals the tag of
                    the kill register
inv_kill            the kill register and the redirect valid equal the shadow's
                    expected kill
inv_log             the rename log's ROB head equals the shadow's, and each entry
                    in the window has the shadow's branch flag
lemmas              the early candidate stays idle after the setup write, and the    early recovery, resolve
                    block implies that the queue tail is one past the kill tag
=================== ================================================================ ===========================

The two lemmas are asserted in simulation as
``a_candidate_idle_when_disabled`` in the early-recovery checker and
``a_block_tail_after_kill`` in the resolve checker. No invariant names a
signal of the early-candidate leaf of the R2 select or
of the oldest-unresolved search of the branch order queue.

6. Simulation
=============

The same properties are written as concurrent assertions in the harness
under ``EBR_FORMAL_SIM``. ``formal/ebr_formal_sim.sv`` drives the choice
inputs with random values, with fairness on, and fails a run that saw no
kill, restore or flush. ``make formal-sim`` runs it on the simulator for the
seeds in ``FORMAL_SIM_SEEDS`` (20,000 cycles each) with every bound checker
of ``dv/checkers`` compiled in, and the harness also builds and runs under
Verilator.

7. Mutant proofs
================

``make mutant-proofs`` proves mutant rows of ``dv/mutants/mutants.csv``
equal to the design. For each row it copies the changed file and its unit
into the build folder, applies the row, renames the copied modules and runs
a miter of the two units on the same inputs.

Row 13 holds the read enable of ``ebr_ram_1rw`` high, so the flop tables
load their read address in every cycle and not only in a read cycle. The
miter (``formal/mutants/ebr_ram_mutant_miter.sv``) runs ebr_early_recovery
and its mutated copy on free inputs from equal start states and proves by
2-step induction that every output is equal. Its invariant is that every
register of the unit and both table arrays match, and that the table read
data match in the cycle after a lookup, the only cycle in which early
recovery uses them. The registered read addresses may differ at other
times. The proof covers the flop tables of the formal build. The macro
tables of the large build were not proved.

Row 25 inverted the flush condition of the recovery-in-progress register
of ebr_resolve. The arbiter no longer has that register or a filter against
the recovery in progress, because the live check in R2 drops every younger
candidate. The ``filter`` task, which proved that the filter never removed
a live candidate, was removed with it. The line of row 25 is gone from the
RTL, and the row has no proof.

8. Results
==========

The table gives the results of the last run of ``make formal`` with
``FORMAL_JOBS`` = 3 and of ``make mutant-proofs``.

=================================== ======================= ==================================
Task                                Engine                  Result
=================================== ======================= ==================================
lemmas                              smtbmc yices            pass, 4-step induction
inv_* (17 tasks)                    smtbmc yices            pass, 1-step induction
oldest, squash, reuse               smtbmc yices            pass, 1-step induction (unbounded)
restore                             smtbmc yices            pass, no failure within 9 steps
progress                            smtbmc yices            pass, no failure within 9 steps
wraps                               smtbmc yices            cover reached at step 16
formal-sim, 4 seeds x 20,000 cycles simulator               pass
mutant-proofs, row 13               smtbmc yices            pass, 2-step induction
=================================== ======================= ==================================

``make formal`` took 6 min 40 s and 6 min 19 s of wall time in two runs on
three solver processes, of which the simulation run took under 10 seconds.
The last task to finish was inv_rob_tags, and ``make mutant-proofs`` took
about 15 seconds. Every task has a timeout of 600 seconds, and ``make
formal`` fails on any failed, undecided or timed-out task. It is part of CI,
where it gets every job slot.
