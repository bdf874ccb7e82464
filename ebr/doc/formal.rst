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
2 checkpoints and ``REPLAY_MAX`` = 7. Two harnesses are used. The block
harness ``ebr_formal_tb`` wraps ebr_top and carries properties 1 to 3 and
5. The restore harness ``ebr_restore_tb`` (section 6) holds the restore
path alone and carries property 4. The block harness holds three parts:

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

The table lists the five properties and the task that proves each. The
tasks of ``formal/ebr_formal.sby`` and ``formal/ebr_restore.sby`` are run by
``make formal-proofs`` and ``make formal-deep`` (section 10), and
``make formal-proofs FORMAL_TASKS=<task>`` runs one task of the first file.
An unbounded task holds only together with the invariant tasks of its
harness.

=== ======================================= ================= ================ ============= ================
No. Property                                Checks            Engine           Depth         Task
=== ======================================= ================= ================ ============= ================
1   The kill acts on the oldest reported    kill valid, tag,  smtbmc yices,    unbounded     oldest
    mispredict that is still live           ROB index, early  1-step induction
                                            flag, redirect
2   No squashed tag survives a kill or      ``free_tags``,    smtbmc yices,    unbounded     squash
    flush                                   live bits,        1-step induction
                                            squash mask
3   No live tag is handed out again         ``next_tag``,     smtbmc yices,    unbounded     reuse
                                            tags of each      1-step induction
                                            group
4   The restore carries the map and         restore pulse     smtbmc yices,    unbounded,    restore_map
    free-list head right after the          expected, map,    1-step induction one term
    winner's slot, from a checkpoint or by  free-list head                     part open
    a walk, or the committed ones after a
    flush
5   Every tag leaves the queue within       age of each live  smtbmc yices,    unbounded     life_bound, life
    ``LIFE_BOUND`` = 20 cycles              tag               1-step induction
                                                              and fairness
                                                              rules
=== ======================================= ================= ================ ============= ================

Properties 1 to 3 and 5 hold in every reachable state of their harness.
Property 4 does so once every term of section 6.3 has passed. At the last
run every term passed except the base part of the walker term, which was
stopped undecided (section 10). Two
bounded tasks of the block harness stay beside them. The ``restore`` task
checks property 4 on the whole block for 9 steps, which hold a restore
from the branch's own checkpoint or a flush restore. The ``progress`` task
checks the tag-life bound for 9 steps, and that every restore comes no
later than *t* + ``RESTORE_LIMIT`` and that a flush restores in *f+1*.
Neither of these two deadlines has an unbounded proof. The restore
harness asserts the first one in simulation.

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

6. Restore path proof
=====================

6.1 Harness
-----------

The restore harness ``formal/ebr_restore_tb.sv`` holds ebr_checkpoint_store
and ebr_walker, which contains ebr_rename_log, and drives every other input
of the two from free choices. It models the branch order queue (head tag,
next tag, live bits, the record of each tag), the ROB, rename and the R2
stage, and keeps a shadow of the branch stream. At rename it records, per
tag, the map and free-list head right after the branch's slot, its ROB index
and the covering record that the checkpoint store returned for it, and per
ROB entry the logged destination and the map and head after the entry. A
recovery expects the map recorded for its winner, and a flush expects the
committed map after the commits of its cycle. Property 4 is that every
restore pulse was expected and carries the expected map and head.

The tag counter starts at a free value taken while reset is low. This
start is the state after a flush at that tag, so a tag wraparound can come
in the first cycles of a trace.

6.2 Environment
---------------

The harness forms each input from the choices and its own state, and
nullifies what a rule forbids. The table lists the rules. The other R2
leaves carry free covering records, and the read enable is free when there
is no winner.

=========================== ===========================================================
Input                       Rule kept
=========================== ===========================================================
Rename group                valid slots contiguous from slot 0, consecutive ROB indices
                            from the ROB tail, no group while the walker blocks rename,
                            branch count within the free tags, ROB never overfilled,
                            free-list head and map taken from the restore pulse first
Slot tags                   the next tag plus the branches in older slots
Recovery in R2              any tag that was live in the cycle before, so at least two
                            cycles after its allocation, with the covering record and
                            ROB index recorded for it, and dropped in a flush cycle.
                            Every younger tag is squashed by it, so a later winner is
                            older or the same branch, as the oldest select gives
