.. ===========================================================================
.. verification.rst : top-level testbench, tests and cover points
.. ===========================================================================

=================================
Eindhoven-FE verification plan
=================================

1. Testbench
============

The top-level testbench (``efe_tb``) drives ``efe_top`` of one build from a
behavioral core on the rename, redirect, flush and commit ports, a memory
side on the fetch, cancel and prefetch ports, and a driver on the register
port. Inputs are driven and outputs sampled at the falling clock edge. The
simulator starts the front end from a random state, and the reset input
falls and rises between clock edges. Every expected value comes from the
instruction-set model and the reference decoder of ``dv/ref``, which were
written from the ISA manual and the interface specification, never from the
RTL. The table lists the parts.

=================== ======================= ===============================================
Part                File                    Job
=================== ======================= ===============================================
Top                 ``dv/tb/efe_tb.sv``     clock, reset, cycle step, test selection
Behavioral core     ``efe_core.svh``        takes groups, runs the model on the correct
                                            path, resolves, redirects, commits, flushes
Memory side         ``efe_memory.svh``      hits and misses, in-order answers, epochs,
                                            cancel, faults, prefetch hints
Reference           ``efe_reference.svh``   instruction bytes as fetch sees them, expected
                                            micro-op, control-transfer kinds and targets
Programs            ``efe_program.svh``     images, reference traces, loops built in memory
Register driver     ``efe_csr_driver.svh``  register writes and reads
Tests               ``efe_tb_tests.svh``    test sequences and target measurements
=================== ======================= ===============================================

1.1 Behavioral core
-------------------

The core takes the presented group whenever it is ready, which it is not in a
random share of cycles or when its window of 256 micro-ops is full. It keeps
every delivered micro-op until it commits or is killed. While the delivered
stream is on the correct path, each micro-op is matched to the next step of
the instruction-set model. The model runs only along the correct path and
keeps its steps, so a refetch or a flush replays them without running the
model again.

Each control transfer resolves after 1 to 12 cycles, and a random share
after up to 80 more. A correct-path transfer resolves to the model's
outcome. A wrong-path transfer resolves to its prediction or, in a random
share, to the other direction or to another target (code, an address outside
memory, or a non-canonical address). In every cycle the oldest transfer
whose outcome differs from the path that the front end follows is redirected,
as Eindhoven-BRU does. An early recovery flips the direction (or replaces the
target) of an unresolved conditional or indirect transfer before it resolves,
and its resolution then sends the second redirect when the flip was wrong.
A refetch names a delivered micro-op that is no control transfer, with
inclusive set.

Commits come in order at a random rate of up to 8 per cycle and stop at an
unresolved transfer. A trap, a fetch fault or an interrupt at the head of the
window is flushed to its handler with the model's new privilege mode. MRET,
SRET, FENCE.I, SFENCE.VMA and a write of satp commit and then flush to the
next instruction, the last three with invalidate. A quiet flush to the next
instruction, with invalidate in a random share, can come at any commit
point. A redirect is sent beside a random share of flushes and must be
ignored.

1.2 Memory side
---------------

The memory side takes a request when its ready input is high, which it is not
in 10 % of cycles. A request hits in 75 % of cases and is answered in its own
cycle, and misses otherwise with 2 to 30 cycles of latency. Answers keep
request order. The bytes and faults come from the model's memory and its
translation under the request's privilege mode, and a request with the
non-canonical flag gets a page fault. A cancel drops every unanswered request
of another epoch, either before or after the answer of its own cycle.

2. Checks
=========

Every test runs the checks in the table. A check that fails calls the test
failed, the test runs on, and it ends 20 cycles after its 200th failure.

============================== ===================================================================
Check                          Rule
============================== ===================================================================
Group shape                    valid slots from slot 0 without a gap
Held group                     unchanged while rename is not ready and nothing was killed
Kill                           in the cycle after a redirect or flush, slot 0 is empty or holds
                               the restart PC
Predicted path                 each taken micro-op's PC is the next PC that the previous one's
                               prediction implies (taken target, else PC + 2 or 4), or the
                               restart PC after a redirect or flush, so nothing is lost,
                               repeated or delivered from a killed path
Fetch fault                    nothing is delivered after a fetch-fault micro-op until the next
                               redirect or flush
FTQ order                      a micro-op's FTQ pointer is that of the previous surviving one or
                               younger
Fields                         the whole ``uop_t`` equals the reference decoder's for the bytes
                               at the PC under the current privilege mode, exception and
                               exception value included; a fetch-fault micro-op is zero except
                               ``compressed`` and ``offset``
