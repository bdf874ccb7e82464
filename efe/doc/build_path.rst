.. ===========================================================================
.. build_path.rst : fetch and decode units of the build path
.. ===========================================================================

===================================
Eindhoven-FE build path (datasheet)
===================================

1. Design
=========

The build path turns blocks handed over by the FTQ into micro-ops. The fetch
unit (``efe_fetch``) requests one aligned window per cycle from the memory
side, keeps the answers in a fetch buffer, finds the instruction starts of
each block in its window and aligns up to W instructions per cycle into
slots. The decode unit (``efe_decode``) expands compressed instructions and
decodes every slot into a micro-op. Its output register feeds the branch
check of the micro-op queue (F5) and the fill buffer of the micro-op cache.

The table lists the stages. Cycle numbers count from a kill in cycle 0 when
the FTQ hands the first block over in cycle 1 and the memory side answers in
the request's cycle.

===== ===== ============================================================== ======================
Stage Cycle Work                                                           Register at the end
===== ===== ============================================================== ======================
F1    2     request leaves its flop, the memory side answers late in it    fetch-buffer entry
F2    3     block start, instruction starts, straddle, fault of the block  boundary pass
F3    4     up to W starts ranked and muxed into slots                     aligned chunk
F4    5     compressed expansion and decode of every slot                  micro-op chunk
===== ===== ============================================================== ======================

The micro-op chunk is at the check stage in cycle 6, so the first micro-op
of a redirect that misses the micro-op cache reaches the output in cycle 7.
A straddling last instruction does not delay the instructions before it
(section 5). When the first instruction itself straddles two windows, F2
waits one cycle for the second window and the figure is 8. Section 11 gives
the measured values.

2. Ports
========

The table lists the ports of ``efe_fetch``. Types are those of ``efe_pkg``
and ``efe_fetch_pkg``.

================================== ===== ==================== ==================================================
Port                               Dir   Type                 Meaning
================================== ===== ==================== ==================================================
``ftq_fetch_block_i``              in    ``block_handout_t``  next block in FTQ order
``fetch_ftq_ready_o``              out   logic                the block is taken in this cycle
``fetch_ftq_straddle_valid_o``     out   logic                a block's start moved two bytes on (registered)
``fetch_ftq_straddle_pointer_o``   out   ``ftq_pointer_t``    the block whose start moved
``ftq_fetch_end_i``                in    ``block_end_t``      end of a block taken before its prediction
``ftq_kill_i``                     in    ``kill_t``           flush, core or front-end redirect in this cycle
``ftq_fetch_prefetch_i``           in    ``prefetch_t``       prefetch candidate
``fetch_ftq_prefetch_ready_o``     out   logic                the candidate is taken
``fetch_memory_request_o``         out   ``fetch_request_t``  window request, from a flop
``memory_fetch_ready_i``           in    logic                the memory side takes the request
``memory_fetch_answer_i``          in    ``fetch_answer_t``   window answer, in request order
``fetch_memory_cancel_o``          out   ``fetch_cancel_t``   cancel with the new epoch, from a flop
``fetch_memory_prefetch_o``        out   ``prefetch_t``       prefetch hint, from a flop
``memory_fetch_prefetch_ready_i``  in    logic                the memory side takes the hint
``csr_config_i``                   in    ``csr_config_t``     enables, prefetch read here
``fetch_decode_chunk_o``           out   ``aligned_chunk_t``  aligned instructions of one block
``queue_build_hold_i``             in    logic                F2 to F4 hold
================================== ===== ==================== ==================================================

The table lists the ports of ``efe_decode`` other than clock and reset.

========================== ===== ==================== ===============================================
Port                       Dir   Type                 Meaning
========================== ===== ==================== ===============================================
``fetch_decode_chunk_i``   in    ``aligned_chunk_t``  aligned instructions from F3
``ftq_kill_i``             in    ``kill_t``           kill in this cycle
``queue_build_hold_i``     in    logic                hold
``decode_queue_chunk_o``   out   ``uop_chunk_t``      micro-ops of one block, from a flop
========================== ===== ==================== ===============================================

A chunk holds the micro-ops of one block, slots filled from 0. Every chunk
before a block's last is full, except a chunk that ends before a straddling
last instruction held at F2 (section 5). That instruction then follows alone
as the block's last chunk. The micro-op cache joins the two into one line,
so the lines filled from a block hold W micro-ops each, all but the block's
last line full, and n instructions of a window fill ceil(n/W) lines. A chunk
on ``decode_queue_chunk_o`` is taken or dropped by the queue in a cycle with
``queue_build_hold_i`` low and stays unchanged while the hold is high.