Checkpoint read and leaf    read enabled in every cycle with a winner, the winner's
                            leaf one-hot and holding its covering record
Commit                      only renamed entries, in order, never past the winner of the
                            same or the previous cycle, because a branch commits no
                            earlier than three cycles after its result
Flush                       any cycle, ``flush_head`` is the ROB head after the commits
                            of that cycle
=========================== ===========================================================

6.3 Invariants
--------------

Each task of ``ebr_restore.sby`` asserts one term in one step of induction
and assumes that every term held in the cycle before, as in section 5.2.
The ROB and chain terms are asserted for one entry or tag index, a free
constant, which covers every index, while their assumptions cover all of
them. The five tag and ROB terms name no signal of the units and assume
only each other. The table lists the terms. Each is also a concurrent assertion of the
harness in simulation.

=================== ================================================================
Task                Term
=================== ================================================================
restore_map         property 4: a restore pulse is expected and carries the expected
                    map and free-list head
restore_tags        the live set is the range from the head tag to the next tag, with
                    wrap bits that follow the head, and every tag that may win is live
restore_rob         the ROB holds at most 8 entries, and every branch entry in it
                    names a live tag that points back at it
restore_rob_tags    every live tag points at a branch entry in the ROB that names it
restore_rob_links   the tag before a live tag is live and older in the ROB with no
                    branch between, and no branch lies before the head tag's entry
restore_rob_pairs   tag order and ROB order agree for every pair of live tags
restore_log         the log's ROB head and committed map and head equal the shadow's,
                    every written log row equals the shadow's entry, and every entry
                    in the ROB is written
restore_chain       the map and head after each entry in the ROB are those before it
                    with its destination laid over, starting from the committed ones
restore_chain_tags  the map and head recorded for each live tag are those after its
                    ROB entry
restore_rename      the speculative map of the checkpoint store with the registered
                    group laid over equals the shadow's, which equals the map after
                    the last entry in the ROB, or the expected restore is that map
restore_checkpoints the pending capture and every taken checkpoint whose owner is
                    live hold the owner's map and head, a taken checkpoint whose
                    owner's index is live is owned by that tag, at most one taken
                    checkpoint has a live owner, the replay count is at most 8, and
                    no capture comes during a replay
restore_covers      the covering pointer and every live tag's covering record name a
                    checkpoint that is taken and owned when the owner is live, with a
                    replay length equal to the ROB distance from the owner, never more
                    than 7 and not less than the tags between. A live owner's
                    checkpoint is the pointer's and covers every later live tag. The
                    pointer lies at most 8 tags back, and while both checkpoints are
                    taken outside a walk its owner is live
restore_walker      the walker blocks rename exactly while it is not idle, a restore
                    is pending exactly while it blocks or pulses, the restore pulse
                    never meets a walk, and in the base and replay states the
                    remaining log entries laid over the base or working map give the
                    expected map and head
=================== ================================================================

The covering and walker terms are proved in three parts each, and each
part is a task of its own that assumes every whole term in the cycle
before. The table lists the parts.

====================== ==============================================================
Task                   Part
====================== ==============================================================
restore_covers_pointer the covering pointer's checkpoint, replay count and age, and
                       its live owner while both checkpoints are taken
restore_covers_owned   every taken checkpoint with a live owner is the pointer's and
                       is that owner's covering record
restore_covers_tags    the covering record of one live tag, a free constant index
restore_walker_block   the block, pending-restore and idle-state relations
restore_walker_base    the base state: the replay from the base map gives the
                       expected map and head
restore_walker_walk    the replay state: the rest of the walk from the working map
                       gives the expected map and head
====================== ==============================================================

Setting ``EBR_RESTORE_LENGTH`` asserts the walker parts for one replay
length only (9 stands for 9 and more), so that a call meets a fixed number
of log entries. One run of the base part for length 7 alone was stopped
undecided after 12 minutes, and ``make formal-deep`` does not set it.

