.. ===========================================================================
.. microarchitecture.rst : units, pipelines and delivery of the front end
.. ===========================================================================

==========================================
Eindhoven-FE microarchitecture (datasheet)
==========================================

1. Design
=========

The front end predicts one fetch block per cycle and keeps the predicted
blocks in the fetch target queue (FTQ, ``efe_ftq``) until they are trained.
Every block is first looked up in the micro-op cache (``efe_uop_cache``). A
block whose start hits is delivered from the cache lines (stream path). A
block that misses is handed to the fetch unit, which reads its window from
the memory side, finds and aligns the instructions and has them decoded
(build path). The decoded micro-ops of the build path also fill the cache.
Both paths feed the micro-op queue (``efe_uop_queue``), which checks every
block against its prediction, writes the blocks strictly in FTQ order and
presents up to W micro-ops per cycle to rename from flops.

This document describes the delivery units (FTQ, micro-op cache, micro-op
queue) and the top level ``efe_top``, and how all units meet. The prediction
units are described in *Eindhoven-FE branch prediction* and the fetch and
decode units in *Eindhoven-FE build path (datasheet)*. Ports, timing and
rules seen at the top level are in *Eindhoven-FE interface*.

2. Units
========

The top level holds the reset synchronizer and eleven units. The table lists
them.

================= ========================== ======================================================
Instance          Module                     Job
================= ========================== ======================================================
``u_reset_sync``  ``efe_reset_sync``         releases the asynchronous reset after two edges
``u_csr``         ``efe_csr``                register port, configuration, statistics counters
``u_predict``     ``efe_predict``            P0 to P2, holds ``efe_btb``, ``efe_direction``,
                                             ``efe_target``
``u_train``       ``efe_train``              commit-time training and the clear walk
``u_ftq``         ``efe_ftq``                blocks from P2 to training, restart, kill, handouts
``u_fetch``       ``efe_fetch``              window requests, fetch buffer, F2 and F3
``u_decode``      ``efe_decode``             F4 decode into micro-ops
``u_uop_cache``   ``efe_uop_cache``          tags, data, lookup sequencer, fill buffer
``u_uop_queue``   ``efe_uop_queue``          branch check, in-order merge, queue, output flops
================= ========================== ======================================================

Every unit runs from the synchronized reset. Every output of ``efe_top``
comes from a flop: the rename group from the queue's output flops, the
request, cancel and prefetch from flops in ``efe_fetch``, the register read
data from ``efe_csr`` and the register ready from a copy of the reset
synchronizer's last stage. The top level gathers one ``statistics_t`` per cycle
from the event outputs of the units. The table gives the source of each
field.

======================== ====================================================
Field                    Source
======================== ====================================================
``block_predicted``      ``efe_predict``, a block written in P2
``prediction_override``  ``efe_predict``, a P2 override
``frontend_redirect``    ``efe_uop_queue``, a kill of source front end
``core_redirect``        redirect port valid and flush port not valid
``flush``                flush port valid
``uop_cache_lookup``     ``efe_uop_cache``, first tag compare of a lookup
``uop_cache_hit``        ``efe_uop_cache``, that compare hit
``uop_cache_fill``       ``efe_uop_cache``, a line written
``fill_dropped``         ``efe_uop_cache``, a line made while the buffer is full
``path_switch``          ``efe_uop_cache``, a block on another path than the one before
``stream_uops``          ``efe_uop_queue``, micro-ops written from the stream path
``build_uops``           ``efe_uop_queue``, micro-ops written from the build path
``queue_empty``          ``efe_uop_queue``, queue and output group empty
``rename_stall``         ``efe_uop_queue``, a valid group with rename not ready
``ftq_full``             ``efe_ftq``, every entry live
======================== ====================================================

3. Pipelines
============

3.1 Prediction
--------------

P0 chooses the next start PC and addresses the tables, P1 reads them and P2
forms the block and writes it into the FTQ. An FTQ restart is taken by P0 in
its own cycle. Overrides stay inside ``efe_predict``. See *Eindhoven-FE
branch prediction*.

3.2 Lookup
----------

The micro-op cache looks up one PC per cycle in three stages. The table
lists them.