Branch record                  ``branch`` set exactly for control transfers; record PC, kind,
                               compressed and history pointer; taken for JAL jumps and calls
                               and for returns; fall-through target when not taken; the real
                               target of a taken direct transfer; no odd predicted target;
                               underflow only on returns
Correct path                   PC and bits of every correct-path micro-op equal the model's
Commit                         committed steps are consecutive, and their PCs and bits equal the
                               reference simulator's commit trace; the program ends with exit
                               status 0 and the whole trace committed
Fetch request                  window aligned, non-canonical flag right, legal privilege
Prefetch                       line aligned
Reset                          no group, request, cancel or prefetch and register port not
                               ready in reset and for two edges after it; ``CONTROL`` reads
                               0x3F after reset
Register port                  ready in every cycle after reset, read data in the next cycle
Watchdog                       a commit at least every 5,000 cycles
============================== ===================================================================

3. Tests
========

The tests are named lines in ``dv/tests/regression.list``, which make test
runs on both builds. The table lists them.

======================== =========================================================================
Test                     Stimulus
======================== =========================================================================
``random``               a random program of the reference generator (16- and 32-bit
                         instructions, every kind of control transfer), default rates
``program``              a compiled program (recursion, jump table, pointer chasing, loop nest
                         across windows, privilege modes, Sv39 translation, code rewritten
                         before FENCE.I), default rates
``storm``                as random, with early recoveries, refetches, quiet flushes and
                         invalidates several times as often and more misses
``reset``                as random, with resets of 1 to 5 cycles in mid-traffic; after each
                         the core flushes to the next instruction to commit
``interrupt``            a built loop with a call, a data-dependent branch and mixed lengths,
                         with interrupts taken before random correct-path instructions and
                         returned from by MRET
``noncanonical``         a built loop that jumps to 0x1234_0000_0000_0100 and to the top of
                         the canonical range, where a 32-bit instruction straddles into the
                         non-canonical half
``remap``                a supervisor-mode loop on a page that the memory side maps to one of
                         two physical pages with different code at every SFENCE.VMA, reached
                         by ECALL and a machine-mode handler
``measure``              the target measurements of section 4 on built loops
``accuracy``             loops of trip count 4 and 16 inside an outer loop, and a recursion
                         32 calls deep, after training; the loop exits and the returns must
                         be predicted (at most 0.02 mispredicts per run)
``indirect_call``        indirect calls with one callee each, in built loops (section 3.1)
``fault_stop``           a fetch fault predicted into cached code (section 3.2)
``straddle_latency``     flushes with invalidate, 40 cycles apart, into three windows whose last
                         half-word starts a 32-bit instruction, at the next-to-last, the middle
                         and the first half-word (offsets 14, 7 and 0 in the large build, 6, 3
                         and 0 in the small), the same flushes into windows without that
                         instruction, and flushes to a straddling first instruction, four
                         rounds; the first micro-op must be at the output in cycle 7, and in
                         cycle 8 for the straddling first instruction
``straddle_handout``     a block whose predicted taken slot lies inside a 32-bit instruction that
                         straddled in from the block before (below); it must deliver nothing and
                         be followed by a front-end redirect to its first instruction and the
                         correct stream
``cache_disable``        straight code with 30 % compressed instructions over twice the windows
                         that the micro-op cache holds, default rates, with ``UOP_CACHE_ENABLE``
                         cleared for 20 to 60 cycles after every 20 to 200 and every other
                         ``CONTROL`` field at its reset value; ``UOP_CACHE_FILLS`` and
                         ``UOP_CACHE_HITS`` must not grow while the enable is clear, and lines
                         must be filled while it is set
``stream_straddle``      straight code of ``c.addi`` and 32-bit ``addi`` at equal chance, one
                         window per micro-op cache set, closed by a jump back, with a fifth or
                         more of the windows ending in a straddling instruction; after 14,000
                         cycles on the stream path alone, the micro-ops taken over 2,000
                         cycles must reach the rate of ceil(n/W) lines per window of n
                         instructions at one line per cycle
``next_block_retarget``  a two-block loop whose first block ends in an indirect jump, trained
                         for 6,000 cycles, then flushed into an entry that changes the jump's
                         target; before and after the change, both taken branches must cost no
                         prediction cycle (at most 0.02 cycles lost per taken branch)