The checkpoint terms carry the reserve argument of the architecture: a
forced checkpoint is taken only more than ``REPLAY_MAX`` entries past the
last one, so it never finds both checkpoints held by live owners, and the
replay length of a covering record is exact whenever its owner can still
be restored from. Two terms are also bound checker assertions that hold for
the block alone: ``a_restore_after_walk`` in the walker checker and
``released_after_owner`` in the checkpoint store checker.

6.4 Depth witnesses
-------------------

The ``restore_depth`` task covers five restores by walk: a replay of
``REPLAY_MAX`` = 7 entries from a checkpoint, one of 7 entries from the
committed map, one from a checkpoint whose owner has the other tag wrap bit
than the winner, one from the committed map whose winner has the other wrap
bit than the head tag, and a replay of 7 entries that crosses the ROB
wraparound. Each is reached, the longest replays at steps 13 and 14 and the
tag wraparounds at step 7, which shows that the assumptions leave these
walks in the proof.

7. Tag-life proof
=================

7.1 Decomposition
-----------------

Property 5 is proved in two parts. The shadow model's live bits equal the
block's in every reachable state (``inv_queue``), so the block's tag ages
equal the shadow's. The ``life`` task proves that equality by 1-step
induction over the invariants of section 5.3, and with it the assertion
that no live bit of the block stays high for more than ``LIFE_BOUND`` = 20
cycles. It assumes the bound on the shadow's ages, which ``life_bound``
proves on the environment and shadow model alone. There the block's rename
status is cut free, its free-tag count is tied to the shadow's live set
(property 2), and the invariants of section 5.3 that name no block signal
are assumed from the cycle before.

7.2 Fairness invariants
-----------------------

Both tasks use the fairness rules of section 2. ``life_bound`` asserts the
five terms below together with the bound, each also assumed in the cycle
before, and all hold in one step of induction. The rank and the bound are
asserted for one tag index, a free constant, which covers every index and
keeps the solver call to one tag's rank.

=============== =================================================================
Term            Invariant
=============== =================================================================
life_wait       the commit hold-back counter is at most 2
life_result     an unresolved live tag has an allocation age of at most 3
life_groups     at most W live tags share each allocation age from 0 to 3
life_age        a live tag's allocation age equals its age
life_rank       a live tag's age plus its rank is at most ``LIFE_BOUND`` - 1
=============== =================================================================

7.3 Rank
--------

Entry *k* from the ROB head becomes ready to commit within *r(k)* cycles:
3 minus its result age once its result is in, 6 minus its allocation age
before, and 0 for an entry that is not a branch. The rank of a tag at
position *p* is the largest of *r(j)* + 2 + 3 floor((*p* - *j*) / 2) over
the entries *j* up to it. The run of entries at the head that are ready
already counts as one term, 2 minus the hold-back counter plus
3 floor(*p* / 2). A tag is committed within its rank, and every cycle in
which it stays live lowers its rank by at least one, so its age plus its
rank never grows. A new tag has age 0 and rank at most 6 + 2 + 9 = 17, so
it commits at an age of at most 17 and its live bit clears at 18.

The rank was checked against an exhaustive search of the commit rules
before it was written as an invariant: for every position up to 6, every
readiness from 0 to 6 per entry and every counter value, it bounds the
latest commit and falls by one or more under every allowed commit count.
The proof does not rest on that search.

8. Simulation
=============

The same properties are written as concurrent assertions in the harness
under ``EBR_FORMAL_SIM``. ``formal/ebr_formal_sim.sv`` drives the choice
inputs with random values, with fairness on, and fails a run that saw no
kill, restore or flush. The life terms of section 7.2 and the shadow bound
are asserted there as well. ``formal/ebr_restore_sim.sv`` drives the restore
harness in the same way, with rare recoveries, flushes, commits and
low-confidence branches so that the ROB fills behind one checkpoint, and
fails a run that saw no walk of ``REPLAY_MAX`` entries. The restore harness
asserts property 4, the restore deadline and every term of section 6.3 as
concurrent assertions. ``make formal-sim`` runs both on the simulator for
the seeds in ``FORMAL_SIM_SEEDS`` (20,000 cycles each) with every bound
checker of ``dv/checkers`` compiled in, and the block harness also builds
and runs under Verilator.

