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
  and with the live bits of the branch order queue (``boq_live_q``).

Reset is held low in the first step and high after it. The environment is
idle and the checks are off until two edges after reset rises, as the
interface specification (section 6) requires. The event and register ports
are tied to zero. Branch PCs and targets take one of two values, which is
enough for every kind of mispredict.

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
``formal/ebr_formal.sby`` and is run with the command in the last column
from the repository root.

=== ======================================= ================= ============ ================ ==================== =======================================
No. Property                                Checks            Engine       Depth            Assumptions          Command
=== ======================================= ================= ============ ================ ==================== =======================================
1   The kill acts on the oldest reported    kill valid, tag,  abc bmc3     12 steps         section 2            ``make formal-proofs FORMAL_TASKS=oldest``
    mispredict that is still live           ROB index, early
                                            flag, redirect
2   No squashed tag survives a kill or      ``free_tags``,    abc bmc3     11 steps         section 2            ``make formal-proofs FORMAL_TASKS=squash``
    flush                                   live bits,
                                            squash mask
3   No live tag is handed out again         ``next_tag``,     abc bmc3     12 steps         section 2            ``make formal-proofs FORMAL_TASKS=reuse``
                                            tags of each
                                            group
4   The restore carries the map and         restore pulse     abc bmc3     8 steps          section 2            ``make formal-proofs FORMAL_TASKS=restore``
    free-list head right after the          expected, map,
    winner's slot, or the committed ones    free-list head
    after a flush
5   Every tag leaves the queue within       life of each      abc pdr      unbounded        section 2 and the    ``make formal-proofs FORMAL_TASKS=progress``
    ``LIFE_BOUND`` = 20 cycles, every       live bit, restore                               fairness rules
    restore comes no later than             age, flush
    *t* + ``RESTORE_LIMIT``, and a flush    restore
    restores in *f+1*
=== ======================================= ================= ============ ================ ==================== =======================================

Reset takes steps 0 to 2 of a bounded run, so a depth of *d* steps covers
*d* - 3 cycles of traffic. Eight steps hold a group, its result, the kill
and a restore from a checkpoint. Eleven and twelve steps add a second
mispredict during the walk. None of the depths reaches tag wraparound, which
only the simulation run covers. The depths are what the solver decided in
about five minutes per task, because the time per step grows about fourfold
from step 9 on. The unbounded task stops after 900 seconds and then counts as
undecided.

5. Simulation
=============

The same properties are written as concurrent assertions in the harness
under ``EBR_FORMAL_SIM``. ``formal/ebr_formal_sim.sv`` drives the choice
inputs with random values, with fairness on, and fails a run that saw no
kill, restore or flush. ``make formal-sim`` runs it on the simulator for the
seeds in ``FORMAL_SIM_SEEDS`` (20,000 cycles each), and the harness also
builds and runs under Verilator.

6. Results
==========

The table gives the results of the last run.

=== ============================================ ==========================================
No. Proof                                        Simulation, 4 seeds x 20,000 cycles
=== ============================================ ==========================================
1   pass, no failure within 12 steps             pass
2   pass, no failure within 11 steps             pass
3   pass, no failure within 12 steps             pass
4   pass, no failure within 8 steps              pass
5   undecided at 900 s (frame 14), a failure     pass
=== ============================================ ==========================================

``make formal`` runs the proofs and the simulation and fails on any failed,
undecided or timed-out task. It is not part of CI. It fails at present,
because property 5 is undecided. The bound on tag life has held in
simulation only, where it was checked on every cycle of every seed.