``whole_commit_flush``   four rounds of straight code into a window that starts with an
                         always-taken BEQ the predictor does not know; the core commits up to
                         the BEQ in one cycle and flushes to its target 1 to 3 cycles later,
                         before the BEQ's FTQ entry trains, with no commit in the flush cycle;
                         the BEQ's next branch record must be predicted taken to its target
``late_end``             with the micro-op cache off, four flushes into each of two trained
                         loops while the memory side refuses requests in cycles 1 to 6 after
                         the flush, so that the first block's end reaches fetch after its
                         handover; after a loop that jumps back at offset 1 no request may read
                         the next window, and after a loop whose first window ends in a taken
                         ``c.j`` to the next window the first three requests must read the
                         loop's window, the next window as the extra read, and the target's
                         own window
======================== =========================================================================

The ``straddle_handout`` test builds its case from two code regions 2^25
bytes apart (0x1_0000 and 0x201_0000), which share every predictor row and
tag. The training region chains jumps through eight windows of one
micro-op cache set, the first of them at the alias of the run region's
third window, so that the block target buffer predicts a taken jump at
offset 0 there and the set's lines are evicted. The run region's second
window ends in a 32-bit ``addi`` that straddles into the third. Five runs
enter it at mid-window, each after a training pass. The first run takes
both blocks down the build path. The later ones find the second window in
the micro-op cache and miss on the third, so the block reaches the fetch
unit with its start past its last admitted offset. The test counts such
blocks at the fetch unit's block input (``u_fetch``) and fails when there
is none, and each run must raise a front-end redirect
(``FRONTEND_REDIRECTS``). The next-block predictor is off, because its
one-block-per-cycle loop leaves the lookup no idle cycle in which the
training region's lines could be written.

In ``cache_disable`` each ``CONTROL`` write is followed in the next cycles
by reads of the two counters. Under the counting rule of *Eindhoven-FE
interface* section 9, the fill count read two cycles after a write holds
every line written up to the write's cycle, so the reads after the disable
and after the enable bound the disabled cycles exactly for fills, and to
within one cycle at each end for hits.

The compiled programs include one that rewrites three of its instructions
before each FENCE.I (``self_modify``). The model runs stores when their
micro-op is delivered, so memory can hold new bytes before the front end is
flushed. A window that was answered with other bytes since the last
invalidate, or whose bytes changed since its answer, may still be delivered
with old bytes until the flush. A field mismatch in such a window is counted
as a cover point instead of a failure. A redirect or flush back past a store
into code replays model steps whose bytes memory no longer holds, so a
correct-path micro-op in such a window is matched to its step by PC alone.

A failure whose message matches a pattern of ``dv/tests/known_failures.list``
belongs to an open case of the README's known issues. A line whose every
failure matches is reported as a known failure and does not fail make test,
and any other failure, a failure count above the 200 printed, or a missing
result line fails it.

Long runs of every random program under three seeds, with their storm and
reset variants, storms over the compiled programs, and more seeds of the
interrupt, ``stream_straddle``, ``next_block_retarget``, ``whole_commit_flush``
and ``late_end`` tests are in ``dv/tests/regress.list`` and run with make
regress.

3.1 Indirect calls
------------------

The ``indirect_call`` test runs five loops in turn, each with one call and
one callee, with rename always ready, every fetch answered in its request
cycle and wrong-path transfers resolved as predicted. The table lists the
calls.

=========================== ============= =========================
Call                        Immediate     Indirect-target table
=========================== ============= =========================
``jalr ra``                 0             enabled
``jalr ra``                 16            disabled
``c.jalr``                  (none)        enabled
``c.jalr``                  (none)        disabled
``jalr t0``                 -27           enabled
=========================== ============= =========================

The first record of each call, which the prediction has not seen, must be
predicted not taken with the fall-through as its target, and the next
micro-op delivered before the core redirects must be the fall-through.
Each loop then runs 1,000
cycles (6,000 for the first, which outlasts the clear walk) and is measured
for 1,500 more. At least 95 % of the call's correct-path records must
predict the callee, and at most 5 % may be redirected by the core. Between
the fourth and fifth loop, straight-line code from 0x20000 to 0x21000 is
flushed to at 0x200F0 and reaches ``jalr ra, -27(s6)`` at 0x20100, whose
first record is checked in the same way.

3.2 Fetch fault predicted into cached code
------------------------------------------