3. Window requests
==================

A block is taken from the FTQ when the request flop is empty or taken in the
same cycle, the fetch buffer has a free window, fetch is not stopped by a
fault and no kill is presented. Its window (the start with the offset bits
cleared) goes into the request flop at the end of the cycle, with the
block's privilege mode, the non-canonical flag of its start and the current
epoch. The full address is rebuilt from the internal PC, and the flag tells
the memory side to fault the request.

A block whose last admitted offset is the window's last half-word may end
with a straddling instruction, so the window after it is read next. That is
the next block's own window when the next block is presented in time and
follows sequentially (next FTQ pointer, start at the window end, the block
not ending taken). Otherwise the fetch unit sends an extra read of that
window, owned by the block, and takes the next block in a later cycle. An
extra read that turns out not to be needed is dropped at F2 when it reaches
the head of the buffer. A request not yet taken is withdrawn at a kill.

A block can be handed over before its prediction is written, with
``end_pending`` set. Its ``end_offset`` and ``ends_taken`` are then read from
``ftq_fetch_end_i`` once, in the cycle the block is taken or later, and F2
waits for them. An end presented in the cycle of the block's pass is used
directly, so an end from a flop in cycle 3 keeps the latency of section 1.
Until its end has come, the block counts as reaching the window end and not
taken when the next request is chosen. The input defaults to no end.

``fetch_ftq_ready_o`` depends on the presented block and on
``memory_fetch_ready_i`` through gates, so the FTQ must not make its valid
depend on the ready.

4. Fetch buffer
===============

The fetch buffer holds ``FETCH_BUFFER_WINDOWS`` entries in a ring. An entry
is allocated when its request is loaded, written by the answer and freed by
F2. Answers fill entries in request order. The table lists the tag written
with the request.

================= =========================================================
Field             Meaning
================= =========================================================
``extra``         second read of the block before, for its straddle
``sequential``    the block starts at the window end of the block before
``pointer``       FTQ pointer of the owning block
``window``        window address and non-canonical flag
``start_offset``  half-word offset of the block's start
``end_offset``    last admitted offset of the block
``ends_taken``    the block ends on a predicted-taken slot
``end_known``     the two fields above are valid
``epoch``         epoch of the request
================= =========================================================

The answer's bytes are written into the next entry waiting for an answer
whenever one is waiting, because the answer arrives late in the cycle. The
entry counts as answered only when the answer's epoch is the current one and
no kill is presented. An answer of an old epoch therefore overwrites only
bytes that its own answer will replace.

5. Boundary finding (F2)
========================

F2 reads the entry at the head of the buffer and the one after it. An extra
read at the head is freed once answered. A block's own entry is processed
as soon as it is answered and the block's end is known.

The first start is the block's start offset, or offset 1 when the block is
sequential and the block before it straddled into its window without ending
taken. A half-word after the first start begins an instruction unless the
half-word before it begins a 32-bit instruction (low bits 11). Starts past
the block's last admitted offset are dropped. Each start depends on its
neighbour alone, so the chain is one gate level per half-word.

When the block's last instruction straddles and the entry after it is not
yet answered, F2 splits the block. The starts before the straddling
instruction pass at once, in a pass whose last chunk does not have ``last``
set, and the entry stays at the head with the straddling instruction held.
The held instruction passes alone as soon as the entry after it is answered,
and its chunk ends the block. Only a block whose one start is the straddling
instruction waits for the next window, so a straddling last instruction
never delays the first micro-op of a block. The split takes no extra F2
cycle, because the whole window could not pass before the next window was
answered.

Moving a start is reported to the FTQ on ``fetch_ftq_straddle_valid_o`` in
the next cycle, so that the FTQ records the real start. A block's start can
lie past its last admitted offset only when it starts at offset 1 and ends
taken at offset 0, that is when its taken slot lies inside an instruction
that straddled in from the block before. The fetch unit moved such a start
itself, or the stream path moved it before the block was handed over. The
block gives one chunk with no valid slot, ``last`` set and ``end_address``
equal to its start.

6. Straddling instructions
==========================

A 32-bit instruction that starts in the last half-word belongs to the block
in which it starts. F2 appends the first half-word of the next entry to the
pass, and the table gives what happens to that entry.

