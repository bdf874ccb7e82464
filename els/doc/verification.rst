.. ===========================================================================
.. verification.rst : test plan, tests and cover points of els_top
.. ===========================================================================

================================
Eindhoven-LSU verification plan
================================

1. Testbench
============

The top-level testbench (``dv/tb/els_tb.sv``) instantiates one els_top per
hart, two in the large build and four in the small one, on one coherent
memory model. Each hart has a core model (``els_core.svh``) that
dispatches, issues, commits, kills and answers replays, and a memory-side
model (``els_memory.svh``) that answers loads, translations, fills, line
losses, drains and the non-speculative port. A reference model
(``els_reference.svh``) gives the value of every load and the result of
every AMO, LR and SC. Expected values come from these models, written from
``doc/interface.rst``, and never from the design. One bound checker per
unit (``dv/checkers/``) holds the concurrent assertions.

The core model issues the operations in the ROB in random order. For a
reference program it issues an address or store data only after every older
load whose value reaches that register has written back, so a load whose
address comes from an older load always waits for it, as in a core.
``dv/programs/memory_trace.py`` follows these producers through the source
registers of every committed instruction of the reference simulator's log
and writes them into the trace, keeping the youngest eight per register.
Random traffic names no producers.

The perform-window checker also checks every successful SC against the
last committed LR of its hart: the SC must be on the LR's line, and no other
hart or agent may have written that line between the LR's read and the SC's
write. The memory model applies the writes of one cycle hart by hart and
those of outside agents last, which orders a write in the LR's own cycle.

Directed cases run on hart 0 with a quiet memory side. A test is selected
with ``+test=NAME`` and runs for ``+cycles=N`` cycles or, for the litmus
tests, ``+iterations=N`` iterations. The lines of
``dv/tests/regression.list`` give the build, test, seed and length of every
run in CI. Longer runs are in ``dv/tests/regress.list``, which ``make
regress`` runs outside CI.

2. Tests
========

The table lists the tests by group and what each checks beyond the models'
values and the checkers, which every test runs.

==================== ======================================================== ==================================================================
Group                Tests                                                    Checks
==================== ======================================================== ==================================================================
Random               ``random``, ``random_private``                           mixed traffic with kills, flushes, misses and other writers, at
                                                                              least two load-queue wraps and 1,000 commits per hart
Reset                ``random_reset``, ``reset_nonspec``, ``reset_drain``,    each hart reset alone in mid-traffic, with a non-speculative
                     ``reset_all_harts``, ``reset_first_cycle``,              access outstanding or stores left to drain, and a full group,
                     ``wait_clear``                                           an issue on every pipe and a register read right after reset
Queues               ``queue_wrap``, ``throughput``                           both queues full across their wrap, and one operation per pipe,
                                                                              port and drain per cycle
Parking              ``park_miss``, ``park_tlb``, ``park_retry``,             each park condition wakes on its event and the load commits its
                     ``park_partial``, ``park_data``, ``park_wait``,          value, with the park counters read back
                     ``park_sequencer``, ``park_neighbours``,
                     ``wake_same_cycle``
Store address        ``store_halves``, ``store_tlb_miss``,                    data before, in and after S4, a store TLB miss with loads waiting
                     ``violation_pipes``, ``forward_sizes``                   on it, a violation from every store pipe, every forward size and
                                                                              offset
Kill                 ``kill_stages``, ``flush_atomic``                        kill, inclusive kill and flush at each pipe stage and before each
                                                                              sequencer acceptance
Ordering             ``fence_between_loads``, ``barrier_kinds``,              fences and barriers between loads of one and two lines, line loss
                     ``loss_timing``, ``limit_in_flight``, ``model_*``        in each load stage, a loss in each cycle around the performing of
                                                                              an open fence with commits at the first cycle the limit allows,
                                                                              and the counterexamples of the ordering models
Atomics and I/O      ``atomics``, ``younger_load_amo``, ``sc_reservation``,   every AMO at both sizes, loads to an AMO's word, SC after a lost
                     ``io_order``, ``fence_io``, ``hold_agent``,              or missed reservation, I/O order with FENCE o,i, and faults on
                     ``nonspec_fault``, ``nonspec_fault_random``              the non-speculative port