The ``fault_stop`` test declares memory from 0 to 0x10_0000 only and runs a
loop of a jump from 0x10000 to 0x10800 and 64 additions that jump back, for
9,000 cycles, so that its blocks are trained and held in the micro-op
cache. Each of eight rounds then flushes in machine mode to 0x201_0000,
which the memory side faults with an access fault. That start differs from
0x10000 in bit 25 only, which no predictor tag holds, so its block is
predicted to continue at 0x10800. The core holds the fault's trap for 40
cycles, during which nothing may be delivered after the fault micro-op,
and then flushes to the trap handler, which is the loop. The loop runs 500
cycles before the next round.

4. Target measurements
======================

The ``measure`` test builds its loops in the model's memory and runs them with
rename always ready, commits at full rate (so training runs), every fetch
answered in its request cycle and no random redirect. It prints each figure
as ``figure: NAME: VALUE (target TARGET)`` and fails when a target is missed.
The table lists how each is measured.

=================================================== =========================================
Figure                                              Measurement
=================================================== =========================================
Cycles lost per taken branch, next-block predictor  one-block loop of three instructions,
                                                    after 6,000 cycles of training, 1,000
                                                    cycles counted
Cycles lost per override                            same loop with ``NEXT_BLOCK_ENABLE`` off
Redirect to first micro-op, micro-op cache hit      refetch of the loop's first instruction,
                                                    eight samples, cycles from the redirect to
                                                    the first valid slot
Redirect to first micro-op, micro-op cache miss     same with ``UOP_CACHE_ENABLE`` off
Same, first instruction straddling                  loop whose first instruction starts in
                                                    the last half-word of a window
Stream path lines per cycle                         four full-line blocks joined by taken
                                                    jumps
Output micro-ops per cycle                          same loop
Build path windows and micro-ops per cycle          64 windows of 32-bit instructions with
                                                    the micro-op cache off
=================================================== =========================================

The clock target is met or missed in synthesis, not here. The table gives
the figures measured by make test (lines ``measure 141`` and ``measure 241``,
and ``straddle_latency 193`` and ``straddle_latency 293`` for the straddling
last instruction).

=============================================== ========== ========== ==========
Figure                                          Target     Large      Small
=============================================== ========== ========== ==========
Cycles lost per taken branch, next-block        0          0.00       0.00
Cycles lost per override                        2          2.00       2.00
Redirect to first micro-op, cache hit           4 cycles   4          4
Redirect to first micro-op, cache miss          7 cycles   7          7
Same, first instruction straddling              8 cycles   8          8
Same, last instruction straddling               7 cycles   7          7
Stream path lines per cycle                     1          1.00       1.00
Output micro-ops per cycle                      W          8.00       4.00
Build path windows per cycle                    1          1.00       1.00
Build path micro-ops decoded per cycle          W          8.00       4.00
=============================================== ========== ========== ==========

The accuracy lines (``accuracy 181`` and ``accuracy 281``) measured no
mispredict per run for the loop exits of trip count 4 and 16 and for the
returns at call depth 32, on both builds.

The ``stream_straddle`` lines (``stream_straddle 196`` and
``stream_straddle 296``) give the stream path's micro-ops per cycle on code
whose windows often end in a straddling instruction. The test allows for the
loop's position at the ends of the interval and one line more. The table
gives the last make test.

========================================= ============= =============
Figure                                    Large         Small
========================================= ============= =============
Windows, straddling windows               64, 27        32, 13
Expected micro-ops per cycle              5.406         2.982
Measured micro-ops per cycle              5.406         2.982
With one more line per straddling window  4.465         2.429
========================================= ============= =============

The last make test ran 55 lines and the last make regress 150 lines, and
every line passed.

5. Cover points
===============

Each run prints its cover counts as ``cover:`` lines. The table lists them.

=============================== ===========================================================
Cover point                     Counted
=============================== ===========================================================
Wrong-path micro-ops            delivered after a divergence and killed
Mispredicts                     redirects at resolution
Early recoveries                redirects before resolution
Second redirects                resolutions that undo an early recovery
Refetches                       inclusive redirects
Trap and interrupt flushes      flushes to a handler
Flushes after commit            MRET, SRET, FENCE.I, SFENCE.VMA, satp
Quiet flushes, invalidates      flushes to the next instruction, with invalidate
Redirects beside a flush        meeting rule of flush and core redirect
Resets                          resets in mid-traffic
Remaps                          SFENCE.VMA that moved the remapped page
Rewritten windows               field mismatches in windows rewritten before an invalidate
Fetch faults, illegal           micro-ops with an exception
Compressed, straddling          16-bit micro-ops, 32-bit micro-ops in a window's last half-word
Underflows                      returns predicted with the return stack empty
Kinds                           conditional, jump, indirect, call, return
Memory side                     requests, answers, faults, cancels, cancelled requests,
                                prefetch hints