=============================================== ====================================
Next entry                                      After the pass
=============================================== ====================================
extra read of the same block                    freed with the block's entry
own window of the sequential next block         kept, and that block starts at offset 1
=============================================== ====================================

When the block ends taken, the extra read is always sent before the target's
window, and the target block starts where the FTQ says.

7. Alignment (F3)
=================

F3 holds one pass. Each start is ranked by the number of starts below it,
and slot i takes the start of rank i, so no slot waits for another. Starts
of rank W and above stay for the next cycle, and a window with more than W
instructions takes another cycle while F2 holds. A 16-bit instruction goes
to its slot with the upper half zero. The chunk's ``end_address`` is the
address after its last instruction, two bytes into the next window after a
straddle.

8. Faults
=========

A fault answer ends the block at the first instruction that touches the
faulting window. The table lists the cases.

================================================ ================================================
Faulting window                                  Result
================================================ ================================================
the block's own window                           the first instruction carries the fault, value
                                                 its PC
the window after it, with the last instruction   that instruction carries the fault, value the
straddling                                       address of its second half
a window that no instruction of the block reads  ignored
================================================ ================================================

The faulting micro-op is the last valid slot of a chunk with ``last`` set,
and its ``uop`` is zero except ``offset``. The fault value is built from the
internal PC, so it is exact for every PC that the block can rebuild from its
flag; for a redirect to a non-canonical PC the queue takes the exact PC from
the FTQ. After the pass, fetch stops taking blocks and sending requests
until the next kill.

9. Epochs, kill, cancel and hold
================================

The fetch unit keeps its own 4-bit epoch, 0 after reset. Every kill (flush,
core redirect or front-end redirect) empties the request flop, the fetch
buffer, F2, F3 and the decode output, advances the epoch, and raises
``fetch_memory_cancel_o`` for one cycle in the next cycle with the new
epoch. No block is taken in a kill cycle. The epoch field of the handout is
not read.

A front-end redirect keeps the blocks up to its named one, but those have
left the build path by then: the branch check that raises it sees the named
instruction at F5, and the queue takes blocks in FTQ order. Everything in F1
to F4 is younger and is dropped with the rest.

``queue_build_hold_i`` stops F2, F3 and F4 together, so no instruction is
lost or repeated under hold. Requests and answers go on under hold until the
fetch buffer is full.

10. Decode (F4)
===============

Each slot is decoded from its 32 instruction bits alone. A compressed
instruction is first expanded to its 32-bit form, and the micro-op is that
of the expansion with ``compressed`` set. The fields of every instruction
follow the micro-op section of the interface specification. The table lists
the major opcodes and their units.

=========================== =============================== =================================
Opcode (bits 6:2)           Instructions                    Unit
=========================== =============================== =================================
00000, 00001                loads, FP loads                 load
01000, 01001                stores, FP stores               store
00100, 00110, 01100, 01110  integer register-immediate and  ALU, multiply, divide
                            register-register, W forms, M
00101, 01101                AUIPC, LUI                      ALU
11000, 11001, 11011         branches, JALR, JAL             branch
01011                       LR, SC, AMOs                    atomic
10000 to 10100              FP arithmetic and conversions   float
00011                       FENCE, FENCE.I                  fence
11100                       CSR, system                     CSR, system
other                       none                            illegal
=========================== =============================== =================================

The table lists the compressed encodings that expand as illegal. Every
other compressed encoding, the HINT encodings included, decodes as its
expansion.

=========================================== ================================
Encoding                                    Condition
=========================================== ================================
C.ADDI4SPN (the all-zero half-word too)     immediate zero
quadrant 0, ``funct3`` 100                  always
C.ADDIW                                     rd x0
C.ADDI16SP, C.LUI                           immediate zero
quadrant 1, ``funct3`` 100, bits 11:10 11   bit 12 set, bits 6:5 10 or 11
C.LWSP, C.LDSP                              rd x0
C.JR                                        rs1 x0
=========================================== ================================

A 32-bit encoding is illegal when its opcode is not listed above, when a
reserved ``funct3``, ``funct7``, ``fmt`` or ``rs2`` value is used, when an FP
instruction with a rounding field has ``rm`` 101 or 110, and when a SYSTEM
encoding with ``funct3`` 000 or 100 is none of ECALL, EBREAK, MRET, SRET, WFI
and SFENCE.VMA. An illegal micro-op has unit ``UNIT_ILLEGAL`` and the
encoding in its immediate, 16 bits zero-extended for a compressed one.

