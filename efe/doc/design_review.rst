.. ===========================================================================
.. design_review.rst : review findings and the checks that cover them
.. ===========================================================================

==========================
Eindhoven-FE design review
==========================

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Rows FR-1 to FR-5 are their findings, all fixed
in the plan before the RTL was written. Rows ER-1 to ER-10 were found while
the units were written and the first top-level runs were made, by the
top-level testbench, the unit testbenches, the bound checkers and synthesis.
Rows ER-11 to ER-16 were found later by directed cases at the ports, each
of which failed before its fix.
The table gives each failing case, its severity, the fix, and the test or
run that covers it. A test named here is a line of
``dv/tests/regression.list`` on both builds unless a build is named.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 40 8 30 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - A 32-bit instruction starts in the last half-word of window A and
       its block is not yet in the block target buffer. The next block is
       predicted at the window end, so delivery decodes the upper half of
       the instruction as a compressed one and delivers and caches a
       phantom micro-op. Once the buffer learns the real end, every such
       straddle costs an override.
     - high
     - Prediction places a sequential successor at the window end. Delivery
       (decode, lookup and probe) starts a sequential successor at its
       predecessor's actual end, which the FTQ records. The branch check
       redirects a taken slot that points inside an instruction. A redirect
       onto a straddling first instruction reads both windows (target 8
       cycles).
     - ``program`` with ``loop_nest_straddle`` (241 instructions across a
       32-byte window, 468 across a 16-byte one), ``random`` lines, small
       ``random`` 2041 (ER-1), the path check of every line (no loss or
       repeat), ``measure`` (straddling redirect 8 cycles), and the fetch
       unit's bring-up test of the start move. The directed straddle cases
       with a cold buffer, during the clear walk and with the predecessor
       on the other path are not written yet.
   * - FR-2
     - User code at 0x10000 is cached. After an ecall the kernel jumps to
       0x10000 and the stream path delivers the user micro-ops instead of an
       instruction page fault. A machine-mode handler at a physical address
       equal to a cached user address runs the user's micro-ops.
     - high
     - The flush carries the privilege mode, and MRET and SRET flush. Lines
       are tagged with the mode they were filled under and hit only under
       it. The fetch request carries the mode.
     - ``program`` with ``privilege`` (18 traps across U, S and M) and
       ``translation`` (Sv39), ``remap`` (a supervisor page remapped to
       other code at every SFENCE.VMA), ``interrupt``. The memory side
       checks execute permission by mode.
   * - FR-3
     - The fetch request sent in the redirect cycle is taken by no block
       when the lookup hits. A later missed block reads that stale window
       first, delivers the redirect target's bytes as its own and fills
       them under its own PC.
     - high
     - The request for a redirect PC leaves only after the lookup misses.
       Each fetch-buffer window carries its block's FTQ pointer, checked at
       F2.
     - ``random`` and ``storm`` lines (redirects, refetches and flushes
       with hits and misses at random memory latencies), the fetch
       checker's window-ownership assertion, and ``measure`` (redirect
       latency on both paths).
   * - FR-4
     - With one-port predictor macros every trained block steals a
       prediction cycle, so a trained one-block loop predicts at most every
       other cycle and the no-lost-cycle and one-line-per-cycle targets
       fail.
     - high
     - Every table that training writes is one-read one-write or flops, and
       training writes only entries whose value changes.
     - ``measure`` on a trained loop with training running: 0.00 cycles
       lost per taken branch, 1.00 line per cycle.
   * - FR-5
     - A redirect to 0x1234_0000_0000_1000 is held as 0x1000 and a flag.
       The memory side never sees the flag, returns real bytes, and the
       fault value cannot be rebuilt.
     - medium
     - The flag travels with the request and the memory side faults it.
       The block keeps the full PC of the last redirect or flush, and a
       step across the boundary rebuilds the upper bits from the flag.
     - ``noncanonical`` (a jump to 0x1234_0000_0000_0100 and to the top of
       the canonical range with a 32-bit instruction straddling into the
       non-canonical half), PC and fault value compared with the
       instruction-set model.
   * - ER-1
     - The successor of a straddling instruction has a predicted taken slot
       at offset 0, inside that instruction. Once its start moves past the
       straddle the block holds no micro-op, its predicted target is
       followed, and the instructions after the straddle are lost (small
       ``random`` 2041).
     - high
     - The branch check redirects a taken block left empty by its moved
       start to that start, on both paths.
     - small ``random`` 2041 (``random_4``, 2,000,000 cycles).
   * - ER-2
     - A block whose later line misses in the micro-op cache has its
       recorded delivery start overwritten by the missing PC. An inclusive
       redirect naming that PC drops the whole entry although its first
       lines were delivered, and the FTQ reuses the entry.
     - high
     - The FTQ keeps the delivery start of a block whose later part misses.
     - small ``program`` with ``recursion`` and ``pointer_chase``, and the
       FTQ checker's rule that a redirect names a live entry.
   * - ER-3
     - A prediction read of a table row that training writes in the same
       cycle is discarded. The loop branch then trains as a miss, writes
       the row again and spoils the next read, so a trained one-block loop
       is mispredicted every few iterations.
     - high
     - Every predictor table forwards the row written in the read cycle.
     - ``measure`` (0.00 cycles lost per taken branch) and the direction
       unit testbench's forwarded-read case.
   * - ER-4
     - Training takes no FTQ entry during the clear walk, so the FTQ fills
       with committed blocks and prediction stops for about 4,100 cycles
       after every reset in the large build.
     - medium
     - Training takes and drops entries while the walk runs.
     - ``reset`` and ``measure``, and the training checker's walk rules.
   * - ER-5
     - Next-block entries of the blocks inside a loop replace each other,
       which moves the history window of the direction predictor, so loop
       exits of trip count 4 and 16 are not learned.
     - medium
     - Each next-block entry has a confident bit, trains from its current
       value, and is left alone by a truncated block.
     - ``accuracy`` (0 mispredicts per run at trip counts 4 and 16).
   * - ER-6
     - A return predicted right after reset reads a return-stack entry that
       was never written and delivers an odd target.
     - medium
     - The return-stack entries are reset with the pointer and depth, and
       the branch record of a predicted return or indirect jump carries its
       target with bit 0 clear.
     - ``program`` with ``recursion``, ``jump_table`` and
       ``pointer_chase``, ``storm``, ``reset``.
   * - ER-7
     - A width cast dropped the end of a block that the FTQ handed to fetch
       before its prediction was written, so the block ran to its window end.
     - high
     - The cast is mended, and the fetch checker asserts that every handed
       block receives its end.
     - the fetch unit's bring-up test with early handovers, and the fetch
       checker on every line.
   * - ER-8
     - The micro-op queue reads and writes any entry from any slot. Its
       muxes are most of the block's cells, and the write path from the
       FTQ tail through the branch check misses 2.78 ns by 268.9 ps in the
       large build.
     - high
     - The merge decision gates only the write enables, and the path whose
       chunk the check reads is chosen by the pointer match alone, so the
       FTQ entry check and the room count stay off the data path. Banking
       the queue by slot is not done.
     - ``make synth`` (the README gives the latest figure).
   * - ER-9
     - The register port is ready one cycle after reset ends, so a request
       in the first cycle is not taken.
     - low
     - Ready comes from a copy of the reset synchronizer's last stage.
     - every line (the testbench presents a register request in the first
       cycle after reset).
   * - ER-10
     - A fetch-fault micro-op is delivered with ``branch`` set, because its
       zero ``branch_kind`` field is the conditional encoding.
     - medium
     - The check and the branch flag treat a faulting slot, and every
       micro-op outside the branch unit, as no control transfer.
     - ``random`` lines with faulting pages and ``noncanonical``.
   * - ER-11
     - A JALR call (``jalr ra, -27(s6)`` at 0x20100) that the prediction does
       not know is cut by the branch check as a direct call and redirected
       to PC plus its immediate (0x200e5, an odd target). A trained JALR call
       has its predicted target replaced by PC plus immediate, so the core
       redirects it on every trip.
     - high
     - Only a JAL call is a direct transfer. A JALR call is checked as an
       indirect jump: not cut when unknown, sent not taken with the
       fall-through, and kept at the predicted target when it is the
       predicted taken slot.
     - ``indirect_call`` (immediate 0, 16 and -27, indirect-target table on
       and off, C.JALR), the record check that no predicted target is odd,
       and the queue checker's JALR call rules.
   * - ER-12
     - A block at an address with no memory behind it faults, and the
       stream path keeps writing the cached blocks predicted after it, about
       300 micro-ops in 40 cycles, until the next flush.
     - high
     - Once a chunk with a kept fetch-fault micro-op is written, the queue
       writes nothing from either path and raises no front-end redirect
       until a core redirect or flush.
     - ``fault_stop`` (eight rounds of a fault predicted into cached code),
       and the core model's check that the fault micro-op is the last one
       delivered.
   * - ER-13
     - After a redirect that misses the micro-op cache, a window whose last
       instruction straddles into the next window waits in F2 for that
       window, so the first micro-op comes in cycle 8 instead of 7.
     - medium
     - F2 passes the instructions before the straddling one at once and
       holds that instruction until the next window is answered.
     - ``straddle_latency`` (start offsets 14, 7 and 0 in the large build,
       with controls) and the fetch checker's split rules.
   * - ER-14
     - The fetch checker asserted that a handed-over block never starts
       past its last admitted offset, which a block whose taken slot lies
       inside a straddling instruction from its predecessor legally does.
     - low
     - The assertion allows that case only, and a second one checks the
       empty chunk it gives.
     - ``straddle_handout`` (the case reached four times in each build).
   * - ER-15
     - Lines already in the fill buffer are written two to three cycles
       after ``UOP_CACHE_ENABLE`` is cleared, against the rule that a
       disabled micro-op cache neither hits nor fills.
     - medium
     - A disabled cache writes no line and drops its fill buffer.
     - ``cache_disable`` (the fill and hit counters read around every
       toggle) and ``no_fill_disabled``.
   * - ER-16
     - With the fix of ER-13, a block whose last instruction straddles while
       the next window is unanswered, the usual case with the micro-op cache
       on, fills two lines: the instructions before the straddling one, and
       that instruction alone. The stream path then reads one more line for
       each such window, and straight code of mixed 16- and 32-bit
       instructions runs at 4.646 and 4.407 micro-ops per cycle instead of
       5.376 and 5.303 (large build).
     - medium
     - The micro-op cache holds the short chunk of a split block and joins
       the block's next chunk into the same line, so every line before a
       block's last is full.
     - ``stream_straddle`` and the fill scoreboard of
       ``efe_uop_cache_checker``, which compares every written line with
       the line built from the taken chunks.