=============================== ===========================================================

6. Limits
=========

Fields of a micro-op from a rewritten window are not compared until the next
invalidate (section 3). The directed accuracy test of an indirect target that
follows the last branch directions is not written. A predicted return target
is not checked against a return-stack model.

No check compares the FTQ's training records with a model of the commits,
redirects and flushes. ``whole_commit_flush`` covers only the flush after a
whole commit. The predict checker's next-block model starts from the
training writes, so how the training unit forms those writes is checked
only through the measured rates. At the top level at most one block at a
time waits for its late end, so an end that names an older block than the
last one taken never reaches fetch.

7. Mutants
==========

``dv/mutants/mutants.csv`` holds the block's deliberate test bugs, one-line
faults drawn across the units, each with the regression line that must
catch it. make mutants applies each row to a copy of the tree and runs its
line there on the simulator, after checking that every line used passes on
the unchanged tree. A row is killed when its line fails by a testbench
check, an assertion or the cycle watchdog. A build error or a time-out is
no kill. The target fails on a survivor, a row without a test, an
unproved row, a missing reason for a waiver or more than two waivers, and
when fewer than 30 rows remain after the rows that do not build or whose
line is gone.

No row's fault has been rewritten or redrawn. Row 24's line was rewritten
when the branch check learned to tell a JAL call from a JALR call, so row
31 was drawn after it, and row 32 puts row 24's fault back on the line that
now does its job. Four rows once survived every line of the regression on
the large build and the random, accuracy, measure and storm lines on the
small build. The table lists how each is handled now.

==== =========================================== =========================================
Row  Fault                                       Caught by
==== =========================================== =========================================
8    fetch takes a late block end for the wrong  ``late_end``, and the fetch checker's
     block                                       rules for the window owed after a block
12   a flush forgets that the last commit took   ``whole_commit_flush``
     its FTQ entry whole
15   a branch added to a learning record by a    waived (below)
     core redirect is always compressed
18   the next-block training compare is          ``next_block_retarget``, and the predict
     inverted                                    checker's model of the next-block table
==== =========================================== =========================================

Row 15 is waived. Its line runs only when a core redirect names a control
transfer that the branch check never reported for its FTQ entry. The core
names only delivered micro-ops, and the branch check reports every
delivered transfer, up to two per block, no later than the cycle of the
redirect, so the line cannot run under the port rules. The FTQ checker
asserts in every test that a named transfer is already learned with the
redirect's kind and length. The line is not equal to the design at the
FTQ's own ports, so the equivalence checker cannot prove it, and a
top-level proof of its reachability was not attempted.

8. Unit testbenches
===================

The decoder and the direction predictor have testbenches of their own, each
driving one unit through its ports. make unit builds and runs both on the
large, small and formal builds with the simulator of the tool flow (or with
Verilator when ``UNIT_SIMULATOR=verilator`` is given), and make test calls
it. A run passes when the simulation ends without an error and its
testbench prints ``PASS``. The target prints one line with the runs passed
and failed, and fails unless every failed run is explained by an entry of
``dv/unit/known_failures.list``. Such an entry only covers a run whose
testbench printed ``PASS`` and whose every error line matches its pattern,
so a mismatch against the reference or the model is never counted as
known. The table lists the files.

=============================================== ===========================================
File                                            Contents
=============================================== ===========================================
``dv/unit/decode/efe_decode_unit_tb.sv``        decoder testbench
``dv/unit/direction/efe_direction_model.sv``    cycle model of the direction predictor
``dv/unit/direction/efe_direction_unit_tb.sv``  direction predictor testbench
``dv/unit/unit.mk``                             make unit
``dv/unit/known_failures.list``                 failures of open cases
=============================================== ===========================================

8.1 Decoder
-----------

``efe_decode`` receives aligned chunks of 1 to W instructions at random
offsets in random windows. The words are every 16-bit encoding whose low
bits are not 11 (49,152), 24 hand-written 32-bit encodings, and 120,000
random 32-bit encodings from the seed. Of the random ones 30 % are uniform,
and the others carry a valid major opcode with likely function fields and
registers x0, x1 and x5 more often than the rest. The hold input is high in
20 % of cycles, 10 % of cycles present no chunk, 1 % of chunks end with a
fetch fault, and 0.5 % of cycles kill decode. Like the fetch unit, the
testbench keeps a held chunk unchanged and presents none in a kill cycle.