9. Mutant proofs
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
tables of the large build and the 1,024-entry flop tables of the small
build were not proved. The miter with the small build's configuration,
run once by hand outside any make target, stopped undecided in its base
case at step 1, at its 50-minute limit. ``make mutants`` runs this target
for every row that names it and counts the row as proved only when the
proof passes.

Row 25 inverted the flush condition of the recovery-in-progress register
of ebr_resolve. The arbiter no longer has that register or a filter against
the recovery in progress, because the live check in R2 drops every younger
candidate. The ``filter`` task, which proved that the filter never removed
a live candidate, was removed with it. The line of row 25 is gone from the
RTL, and the row has no proof.

10. Results
===========

The table gives the result of each task at its last run. The block tasks
up to ``wraps`` are from the last complete run of ``make formal`` with
``FORMAL_JOBS`` = 3, before the life tasks were added. The life tasks, the
restore tasks and the simulation runs are from their own runs on a machine
shared with other work (load average 28 to 37 on 8 cores, and up to 70 for
the restore tasks of the final harness). The restore times are wall-clock
times of single ``sby`` runs of the task, at most three at a time, with a
limit of 30 min each.

=================================== ======================= ==================================
Task                                Engine                  Result
=================================== ======================= ==================================
lemmas                              smtbmc yices            pass, 4-step induction
inv_* (17 tasks)                    smtbmc yices            pass, 1-step induction
oldest, squash, reuse               smtbmc yices            pass, 1-step induction (unbounded)
restore                             smtbmc yices            pass, no failure within 9 steps
progress                            smtbmc yices            pass, no failure within 9 steps
wraps                               smtbmc yices            cover reached at step 16
life_bound                          smtbmc yices            pass, 1-step induction, 2 min
life                                smtbmc yices            pass, 1-step induction, 1 min 30 s
restore_tags, restore_rob,          smtbmc yices            pass, 1-step induction, up to 15
restore_rob_tags,                                           min of CPU time each, before the
restore_rob_links,                                          split of the covering and walker
restore_rob_pairs                                           terms, not run again
restore_map                         smtbmc yices            pass, 1-step induction, 86 s
restore_log                         smtbmc yices            pass, 1-step induction, 78 s
restore_chain                       smtbmc yices            pass, 1-step induction, 209 s
restore_chain_tags                  smtbmc yices            pass, 1-step induction, 286 s
restore_rename                      smtbmc yices            pass, 1-step induction, 115 s
restore_checkpoints                 smtbmc yices            pass, 1-step induction, 143 s
restore_covers_pointer              smtbmc yices            pass, 1-step induction, 21 s
restore_covers_owned                smtbmc yices            pass, 1-step induction, 18 s
restore_covers_tags                 smtbmc yices            pass, 1-step induction, 25 min
restore_walker_block                smtbmc yices            pass, 1-step induction, 15 s
restore_walker_base                 smtbmc yices            open: stopped undecided in the
                                                            induction step at its 30 min
                                                            limit
restore_walker_walk                 smtbmc yices            pass, 1-step induction, 16 min
restore_depth                       smtbmc yices            all 5 covers reached, steps 7 to
                                                            14, 30 s, before the split
formal-sim, 4 seeds x 20,000 cycles simulator               pass, both harnesses, 18 s
mutant-proofs, row 13               smtbmc yices            pass, 2-step induction
=================================== ======================= ==================================

``make formal`` took 6 min 40 s and 6 min 19 s of wall time in two runs on
three solver processes before the life tasks were added. Every task of
``make formal`` has a timeout of 600 seconds, counted from the start of the
run because sby starts every task at once, and ``make formal`` fails on any
failed, undecided or timed-out task. On the shared machine a run with
``FORMAL_JOBS`` = 2 timed out in every task, as did a run of the same tasks
in another build folder at the same time, so ``make formal`` with the life
tasks has no passing run yet. It is part of CI, where it gets every job
slot.

``make formal-deep`` runs the restore path proofs outside CI, with a timeout
of 3,600 seconds per task. Property 4 over a walk is not proved until every
restore task passes. Until then it rests on the 9-step block proof, the
restore terms that did pass and the simulation run of the restore harness,
which asserts every term.