===== ===========================================================================
Stage Work
===== ===========================================================================
L0    address chosen (restart PC, end of the line just hit, next block's start),
      tag RAM read of its set
L1    tags of every way compared with start PC, privilege mode and valid bit;
      a hit reads the data RAM row of the hit way, a miss hands the block to
      fetch; the next L0 address comes from this compare
L2    data RAM output (about 220 ps after the clock), line flopped into the
      stream output buffer
===== ===========================================================================

The check and queue write follow in the next cycle, and the micro-op is at
the output one cycle later.

3.3 Build path
--------------

F1 sends the window request from a flop, F2 registers the answer and finds
instruction starts, F3 aligns up to W instructions, F4 decodes, and F5 is the
check and queue write in ``efe_uop_queue``. See *Eindhoven-FE build path
(datasheet)*.

3.4 Redirect timing
-------------------

Cycle 0 is the cycle in which a flush, a core redirect or a front-end
redirect reaches the FTQ. The table follows the first block.

===== ============================================ ==============================================
Cycle Cache hit                                    Cache miss, answer in the request's cycle
===== ============================================ ==============================================
0     restart built, P0 at the restart PC, L0      same
1     L1 hit, data read issued                     L1 miss, block handed to fetch
2     L2 data flopped, P2 writes the block         F1 request, P2 writes the block
3     check and write into the output flops        F2
4     micro-op at the output                       F3
5                                                  F4
6                                                  F5 check and write
7                                                  micro-op at the output
===== ============================================ ==============================================

A straddling first instruction adds the read of the second window. The
measure line of ``make test`` (large build, seed 141) gave 4 cycles on a hit,
7 on a miss and 8 on a miss with a straddling first instruction, which are
the targets.

The missed block reaches fetch in cycle 1, before P2 has predicted it, with
``end_pending`` set. When P2 writes the block in cycle 2, the FTQ sends its
last admitted offset and taken flag to fetch from a flop in cycle 3
(``ftq_fetch_end``), in time for F2.

4. Fetch target queue
=====================

4.1 Entries
-----------

Each of the ``FTQ_ENTRIES`` entries holds one block from its P2 write until
training takes it. The table lists the fields.

=================== ============================= ===============================================
Field               Storage                       Contents
=================== ============================= ===============================================
block               flops (``ftq_block_t``)       predicted start, delivery start, branch slots,
                                                  taken flag and slot, target, predicted next,
                                                  return-stack underflow
state               flops (``predict_state_t``)   history pointer, folded histories, path
                                                  history, return-stack pointer, top and depth
                                                  before the block
meta                ``efe_ram_1r1w``              training metadata of the predictors
learn               flops (``ftq_learn_t``)       actual control transfers, mispredict,
                                                  truncation, next PC, block complete, offset of
                                                  its last micro-op
=================== ============================= ===============================================

The block and state fields stay in flops because a core redirect reads them
in its own cycle to build the restart, which a macro's registered read would
delay by a cycle. The metadata is read only at the training head, so it sits
in a RAM that is read one cycle ahead of the training handout.

The delivery start is the predicted start until a path moves it: the stream
path onto the end of the predecessor's last line, or the fetch unit two bytes
on after a straddle (reported by ``fetch_ftq_straddle_valid_o``). An
inclusive redirect that names the instruction at the delivery start drops
the entry. Training keeps the predicted start.

4.2 Pointers
------------

Four pointers with a wrap bit walk the entries. Positions are compared by
their distance from the training pointer, so a full queue still tells its
oldest entry from its tail. The table lists them.

========== ===========================================================================
Pointer    Meaning
========== ===========================================================================
tail       next entry that P2 writes; the FTQ is full when it is ``FTQ_ENTRIES``
           ahead of the training pointer, which holds P2
delivery   next block offered to the lookup sequencer
free       every entry older than it is wholly committed
training   oldest entry not yet trained, handed to ``efe_train`` one per cycle
========== ===========================================================================

4.3 Restart
-----------

The FTQ builds one ``restart_t`` per cycle from the flush port, the redirect
port and the queue's front-end redirect, in that priority. The table gives
the restart of each source.

=============== ==================== ============================= ===============================
Source          Restart PC           State                         New tail
=============== ==================== ============================= ===============================
Flush           flush PC             oldest killed entry, or the   entry after the youngest entry
                                     current state when no entry   with a committed micro-op
                                     is killed (``restore`` = 0)
Core redirect   redirect PC          named entry, its slots, the   entry after the named one, or
                                     named instruction's kind,     the named one when an
                                     outcome and length            inclusive redirect names its
                                                                   first instruction
Front end       PC from the check    cut entry, its slots, the     entry after the cut one
                                     cut instruction's outcome
=============== ==================== ============================= ===============================

In the same cycle the FTQ sets the tail and delivery pointers to the new
tail, advances its epoch, sends the kill (``kill_t``) to fetch, decode, the
cache and the queue, and gives the cache the restart PC with the new tail's
pointer, so that L0 looks it up in cycle 0. ``keep_pointer`` names the
youngest surviving entry, and ``keep_none`` set means that entry dies too.
A flush also sets the privilege mode that fetch and the cache run under,
which is machine mode after reset.

The FTQ keeps the 64-bit PC of the last restart. The queue gives every
delivered micro-op whose internal PC equals that restart's flagged PC the
restart's upper bits, and does the same for a fault value. Every other PC is
rebuilt from its flag, which is exact for a step across the top of the
virtual range.

4.4 Commit and training
-----------------------

A commit names the youngest committed micro-op. Every entry older than its
entry is freed, and its entry too when the block is complete and the offset
is that of its last micro-op. An inclusive redirect leaves its entry's last
micro-op unknown, and such an entry is freed by the first commit of a
younger one. A flush truncates an entry that is partly committed after its
last committed micro-op and keeps it for training.

The training handout presents the entry at the training pointer while it is
older than the free pointer, and the pointer advances in each cycle in which
``efe_train`` takes it. Each entry records the PC that followed it: the
predicted next, replaced by the PC of a front-end redirect, core redirect or
flush that cut it.

4.5 What the check and redirects learn
--------------------------------------

The queue reports each written chunk to the FTQ one cycle after writing it:
the control transfers found, whether the block ended there and at which
offset, a mispredict (a redirect, or a predicted slot on an instruction of
another kind or inside an instruction), truncation, and the next PC. The
FTQ appends the transfers to the entry's two actual slots. A core redirect
then drops the slots after the named instruction, records the named
instruction's outcome, marks the entry mispredicted and sets its next PC.
Both apply in one cycle in that order.

4.6 Prefetch
------------

A prefetch pointer walks from the delivery pointer to the tail and offers
the 64-byte line of each block whose line differs from the last hint taken.
``efe_fetch`` forwards the hint when prefetch is enabled. A restart clears
the last hint.

5. Micro-op cache
=================

5.1 Arrays
----------

The cache holds ``UOP_CACHE_SETS`` x ``UOP_CACHE_WAYS`` lines of
``UOP_CACHE_LINE_UOPS`` micro-ops, each stored in ``UOP_STORED_W`` (96)
bits. The set index is bits ``WINDOW_SHIFT`` and up of the line's start, so
the lines of one window share a set. The table lists the arrays.

=============== ============================ ============================================
Array           Storage                      Contents
=============== ============================ ============================================
Tags            one ``efe_ram_1r1w`` per way start PC with flag, end as half-words from
                (fakeregfile in the large    the window base (two past the window end at
                build)                       most), privilege mode, slot valid bits
Data            ``efe_ram_1rw``, one line    micro-ops of the line
                per row (three fakeram7
                256 x 256 in the large
                build)
Valid bits      flops                        one per line
Replacement     flops                        tree pseudo-LRU per set
=============== ============================ ============================================

5.2 Lookup and stream sequencing
--------------------------------

A line hits when its valid bit is set, its start equals the lookup PC, its
mode equals the current privilege mode, the cache is enabled and the PC is
not flagged. The line covers its block when its end lies past the block's
last admitted offset (the taken slot, else the window's last half-word). A
covered line ends the block's lookups and the next block is looked up in
the next cycle. An uncovered line is followed by a lookup of its own end PC.
A block that ends not taken is followed by a lookup at the end of its last
line, which is its actual end, so a straddling last instruction moves the
successor's start two bytes past the window end.

L1 compares the tags read in L0 once and latches the outcome while it
waits. It waits for room in the two-line stream output buffer before it
reads a hit's data, for ``fetch_ftq_ready_i`` before it hands a miss to
fetch, and, for a hit on the first PC after a restart, for the block's
prediction, which decides whether the line covers the block. The data read
of that hit is issued in its first cycle when the buffer has room, so the
first line is not delayed by the prediction. A miss on the first PC after a
restart is handed to fetch at once (section 3.4), and the sequencer takes
the block from the FTQ when P2 writes it.

5.3 Fill
--------

Every build chunk that the queue takes or drops (``queue_build_hold_i`` low)
makes one line: it starts at the PC of the chunk's first micro-op and ends
at the chunk's end address. The one exception is a chunk that ends before a
straddling last instruction held at F2, the only chunk before a block's last
that can be short. Its line waits in a join register, and the block's next
chunk, which holds just that instruction, adds its micro-op in the first
free slot and its end address. The two are written as one line. So n
instructions of a block in one window fill ceil(n/W) lines, and every line
before the block's last is full.

A chunk with a fetch fault gives the line of the micro-ops before the
faulting one, which ends at that instruction's PC. When the held instruction
faults, the waiting line is written alone. A waiting line is dropped at a
kill, an invalidate or a disable, and when the next chunk belongs to another
block. The next chunk taken in a kill cycle is still joined, and a short
chunk in that cycle is not kept. A line with no micro-op, a flagged start or
a disabled cache is not made. Lines enter a fill buffer of two, and a line
that finds the buffer full is dropped and counted.

The oldest buffered line reads the tags of its set in an L0 cycle that no
lookup uses, and L1 then chooses its way: a valid line with the same start
and mode, else an invalid way, else the pseudo-LRU way. The line is written
in a later cycle with no data read, no tag read of the same set, and no
latched hit in that set whose data is not yet read. The write sets the valid
bit and touches the pseudo-LRU bits, which a hit also touches when its data
is read.

5.4 Invalidation
----------------

A flush with invalidate clears every valid bit at the end of cycle 0 and
empties the fill buffer, the way choice and the pending write. The chunk
presented in cycle 0 makes no line. No line filled before the flush hits
after it, and such a fill counts neither as a fill nor as a dropped fill.

6. Path choice and handover
===========================

Every block passes the lookup in FTQ order, one block per cycle, and the L1
result decides its path.

* A hit sends the block, or the rest of it, to the stream path.
* A miss at PC p hands the block to fetch with start p. A miss on a later
  line of a block hands the rest of the block to fetch, after the lines that
  hit.
* A block whose predecessor went to fetch and ended not taken goes to fetch
  without a hit, because only the fetch unit knows whether the predecessor's
  last instruction straddled into it.

A probe in build mode is therefore the lookup of the next block's start, and
its hit hands the block back to the stream path when its start is exact (a
restart PC, a taken target, or the actual end of a stream block). The
queue takes blocks strictly in FTQ order, so a path writes its first
micro-op of a block only after the other path wrote the last micro-op of
the block before.

7. Unit boundaries
==================

The table lists the nets between the delivery units and the other units.

=================================== ======================= ==================================================
Net                                 Type                    Meaning
=================================== ======================= ==================================================
``predict_ftq_block``               ``block_prediction_t``  block of P2, written when the FTQ is not full
``ftq_predict_restart``             ``restart_t``           restart of cycle 0
``ftq_train_entry``                 ``train_entry_t``       freed entry at the training pointer
``ftq_kill``                        ``kill_t``              kill broadcast of cycle 0
``ftq_restart``                     ``restart_lookup_t``    restart PC and new tail for the lookup in L0
``ftq_cache_block``                 ``delivery_block_t``    block at the delivery pointer, offered in the
                                                            cycle P2 writes it
``cache_ftq_take``                  logic                   the sequencer took that block
``cache_ftq_start``                 ``start_record_t``      start moved onto the predecessor's actual end
``cache_ftq_handout``               ``block_handout_t``     missed block for fetch; the FTQ adds mode and epoch
``ftq_fetch_block``                 ``block_handout_t``     handout to ``efe_fetch``
``ftq_fetch_end``                   ``block_end_t``         end of a block handed over with ``end_pending``
``fetch_ftq_straddle_*``            valid, pointer          fetch moved a block's start two bytes on
``ftq_fetch_prefetch``              ``prefetch_t``          prefetch candidate
``decode_chunk``                    ``uop_chunk_t``         F4 output to the check and the fill buffer
``queue_build_hold``                logic                   holds F2 to F4
``cache_queue_chunk``               ``stream_chunk_t``      head of the stream output buffer
``queue_cache_ready``               logic                   the queue took or dropped that line
``queue_ftq_check_pointer``         ``ftq_pointer_t``       block under check (a flop)
``ftq_queue_entry``                 ``check_entry_t``       its prediction and saved state
``queue_ftq_redirect``              ``frontend_redirect_t`` front-end redirect, from a flop
``queue_ftq_learn``                 ``check_learn_t``       findings of the last written chunk, from a flop
=================================== ======================= ==================================================

8. Branch check and queue
=========================

8.1 Merge
---------

The queue keeps the pointer of the block it writes next. A chunk of that
block is written when the queue has room for W micro-ops and the FTQ entry
is written. The stream path goes first when both paths offer a chunk of the
block. A chunk of an older block (the rest of a block that the check cut) is
taken and dropped at once. ``queue_build_hold`` is high while the build
chunk waits, and while the queue lacks room when no build chunk is present.
The block pointer advances when a block's last chunk is written or the
check cuts it.

Both paths keep only the micro-ops at or before the block's last admitted
offset. A stream line is the block's last line when its end lies past that
offset. A build chunk is the block's last when it carries the last flag, or
when the block ends taken and a kept micro-op covers the taken slot.

8.2 Check
---------

The check runs on the micro-ops of the chunk being written, with the block's
prediction read from the FTQ. A fetch-fault micro-op and every micro-op whose
unit is not the branch unit count as no control transfer. The table gives
the rules, of which the first in program order applies.

============================================= ============ ====================================
Found                                         Block        Front-end redirect to
============================================= ============ ====================================
Direct jump or call (JAL) not at the          cut after it PC plus its offset
predicted taken slot
Return not at the predicted taken slot        cut after it return-stack top saved with the block
Predicted taken slot with no transfer of its  cut after    fall-through, or the target of the
kind starting there (another instruction, or  the covering covering direct jump or call (JAL),
one that covers the slot)                     instruction  or the return-stack top, by the
                                                           covering instruction
Taken direct transfer (conditional branch or  kept         PC plus its offset
JAL) at the taken slot whose predicted target
differs from PC plus offset
Predicted taken slot before the block's first none kept    the block's own first instruction
instruction, which a straddling predecessor
moved past it
Conditional branch not predicted              kept         none, taken as not taken
Indirect jump or JALR call not predicted      kept         none, taken as falling through
Predicted slot on an instruction of another   kept         none, recorded as a mispredict
kind, or inside one, off the path
============================================= ============ ====================================

The redirect leaves a flop in the cycle after the write and is taken by the
FTQ as a restart of source front end, which kills everything younger than
the cut block. Between the write and that restart the queue writes nothing.
A cut never falls on a fetch-fault micro-op. Once a chunk whose fetch-fault
micro-op is kept has been written, a stop bit keeps the queue from writing
either path and from raising a front-end redirect until the next core
redirect or flush, so the fault micro-op stays the last one delivered.
Chunks of younger blocks wait in their paths until that kill removes them.



8.3 Branch record
-----------------

Each control transfer leaves with the record of *Eindhoven-FE interface*
section 5, filled from the FTQ entry when it is written: the folded history,
path history, return-stack pointer and top saved with the block, and
``{ftq index, offset}`` as history pointer. The table gives the predicted
direction and target.

=============================================== ========= ==========================================
Micro-op                                        Taken     Target
=============================================== ========= ==========================================
Matched taken slot, conditional branch or JAL   1         PC plus offset
Matched taken slot, JALR                        1         FTQ target with bit 0 cleared
Cut direct jump or call (JAL), or return        1         the front-end redirect's PC
Any other transfer                              0         fall-through
=============================================== ========= ==========================================

A return at the matched taken slot carries the block's return-stack
underflow mark. A fetch fault carries its exception and fault value, and an
illegal micro-op carries the illegal-instruction exception with its
encoding.

8.4 Queue and output
--------------------

The queue holds ``UOP_QUEUE_ENTRIES`` micro-ops in flops with their PC, FTQ
pointer, exception and record. The output group is a set of W flops that
``efe_top`` drives straight to rename. The group is refilled whole when it is
empty or taken: first from the oldest queue entries, then from the chunk
being written, and the rest of the chunk goes into the queue. An empty
queue therefore passes micro-ops straight into the output flops. A held
group stays unchanged.

8.5 Kill
--------

A flush empties the queue and the group. A core redirect keeps the queue
entries and held slots that are older than the named micro-op, and the named
one unless inclusive, and drops the group when rename takes it in cycle 0.
Every kill drops the chunk of its cycle and sets the block pointer to the
FTQ's new tail.

9. Meeting rules
================

The table gives the outcome that the delivery units implement where requests
meet.

=============================================== ============================================================
Requests                                        Outcome
=============================================== ============================================================
Flush, core redirect, front-end redirect and    the flush restarts and kills every uncommitted micro-op; the
override in one cycle                           redirects are ignored; the override is dropped with P0 to P2;
                                                the check's findings of the cycle before are still recorded
Core redirect and front-end redirect            the core redirect wins and the front-end redirect is dropped
Commit and redirect in one cycle                the commit frees first, from the block end known before the
                                                cycle; the redirect then truncates its entry; an entry whose
                                                last micro-op the commit names and a non-inclusive redirect
                                                names is freed by the next younger commit
Commit and flush in one cycle                   the commit is applied first; the flush keeps its entry when
                                                the entry is partly committed
Redirects in consecutive cycles                 each restarts in its cycle; the second reads the FTQ entries
                                                that the first left, and the lookup and queue restart again
Redirect naming the youngest delivered          nothing delivered is killed; every queued and held micro-op
micro-op                                        is younger and is dropped; the entry is truncated after it
Flush with invalidate during a fill             the fill is dropped, counted neither as a fill nor as
                                                dropped, and the valid bits are clear from cycle 1
=============================================== ============================================================

10. Verification
================

The bound checkers ``efe_ftq_checker``, ``efe_uop_cache_checker``,
``efe_uop_queue_checker`` and ``efe_top_checker`` assert pointer order and
occupancy, restart priority, the port rules of redirects and commits,
handouts outside kill cycles, fill-port exclusion, invalidation, no hit
while disabled or flagged, one way per start, every written line against
the line that the fill rule (section 5.3) makes from the taken chunks, and
no short line before a block's last, in-order merge, nothing
written between a cut and its redirect, a gap-free output group in program
order, a held group, and quiet outputs in reset. The FTQ checker also
asserts that a core redirect names a transfer that the branch check has
already reported, with the redirect's kind and length. The fetch checker
asserts that an extra read follows only a block that may still end with a
straddling instruction, reads the window after it, and that no other block
is taken while that window is owed. The predict checker applies the
training rules of the next-block predictor to a model of its table and
compares every entry with it. ``dv/checkers/efe_binds.sv`` binds every
unit's checker.

The bring-up test ``dv/unit/delivery/efe_delivery_tb.sv`` runs ``efe_top``
with all checkers bound on a loop of mixed 16- and 32-bit instructions closed
by a backward jump, with rename ready at random, in-order commits at random
rates, a core redirect naming the youngest delivered micro-op every 700
cycles and a flush with invalidate every 1,500 cycles. It checks every
delivered PC against the loop's path and measures the cycles from a flush
with invalidate to the first micro-op. ``+body=N`` sets the loop size in
bytes. It passed on the small build with loops of 6, 30 and 200 bytes, and
on the formal build with 6 bytes, where most micro-ops came from the stream
path (Verilator 5.052, ``--binary --timing --assert``, run by hand; no make
target runs it).

11. Timing
==========

``make synth`` of the large build, run at 02:25 before the changes below,
missed 2.78 ns by 269 ps in ``efe_uop_queue``, on the path from the FTQ
tail through the check of the FTQ entry and the merge decision into a queue
entry. The merge decision now gates only the write enables, the output slot
valid bits and the count. This was not measured again with ``make synth``.

No make target synthesizes the delivery units alone yet. ``efe_uop_queue``
of the large build and ``efe_ftq`` of the small build were each synthesized
once by hand with the team's synthesis script at 2.78 ns, with 700 ps of
every cycle given to the inputs and outputs, and both met the clock; no
figure is quoted because no make target measured it. ``efe_uop_cache`` and
the large ``efe_ftq`` were not synthesized alone. The paths below are the
longest found by reading the RTL.

* Core redirect port to the FTQ's state mux (one of ``FTQ_ENTRIES``, about
  240 bits), into the predictor's restore and P0 table addresses, and to
  the cache's tag RAM address through the restart PC's set bits.
* Lookup loop: tag RAM output, four 49-bit start compares, way select, end
  compare against the block's last offset, next L0 address into the tag RAM
  address.
* Check to output: PC plus offset for each slot (a 64-bit add), the record
  target, the output refill mux and the output flops.
* P2 block bypassed to the sequencer, its coverage decision and the fetch
  handout into the request flop.

12. Known limitations
=====================

* A sequential successor of a block on the build path stays on the build
  path even when its start would hit.
* The FTQ's block and state fields are flops, past the 4,096 bits that the
  team otherwise places in macros, because the restart reads them in its
  own cycle.
* A chunk is written only when the queue has room for W micro-ops, even when
  part of it goes straight to the output group.