Every micro-op taken from the output is compared field by field with the
reference decoder's for the same bits and offset, illegal ones included.
The chunk's pointer, slot mask, last flag, end address and fault pass
through unchanged, a held output stays unchanged, no output follows a kill,
and every chunk leaves once. A fetch-fault micro-op must be zero except for
its offset and compressed flag. The words of killed chunks are sent again,
so each encoding is compared once. The 47 hand-written encodings (reserved
and HINT compressed encodings, link registers, FENCE fields, SYSTEM
encodings, CSR immediates, shifts, atomics and rounding modes) are also
compared with micro-ops written from section 4 of the interface
specification, and a difference is reported for each decoder apart. The
bound checker ``efe_decode_checker`` runs in every run.

8.2 Direction predictor
-----------------------

``efe_direction_model.sv`` models the unit cycle by cycle from section 3 of
the prediction document: index and tag hashes, provider and alternate
choice, direction and confidence, the four training rules with the 8-bit
failure counter, rows forwarded from a write in the read cycle, and the
timing of section 3.5. The folds are inputs of the unit and are driven
directly. In every cycle after the first lookup has reached P2, both slots'
direction and confidence and every field of the metadata are compared with
the model. Training always carries the model's metadata, never the unit's.
The bound checker ``efe_direction_checker`` runs in every run. The table
lists the tests, which run in this order after a reset and clear walk each.

============== ============================================================================
Test           Stimulus and check
============== ============================================================================
Allocation     one branch with alternating outcomes, so each training mispredicts. The
               provider must move one table longer at each training, up to the longest,
               and each new entry must hold counters 4 or 3 by its outcome. Then the
               tagged enable of the cycle in which the lookup leaves P1, not of its P0
               cycle, must decide whether a table provides.
Useful         block A gets a table 0 entry that is right where the bimodal table is
               wrong, so its useful bit is set. Block B hits the same table 0 row with
               another tag and mispredicts. A must keep its entry and B must go to table
               1 (or fail, with one table). After 255 more failed allocations A's bit is
               still set, and the 256th clears it.
Forward        a lookup whose bimodal row is written in its read cycle must see the
               written counters.
Loop           a branch taken trips - 1 times and then not taken, trips from 2 to 16,
               with the folds computed from its own outcomes and each block trained 16
               blocks after its prediction. No mispredict is allowed in the last 5 of
               40 runs. In the formal build (one table of four rows)
               loops of 2 to 4 trips are compared with the model only.
Random         40,000 cycles: 24 block contexts sharing some PCs and folds, advance in
               75 % of cycles with random lookups ignored while it is low, training of
               each P2 result after 0 to 20 cycles with outcomes from each context's
               bias, 15 % of cycles trained with random metadata, the tagged enable
               toggled, and one reset in mid-traffic. During the clear walk that
               follows, lookups prefer a context whose row the walk writes in that
               cycle, so that its read is forwarded.
============== ============================================================================

8.3 Results
-----------

The table gives the results of make unit with seed 1 on the simulator of
the tool flow. The whole target took 11 s on 2 jobs. Seeds 2 to 6
(``UNIT_SEED``) pass as well, and so do the large and small runs on
Verilator (``UNIT_SIMULATOR=verilator``, seed 1), whose compiles take
several minutes and are therefore not part of make test.

============== ======================================================== ===============
Run            Compared                                                 Result
============== ======================================================== ===============
decode large   169,176 encodings, 0 mismatched, 0 hand-written          pass
               differences
decode small   169,176 encodings, 0 mismatched, 0 hand-written          pass
               differences
decode formal  169,176 encodings, 0 mismatched, 0 hand-written          pass
               differences
direction      60,590 results, 0 mismatched, 28 directed checks passed, pass
large          loops learned
direction      58,540 results, 0 mismatched, 28 directed checks passed, pass
small          loops learned
direction      41,383 results, 0 mismatched, 19 directed checks passed  pass
formal
============== ======================================================== ===============

8.4 Limits
----------

The decoder's kill is checked only for an empty output, not for
front-end kills that could keep older chunks. The compressed flag of a
fetch-fault micro-op is not checked. A useful-bit clear at a counter wrap
that meets a useful-bit write of the same training occurred once, in the
small run with seed 1. The folds of the global history are not checked here, because
the unit takes them as inputs.