Registers            ``control_fields``, ``counter_carry``                    speculation and forwarding off, counter carries
Measurements         ``measure_latency``, ``measure_loss``                    the latencies of the interface specification, section 4.5
Programs             ``program``, ``program_shared``                          committed load values of the reference programs against the
                                                                              reference simulator's trace; in ``make regress`` also LR/SC
                                                                              loops, and pointer chains beside a second hart that writes the
                                                                              other words of their lines, whose loads of those words are left
                                                                              to the perform-window checker
Litmus               ``litmus_mp``, ``litmus_sb``, ``litmus_lb``,             every outcome against the allowed set of RVWMO, with and without
                     ``litmus_corr``, ``litmus_cowr``, ``litmus_2plus2w``,    fences, and atomic counters across all harts
                     ``litmus_iriw``, ``litmus_counters``
Corner cases         ``corner_*``, ``wake_bound``                             the cover points that the tests above leave open (section 3)
==================== ======================================================== ==================================================================

3. Cover points
===============

The design-side points are ``cover property`` statements of
``dv/checkers/els_cover_points.sv``, bound into every els_top as
``u_cover_points``. A point with a label ending in ``_large`` or ``_small``
exists in that build only. Verilator counts the points with
``--coverage-user``, and ``make coverage`` fails when a point of an
instance named ``u_cover_points`` is missed. The file holds 131 points, of
which two exist in the large build only. The table lists them with a test
that hits each, a directed test where one does. A label with braces stands
for one point per value.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - Label
     - Shows
     - Hit by
   * - ``c_park_fill``
     - a load parks on a cache miss with its handle
     - ``barrier_kinds``
   * - ``c_park_refill``
     - a load parks on a TLB miss
     - ``model_fill_l2``
   * - ``c_park_retry``
     - a load parks on a retry
     - ``measure_loss``
   * - ``c_park_partial``
     - the picked store covers only part of the load
     - ``forward_sizes``
   * - ``c_park_alias``
     - the picked store matches bits [11:3] of another word
     - ``park_partial``
   * - ``c_park_atomic_store``
     - the picked store is an AMO or SC
     - ``atomics``
   * - ``c_park_forward_off``
     - a load parks on a store with forwarding off
     - ``control_fields``
   * - ``c_park_store_data``
     - the picked store has no data yet
     - ``model_search_bypass``
   * - ``c_park_wait_table``
     - a load with its wait-table bit set parks on unknown store addresses
     - ``atomics``
   * - ``c_park_speculation_off``
     - a load parks on unknown store addresses with speculation off
     - ``control_fields``
   * - ``c_park_lr``
     - an LR is handed to the sequencer
     - ``barrier_kinds``
   * - ``c_park_io``
     - an I/O load is handed to the sequencer
     - ``fence_io``
   * - ``c_park_store_tlb``
     - a store parks on a TLB miss
     - ``reset_all_harts``
   * - ``c_{fill,refill}_with_response``
     - the fill or refill comes in the L2 cycle of the response that names it (LR-3)
     - ``model_fill_l2``
   * - ``c_{fill,refill}_after_response``
     - the fill or refill comes in the next cycle, the parking cycle (LR-3)
     - ``model_fill_l2``
   * - ``c_data_{before,in,after}_s4``
     - store data arrives before, in or after the S4 cycle of its store (LR-1)
     - ``atomics``
   * - ``c_store_tlb_miss_waiting_loads``
     - a store's translation misses while younger loads wait on unknown addresses (LR-2)
     - ``litmus_corr``
   * - ``c_kill_{l1,l2,l3,s1,s2,s3,s4}``
     - an exclusive kill reaches an operation in that stage
     - ``kill_stages``
   * - ``c_inclusive_kill_{l1,...,s4}``
     - an inclusive kill reaches an operation in that stage
     - ``kill_stages``
   * - ``c_flush_{l1,...,s4}``
     - a flush reaches an operation in that stage
     - ``kill_stages``
   * - ``c_{load,store}_queue_wrapped_full``
     - the queue is full with its entries across the wrap
     - ``queue_wrap``
   * - ``c_violation_pipe_0``
     - store pipe 0 finds a violation
     - ``atomics``
   * - ``c_violation_pipe_1_large``
     - store pipe 1 finds a violation
     - ``atomics``
   * - ``c_two_violations_large``
     - both store pipes find a violation in one cycle
     - ``atomics``
   * - ``c_violation_two_loads``
     - one store catches two loads
     - ``queue_wrap``
   * - ``c_violation_with_loss``
     - a violation meets cycle c+2 of a line loss
     - ``model_kill_after_replay``
   * - ``c_forward_{byte_0..7,half_0..6,word_0,word_4,double}``
     - a load forwards at that size and byte offset
     - ``forward_sizes``
   * - ``c_loss_with_response``
     - a loss of the line of a miss or retry response in its cycle
     - ``reset_all_harts``
   * - ``c_loss_with_hit``
     - a loss and a hit of the same line in one cycle
     - ``fence_between_loads``
   * - ``c_loss_in_l3``
     - a loss of the line of a load performing in L3
     - ``fence_between_loads``
   * - ``c_loss_in_park``
     - a loss of the line of a load parking in L3
     - ``loss_timing``
   * - ``c_fence_between_loads_{one_line,two_lines}``
     - a load performs behind an open fence that follows a performed load of the same or another line
     - ``reset_all_harts``
   * - ``c_younger_load_before_amo_address``
     - an AMO's address catches a younger performed load
     - ``atomics``
   * - ``c_younger_load_after_amo_address``
     - a younger load picks a known AMO and parks
     - ``atomics``
   * - ``c_sc_after_reservation_loss``
     - an SC starts after a loss cleared its reservation
     - ``reset_all_harts``
   * - ``c_sc_reservation_mismatch``
     - an SC starts with a reservation of another line
     - ``reset_all_harts``
   * - ``c_io_store_fence_io_load``
     - an I/O read follows an I/O store drain and a FENCE o,i
     - ``fence_io``
   * - ``c_reservation_hold_expiry``
     - the hold falls after 64 cycles with the reservation valid
     - ``hold_agent``
   * - ``c_flush_amo_{first,read,compute,write,write_wait,result,retire}``
     - a flush in each sequencer state of an AMO
     - ``corner_flush_sequencer``
   * - ``c_flush_{lr,io}_{first,read,result,retire}``
     - a flush in each sequencer state of an LR and an I/O load
     - ``corner_flush_sequencer``
   * - ``c_flush_sc_{first,wait,result,retire}``
     - a flush in each sequencer state of an SC
     - ``corner_flush_sequencer``
   * - ``c_amo_{swap,...,maxu}_{word,double}``
     - the locked read of each AMO function at each size
     - ``atomics``
   * - ``c_kill_{one,two}_after_replay``
     - the inclusive kill answers a replay one or two cycles after it
     - ``model_kill_after_replay``
   * - ``c_kill_drops_replay``
     - a kill squashes a replay candidate in its pick cycle
     - ``corner_replay_meets``
   * - ``c_replay_behind_outstanding``
     - a candidate is held back by an outstanding replay
     - ``corner_replay_meets``
   * - ``c_search_meets_s3``
     - an L2 search matches the S3 write of an older store
     - ``atomics``
   * - ``c_control_write_with_load``
     - a CONTROL write with loads in L2 or L3
     - ``corner_control_write``
   * - ``c_sequencer_before_replay``
     - a sequencer result and a woken load wait for the last pipe
     - ``atomics``
   * - ``c_group_with_kill``
     - a dispatch group in the cycle of a kill or flush
     - ``atomics``
   * - ``c_commit_with_kill``
     - commits in the cycle of a kill or flush
     - ``atomics``
   * - ``c_drain_with_kill``
     - a drain accepted in the cycle of a kill or flush
     - ``atomics``
   * - ``c_data_write_at_l3_read``
     - the data of a picked store is written in the load's L3 cycle
     - ``queue_wrap``
   * - ``c_s3_with_fill_wake``
     - an S3 write and a fill for a parked load in one cycle
     - ``reset_all_harts``
   * - ``c_flush_after_acceptance``
     - a flush while the head operation is irrevocable
     - ``corner_flush_sequencer``
   * - ``c_{kill,flush}_at_acceptance``
     - a kill or flush in the cycle of a first acceptance
     - ``flush_atomic``
   * - ``c_first_cycle_{register,full_group}``
     - a register access and a full group in the first cycle after reset
     - ``reset_all_harts``
   * - ``c_second_cycle_every_pipe``
     - an issue on every pipe in the cycle after, the first with entries
     - ``queue_wrap``

