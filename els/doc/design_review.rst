.. ===========================================================================
.. design_review.rst : review findings and the checks that cover them
.. ===========================================================================

=============================
Eindhoven-LSU design review
=============================

1. Findings
===========

The plan was reviewed before design work by a reviewer who had only the
requirements and the plan. Rows LR-1 to LR-8 are its findings, all fixed in
the plan before the RTL was written. Rows AR-1 to AR-8 were found while the
interfaces and units were written and the first top-level runs were made,
by reading the plan against concrete cases and by the tests. Rows AR-9 and
AR-10 were found by the reset tests and by the wake-bound property. The table
gives each failing case, its severity, the fix, and the test or run that
covers it. A test named here is a line of ``dv/tests/regression.list`` on
both builds unless a build is named.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 40 8 30 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A store's address passes S4 before its data is in. When the data
       lands later nothing completes the store, and data landing in the S4
       cycle itself completes neither half.
     - high
     - The address half completes from S4 after its violation check and the
       data half from the data write, each on its own port. The ROB counts
       the store complete when both halves are in.
     - ``store_halves`` (data before, in and after S4 on every pipe and
       port), and the store-queue checker's assertion that each half
       completes exactly once
   * - LR-2
     - A store's translation misses in S2 and the pipe cannot park it, so
       it never gets an address and loads with a wait-table bit park for
       good.
     - high
     - The store parks in its entry on the refill and the store replay
       scheduler reissues it through the last store pipe, whose issue
       allowed drops one cycle ahead.
     - ``store_tlb_miss``, and TLB misses on stores in ``random``
   * - LR-3
     - A miss response names handle h in L2 in the cycle of the fill for
       h. Parking in L3 compares only the L3 cycle's wakes, so the load
       waits for ever and pins the commit limit.
     - high
     - The wake events of the L2 cycle travel into L3 and parking compares
       both cycles' events.
     - ``wake_same_cycle`` and ``model_fill_l2``, and case MC-1 of the
       pipeline model (``make model``)
   * - LR-4
     - An SC's conditional write is accepted and an interrupt flushes in the
       next cycle. The SC re-executes and fails, and the loop counts twice.
     - high
     - An operation whose first request was accepted is irrevocable, and
       head performing keeps the core from flushing for an interrupt until
       it commits.
     - ``flush_atomic`` (flush in each cycle of an AMO, LR, SC and I/O load),
       and ``litmus_counters`` (AMO and LR/SC counters of every hart under
       random kills and flushes)
   * - LR-5
     - The commit limit froze while any check was in flight, and released a
       replayed load one cycle before its kill could arrive.
     - high
     - The limit is clamped per load, at or below the oldest candidate of
       every check in flight and at or below a replayed load until a kill
       covers it.
     - ``model_kill_after_replay`` (kill one and two cycles after a
       replay), ``measure_loss`` (loads commit at full rate with both store
       pipes busy and a line loss every cycle), and case MC-2 of the
       pipeline model
   * - LR-6
     - An oldest pick per store pipe over 128 entries followed by a ROB-age
       compare of the picks took about 3.2 ns.
     - medium
     - Every violation mask and the line-loss mask are ORed into one
       load-queue mask and picked once in queue order.
     - ``make synth`` on the large build (``els_order`` timing)
   * - LR-7
     - FENCE o,r did not wait for older I/O stores.
     - medium
     - r or i in the successor set makes a barrier, and w or o in the
       predecessor set waits for the drain.
     - ``fence_io`` and ``io_order`` (I/O store, FENCE o,i and I/O load, in
       order at the memory side, also with the store held at the drain port)
   * - LR-8
     - Output flops reset to their in-reset values, so the first cycle
       after reset could not take a full group.
     - low
     - Outputs reset to their post-reset values and the synchronized reset
       forces the in-reset values with one gate each.
     - ``random_reset`` (a full group and a register access in the first
       cycle after reset, and reset in mid-traffic), ``reset_first_cycle``
       (the group and register access, then an issue on every pipe and
       port, with their results checked), ``reset_nonspec`` and
       ``reset_drain`` (reset alone with an access or stores outstanding)
       and ``reset_all_harts``
   * - AR-1
     - An AMO with a misaligned address completes its address half with the
       exception, but its load-queue entry never performs, so the commit
       limit stops at the AMO and the ROB never reaches it to trap.
     - high
     - The sequencer writes back an AMO, LR or SC whose address has an
       exception, with that exception, which marks the entry performed.
     - misaligned AMOs in ``random``
   * - AR-2
     - Counting AMO and SC commits in the commit port's store count marks
       the next plain store committed before it commits, so it can drain
       early.
     - high
     - The store count holds plain stores only, and the sequencer releases
       AMO and SC store entries itself.
     - ``atomics`` and ``random``
   * - AR-3
     - A flush in the very cycle an AMO's locked read is accepted squashes
       the AMO, whose irrevocable flag rises only in the next cycle. The
       memory side keeps the line locked and the unlocking write carries a
       lost operand.
     - high
     - The load and store queues keep the sequencer's entry when its first
       request is accepted in the kill cycle.
     - ``flush_atomic``
   * - AR-4
     - A store boundary taken while the load queue is full lies exactly one
       lap ahead of the head, and the wrap-bit compare then takes the
       oldest load for younger than the store and replays a committed load.
     - high
     - Boundary compares treat an equal index with a different wrap bit as
       a full lap.
     - ``queue_wrap`` and ``random``
   * - AR-5
     - A store drains before the load that forwarded from it writes its
       entry, so the entry names a store that has left the queue and a
       head-relative age compare misorders it (MC-5 of the pipeline model).
     - medium
     - Forward sources are compared pair by pair by index and wrap bit, and
       a drained source counts as older than every store in the queue.
     - ``model_forward_drain``
   * - AR-6
     - The sequencer stops shielding an AMO's store entry at retire. An AMO
       that writes back before its unlocking write is accepted, retires and
       meets a flush would lose its entry to the squash, and the later
       release would free another store.
     - medium
     - The store queue marks an AMO or SC entry committed once the ROB head
       passes it, so kills never reach it.
     - ``flush_atomic`` and ``atomics``
   * - AR-7
     - A hart forwards to a fenced load from its own store, the store drains,
       another hart writes the line, and the fence then performs. With a
       memory side that keeps no copy of a drained line, no loss arrives and
       the load commits the overwritten value (fenced CoWR).
     - high
     - The specification states that a drained store, an unlocking write
       and a successful conditional write leave their line with the hart
       with write permission, so the other write always comes as a loss.
     - ``litmus_cowr`` (seed 805, 200 iterations, on the small build) and
       the perform-window checker on every test
   * - AR-8
     - A competing write lands in the cycle an LR read is accepted, one cycle
       before the hold output rises, and clears the reservation every time,
       so an LR/SC loop never succeeds.
     - medium
     - The memory side defers probes of the reserved line from the cycle it
       accepts the LR read.
     - ``sc_reservation`` (an LR/SC loop against a hart that writes the
       same line) and ``hold_agent``
   * - AR-9
     - The memory side answers a fault to a request of an AMO, LR, SC or
       I/O load. The operation stays irrevocable, the core's flush for the
       trap cannot squash it, its entries stay, and head performing stays
       high for good, which blocks interrupts.
     - high
     - A fault answer means the memory side performed nothing. The
       operation writes back the access fault and stays shielded until the
       cycle of that writeback, and from then on a flush squashes it.
       Head performing falls after that flush.
     - ``nonspec_fault`` (a fault on each request kind) and
       ``nonspec_fault_random``
   * - AR-10
     - A load parked on a store's missing data waits on that store entry's
       data bit. If the store gets its data and drains, and a younger store
       takes the entry before the load is picked, the bit is clear again
       and the load waits for the younger store's data, which can depend on
       the load itself.
     - high
     - A load parked on store data is also ready once its store has
       drained, by the same wrap-safe compare as a load parked for a drain.
     - ``proof_data_wake`` and the wake-bound property of the load-queue
       checker (``make formal``)
