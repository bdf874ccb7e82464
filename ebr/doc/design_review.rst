.. ===========================================================================
.. design_review.rst : review findings and the checks that cover them
.. ===========================================================================

=============================
Eindhoven-BRU design review
=============================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second reading of the plan added cases SR-1 to
SR-4. A later change to the collector's view of the oldest unresolved branch
was reviewed by a reviewer who read only the specification and the change,
which gave SR-5 to SR-7. The table gives each failing case, its severity, the
fix, and the test or run that covers it. A test named here is a line of
``dv/tests/regression.list`` unless it is marked as a checker assertion.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 40 8 30 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A checkpointed branch in slot 0 and a writer of another register in
       slot 1. A speculative map updated in the same cycle makes the capture
       store the new mapping, and a restore hands out a register that is
       still in use.
     - high
     - The speculative map takes a group one cycle late and the capture lays
       slots 0 to k over the map before the group.
     - ``committed_base`` (checkpointed branch in every slot of its group, then a mispredict on it)
   * - DR-2
     - A branch flipped by an early recovery resolves against its new path
       during its own walk, is found not older than the recovery in progress
       and is dropped.
     - high
     - A mispredict on the branch of the recovery in progress is acted on
       (older or equal wins) and restarts the restore from its base.
     - ``early_undo`` (an early recovery on a correctly predicted branch undone at each cycle of its own walk and in the cycle after the kill)
   * - DR-3
     - A flush while a mispredict is in R2, during a walk or while an event
       is in E2 lets a kill, redirect or restore leave after the flush.
     - high
     - A flush cancels R1, R2, E1, E2, the kill and redirect being loaded and
       the walk.
     - ``flush_stages`` (flush in R1, R2, K, each walk cycle and the restore cycle), ``early_flush`` (flush in E1, E2 and the R2 cycle of an early candidate, and in the cycle of a marked branch's result), ``flush_storm`` (random flushes with random events)
   * - DR-4
     - Comparing by wrap bit first and index second picks the wrong oldest
       tag across a wrap.
     - high
     - Equal wrap bits: the smaller index is older. Different wrap bits: the
       larger index is older.
     - ``multi_mispredict`` (every port order across tag and ROB wraps), ``older_during_walk``, ``random``
   * - DR-5
     - After a flush a stale covering pointer names a checkpoint of a
       squashed branch, and a new branch with a reused tag restores from it.
     - high
     - Covering pointer with a valid bit, cleared at a flush and reloaded at
       every recovery. Owner tag and valid bit per checkpoint, both checked
       at restore.
     - ``flush_reuse`` (flush, reuse of the old owner's tag value, then a mispredict)
   * - DR-6
     - An event squashed by an older mispredict still wins the select in its
       R2 and discards the corrected path.
     - medium
     - The candidate carries its event's ROB index and is dropped when a kill
       or flush squashed the event.
     - ``early_meeting`` (an older mispredict one cycle before, in and after the early select, and a result of the target in the select cycle), ``early_leaf`` (a mispredict between the target and the event in the select cycle, with every other port mispredicting)
   * - DR-7
     - An early recovery squashes its own event and trains that as a match,
       so wrong guesses raise the confidence.
     - medium
     - The causing record is kept out of squash training and is trained at
       the marked branch's resolution.
     - ``early_undo`` (repeated wrong guesses end the predictions), ``ebr_early_recovery_tb``
   * - DR-8
     - Correct-path TLB events hold every record, and the wrong-path event
       finds none and is dropped.
     - medium
     - Predict without a free record, training lost and counted. With every
       record busy the oldest training write beats the lookup.
     - ``records_full``, ``pointer_early`` (correct-path TLB events hold the records), ``ebr_early_recovery_tb``
   * - DR-9
     - The mispredict-under-mispredict event carried the unresolved branch's
       own ROB index, so it was always a false alarm.
     - medium
     - The event carries the ROB index, PC and history of the mispredict that
       reached the threshold.
     - ``nested_mispredict`` (three mispredicts under an unresolved branch, trained twice, then an early recovery)
   * - DR-10
     - Output flops reset to their in-reset values, so the first cycle after
       reset could accept nothing.
     - medium
     - Output flops reset to their after-reset values and one gate each
       forces the in-reset values while the synchronized reset is low.
     - ``reset_cases`` (reset alone, during a walk, during an early recovery and with register traffic, then a group, results, an event and a register access in the first cycle after reset), ``random_reset``, ``ebr_csr_tb``
   * - SR-1
     - A mispredicted branch commits one cycle after its result and a
       younger wrong-path instruction traps or commits before the kill.
     - high
     - A branch resolved in cycle t and everything younger commit or trap no
       earlier than t+3. The ROB model keeps the rule and a checker asserts
       it.
     - ``commit_gap``, and the commit assertion of ``ebr_boq_checker``
   * - SR-2
     - A late result of a squashed branch arrives after its tag was handed
       out again and resolves the new branch.
     - high
     - Execute presents no result for a squashed tag later than one cycle
       after its kill or flush. The execute model uses that window.
     - ``stale_tag_reuse``, ``stale_results``
   * - SR-3
     - A second recovery of the same branch meets the end of its first
       restore, so rename is either unblocked on the wrong path or never
       unblocked.
     - high
     - A new recovery cancels any restore still due, restarts the restore
       from its base and keeps rename blocked until the new restore.
     - ``early_undo`` (second recovery of a marked branch during its own walk), ``ebr_walker_tb`` (a new start in the cycle a restore is due), ``older_during_walk``
   * - SR-4
     - A conditional branch predicted not taken has no taken target, so an
       early flip to taken redirects to the fall-through.
     - medium
     - The predicted target of a conditional branch is always its decoded
       taken target, and the target is compared whenever both directions
       are taken.
     - ``conditional_target``
   * - SR-5
     - A branch B and a younger instruction E are allocated in one group in
       cycle c-1, and no older branch is open. The view of cycle c holds no
       branch, so an event of E is counted as a false alarm and loses its
       early recovery.
     - medium
     - When no branch was open at the start of c-1, the collector's copy
       holds the first branch of the group accepted in c-1, if it has one.
       It holds no branch in the cycle after a flush.
     - ``oldest_view`` (an event in the cycle after B's group, untrained and
       with a trained entry, a first branch in slot 1, a group in the cycle
       after a flush, and a group presented with the flush)
   * - SR-6
     - B, the only older open branch, resolves correctly in cycle e-1. The
       text left open whether the event of cycle e is then a false alarm,
       and a collector that read B's state in e dropped the event with no
       record, so its entry was never trained.
     - medium
     - The results of e-1 are not yet seen, so the event is not a false
       alarm. It takes a record and is trained as any other event, which
       the specification now states.
     - ``oldest_view`` (a result one and two cycles before the event, and a
       trained entry lowered by the record at the event's commit, so that
       the next round makes no prediction)
   * - SR-7
     - The rule named "the oldest branch that was live and unresolved or
       marked" and said that the kills of c-1 are not yet seen. It could be
       read to include a marked branch that is no longer live, and a kill
       visible in c-1 was decided in R2 of c-2 and is already applied.
     - low
     - The paragraph was rewritten around a registered copy of the oldest
       live branch that was unresolved or marked, with the results, the
       recoveries decided in R2 and the commits of c-1 not yet seen.
     - ``oldest_view`` (results before the event, events after a flush, and
       the nested count with B resolving around the third mispredict)