11. Verification
================

The bound checkers ``efe_fetch_checker`` and ``efe_decode_checker`` assert
the request handshake and epoch, the buffer occupancy, the cancel after
every kill, that every window taken at F2 has the current epoch and belongs
to the oldest block taken and not yet passed, the owner of every extra read
consumed for a straddle, that every block end lands and that F2 waits for
it, that F2 waits for the next window only with a lone straddling
instruction, the split pass and its held instruction, the start of every
block past its last admitted offset and its empty chunk, the hold and kill
behaviour of both chunk registers, packed slots, and the zero fetch-fault
micro-op. They are
bound with ``bind efe_fetch efe_fetch_checker u_fetch_checker (.*)`` and
``bind efe_decode efe_decode_checker u_decode_checker (.*)``.

Two bring-up tests run on Verilator from ``dv/unit/build/Makefile``. The
table gives their last results.

=================================================== =========================================== ==========================
Test (target, run from ``efe/``)                    Result                                      Builds
=================================================== =========================================== ==========================
``build-path-decode`` of                            every compressed encoding and 2,000,000     large, small, formal
``dv/unit/build/Makefile``                          random 32-bit ones equal to the reference
                                                    decoder
``build-path-fetch`` of                             200,000 random cycles with kills, faults,   large, small, formal
``dv/unit/build/Makefile``                          holds, slow answers and late cancels: no
                                                    error, no assertion
same test, latency phase                            kill to first micro-op at the decode        large, small, formal
                                                    output 6 cycles, 7 with a straddling first
                                                    instruction, 6 with a 16-bit instruction
                                                    before a straddling last one
same test, throughput phase (sequential blocks,     cycles equal to the sum over window passes  large, small
every answer a hit, 4,000 cycles)                   of their instructions divided by W, rounded
                                                    up (4,005 in 4,000 large, 4,004 small)
same test, throughput phase                         3,076 such cycles in 4,000, below target    formal
                                                    (section 13)
=================================================== =========================================== ==========================

At the top level, ``make test`` on the lines large measure 141 and small
measure 241 gave 7 cycles from a core redirect to the first micro-op on a
micro-op cache miss, 8 with a straddling first instruction, 1.00 build-path
window per cycle and W micro-ops decoded per cycle, all at target.

The fetch test models the FTQ and the memory side from this document and
checks every micro-op against the reference decoder, its block, offset,
``last``, end address and fault, and every straddle report. Some restarts
go to the last half-word below the top of the range, whose 32-bit
instruction reads a window outside it, or to a PC outside the range, and the
fault values are checked. It does not cover privilege modes other than
machine mode, or the stream path.

12. Timing
==========

The paths of the build path at 2.78 ns are listed below as read from the
RTL. The block's timing figures come from ``make synth``.

* Handout to request: the presented block is compared with the window after
  the last block (49-bit equality), which selects between the block and an
  extra read for the request flop and drives ``fetch_ftq_ready_o``. The
  block arrives after the micro-op cache's tag compare in cycle 1.
* ``memory_fetch_ready_i`` reaches ``fetch_ftq_ready_o`` through gates only.
* The answer's valid, which arrives late, enables the bytes of one
  fetch-buffer entry (256 flops in the large build) through a buffer tree.
* F2: head mux of four entries, the 16-stage start chain and the straddle
  test feed the pass register and the buffer pointers.
* F3: 16 rank counts, W compares each and a 16-way mux of 32 bits per slot.
* F4: expansion followed by the full decode.
* ``queue_build_hold_i`` enables about 1,500 flops in the large build.

13. Known limitations
=====================

* The formal build has two fetch-buffer windows. A window is counted free
  only after F2 has freed it, so that build sends two requests in three
  cycles and misses the one-window-per-cycle rate (section 11). The large
  and small builds have four windows and meet it.
* The epoch compare on answers cannot be exercised under the port rules:
  an answer of an old epoch can only arrive in the cycle of the cancel, when
  no request of the new epoch is outstanding yet. It is kept as a guard.
* Freeing the extra read together with the block that consumed it saves a
  cycle only; the same read is otherwise freed when it reaches the head.
* A request not yet taken is withdrawn at a kill instead of being held until
  the memory side takes it.
* The fault value is exact for every PC except a redirect or flush target
  that is itself non-canonical, whose upper bits the block does not keep.
* The bring-up tests do not cover privilege modes other than machine mode,
  or the stream path.