The litmus points are in ``dv/tb/els_litmus_cover.sv``, instantiated in the
testbench top as ``u_cover_points``. Each allowed outcome of each test has
one point per half (fenced and unfenced), hit when an iteration ends with
that outcome: 83 points, of which the 31 of IRIW exist in the small build
only, because IRIW needs four harts. The table lists them. Values are named
0 for the value before the iteration and 1 or 2 for the iteration's stores.
The rarer outcomes of CoRR and IRIW need the 2,000-iteration lines of the
regression.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - Label
     - Shows
     - Hit by
   * - ``c_mp_fenced_{y0_x0,y0_x1,y1_x1}``
     - MP with fence w,w and fence r,r
     - ``litmus_mp``
   * - ``c_mp_unfenced_y{0,1}_x{0,1}``
     - MP without fences, y=1 x=0 included
     - ``litmus_mp``
   * - ``c_sb_fenced_{y0_x1,y1_x0,y1_x1}``
     - SB with fence rw,rw on both harts
     - ``litmus_sb``
   * - ``c_sb_unfenced_y{0,1}_x{0,1}``
     - SB without fences, y=0 x=0 included
     - ``litmus_sb``
   * - ``c_lb_{fenced,unfenced}_{x0_y0,x0_y1,x1_y0}``
     - LB with fence r,w and without
     - ``litmus_lb``
   * - ``c_corr_{fenced,unfenced}_A_B_C``
     - the ten non-decreasing sequences of three reads of x on one reader
     - ``litmus_corr``
   * - ``c_cowr_{fenced,unfenced}_{read1_final1,read1_final2,read2_final2}``
     - the read of x after its own store, and the final x
     - ``litmus_cowr``
   * - ``c_2plus2w_{fenced,unfenced}_{x1_y2,x2_y1,x2_y2}``
     - the final x and y
     - ``litmus_2plus2w``
   * - ``c_iriw_fenced_xA_yB_yC_xD_small``
     - IRIW with fence r,r on the readers, 15 outcomes
     - ``litmus_iriw``
   * - ``c_iriw_unfenced_xA_yB_yC_xD_small``
     - IRIW without fences, all 16 outcomes
     - ``litmus_iriw``

The load-queue checker holds two more points per entry, which ``make
coverage`` reports without failing on them. ``c_wake_replays`` is a woken
load that enters L1 ``LOAD_QUEUE_ENTRIES`` + 2 cycles after its wake, behind
every older load and no sequencer result, and ``c_wake_bound`` one that
enters at the bound of ``LOAD_QUEUE_ENTRIES`` + 3 cycles, behind a sequencer
result as well. ``wake_bound`` hits both on its youngest load. It fills the
load queue with loads of one page and holds the page's TLB refill until all
of them have parked on it. In its second round the oldest is an LR, which
after its reissue goes to the sequencer, and whose result takes the slot
once more.

4. Outcomes and rules without a point
=====================================

The outcomes and meeting rules below are allowed but cannot be shown by
any run, so they have no cover point.

* LB unfenced, x=1 y=1. Each load would have to read a store that its own
  hart makes later in program order. Stores drain only after they commit,
  and a store commits after every older load has committed its value, so
  the design never produces this outcome.
* 2+2W unfenced, final x=1 y=1. The two harts' stores would have to reach
  memory in an order that forms a cycle. Stores drain in program order, one
  at a time, so the design never produces it.
* Meeting rule "core issue into a slot taken by the block" (interface
  specification, section 10). The core may not issue while issue allowed
  is low, and the checker fails the test when it does, so no passing run
  shows it.
* Meeting rule "line loss on a line with a pending locked read". The memory
  side holds the line and never presents the loss, so nothing reaches the
  block's ports. The memory model's hold is checked by ``hold_agent``.
