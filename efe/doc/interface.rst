.. ===========================================================================
.. interface.rst : ports, timing and rules of efe_top
.. ===========================================================================

====================================
Eindhoven-FE interface specification
====================================

1. Overview
===========

Eindhoven-FE (efe_top) is the instruction front end of an eight-wide
out-of-order RV64GC core. It predicts the program's path one fetch block per
cycle, queues the predicted blocks in a fetch target queue (FTQ), and
delivers up to W decoded micro-ops per cycle to rename. A block reaches the
micro-op queue either from the micro-op cache (stream path) or from the
instruction memory side through boundary finding, alignment and decode
(build path), which also fills the cache. The front end checks every block
against its prediction, redirects itself where the instructions contradict
it, follows the core's redirects and flushes, and trains its predictors at
commit.

The instruction TLB and the L1 instruction cache sit outside the block and
are called the memory side. Every RV64GC instruction decodes to exactly one
micro-op, and decoding depends on the instruction bits alone.

The block has one clock (``clk_i``) and one active-low asynchronous reset
(``rst_ni``), released through a two-flop synchronizer. Every output comes
from a flop. Cycle 0 below is the cycle in which an input is presented. A
state change made at the end of a cycle takes effect at the rising edge that
ends it.

2. Build parameters
===================

Each build selects its own copy of ``efe_config_pkg``. The table lists the
values that change between builds.

============================================ ============== ============== =========
Parameter                                    Large          Small          Formal
============================================ ============== ============== =========
``WIDTH`` (W, micro-ops per cycle)           8              4              2
``WINDOW_BYTES`` (aligned fetch window)      32             16             8
``FTQ_ENTRIES``                              64             32             4
``UOP_QUEUE_ENTRIES``                        48             24             4
Micro-op cache sets x ways x micro-ops       64 x 4 x 8     32 x 4 x 4     2 x 2 x 2
``BTB_SETS`` x ``BTB_WAYS``                  256 x 4        128 x 4        2 x 2
``NEXT_BLOCK_ENTRIES``                       32             16             2
``BIMODAL_ENTRIES`` (per branch slot)        4096           2048           8
Tagged tables x entries                      4 x 1024       4 x 512        1 x 4
Tagged history lengths                       8, 16, 32, 64  8, 16, 32, 64  4
``GLOBAL_HISTORY_BITS``                      256            256            16
``RAS_ENTRIES``                              32             32             4
``INDIRECT_ENTRIES``                         256            128            2
``FETCH_BUFFER_WINDOWS``                     4              4              2
``VA_BITS`` (virtual address bits)           48             48             16
============================================ ============== ============== =========

PCs are 64 bits at every port. A PC is canonical when bits 63 to
``VA_BITS``-1 are all equal. Instructions start on half-word boundaries. The
half-word offset of an instruction is ``pc[log2(WINDOW_BYTES)-1:1]``.

2.1 FTQ pointers
----------------

An FTQ pointer (``ftq_pointer_t``) holds an index and one wrap bit. The
index counts from 0 to ``FTQ_ENTRIES``-1 and returns to 0 with the wrap bit
toggled. Of two live pointers, the smaller index is older when the wrap bits
are equal and the larger index is older when they differ (``ftq_older`` in
``efe_pkg``). After reset the FTQ is empty and its pointers are index 0 with
wrap bit 0.

3. Ports
========

The table lists the ports of ``efe_top``. The types are in ``efe_pkg``.

================================ ====== ==================== ==========================================
Port                             Dir    Type                 Meaning
================================ ====== ==================== ==========================================
``clk_i``                        in     logic                core clock
``rst_ni``                       in     logic                asynchronous reset, active low
``efe_rename_group_o``           out    ``uop_group_t``      W micro-op slots
``rename_efe_ready_i``           in     logic                rename takes the group in this cycle
``core_efe_redirect_i``          in     ``redirect_t``       redirect from branch resolution
``core_efe_flush_i``             in     ``flush_t``          flush from the ROB
``core_efe_commit_i``            in     ``commit_t``         youngest micro-op committed in the cycle
``efe_memory_request_o``         out    ``fetch_request_t``  window request
``memory_efe_ready_i``           in     logic                the memory side takes the request
``memory_efe_answer_i``          in     ``fetch_answer_t``   window answer
``efe_memory_cancel_o``          out    ``fetch_cancel_t``   drop unanswered requests of old epochs
``efe_memory_prefetch_o``        out    ``prefetch_t``       prefetch hint
``memory_efe_prefetch_ready_i``  in     logic                the memory side takes the hint
``csr_efe_request_i``            in     ``csr_request_t``    register request
``efe_csr_ready_o``              out    logic                register request accepted
``efe_csr_response_o``           out    ``csr_response_t``   register read data
================================ ====== ==================== ==========================================

3.1 Rename group
----------------

Each slot of ``efe_rename_group_o`` is a ``delivered_uop_t``. Slots are
filled from slot 0 without gaps, and a slot's micro-op is older than every
micro-op in a higher slot or a later group. The group is taken whole in a
cycle in which ``rename_efe_ready_i`` is high, and the next group appears in
the next cycle. While ready is low a group with a valid slot is held
unchanged, except that a redirect or flush in cycle 0 removes the killed
slots from cycle 1 on. An empty group may be filled. The table lists the
fields of a slot.

==================== =================== =========================================================
Field                Type                Meaning
==================== =================== =========================================================
``valid``            logic               the slot holds a micro-op
``pc``               ``pc_t``            PC of the instruction (64 bits, exact)
``uop``              ``uop_t``           the micro-op (section 4)
``ftq_pointer``      ``ftq_pointer_t``   FTQ entry of the instruction's block
``exception``        ``exception_e``     none, instruction page fault, access fault, illegal
``exception_value``  ``pc_t``            faulting address, or the instruction bits when illegal
``ras_underflow``    logic               a return predicted with the return stack empty
``branch``           logic               the micro-op is a control transfer and ``record`` is valid
``record``           ``branch_record_t`` branch record (section 5)
==================== =================== =========================================================

The faulting address of a fetch fault is the instruction's PC, or the
address of its second half when only the window holding that half faulted.
The exception value of an illegal instruction is its encoding, zero-extended
(16 bits for a compressed encoding, 32 bits otherwise). A faulting micro-op
has unit ``UNIT_ILLEGAL`` only when it is illegal. A fetch-fault micro-op
(its fields are given in section 4) is the last micro-op delivered before
the next redirect or flush.

``ras_underflow`` is set on a return at its block's predicted taken slot
that was predicted with the return stack at depth zero. A return that the
branch check finds never carries it.

A block can deliver no micro-op, so the ``ftq_pointer`` of consecutive
micro-ops may skip FTQ entries.

3.2 Redirect
------------

A redirect names a micro-op that the front end delivered and that the core
has not committed, by its ``ftq_pointer`` and the half-word offset carried in
``frontend.history_pointer`` (section 5). Every micro-op younger than it is
killed, and with ``inclusive`` set the named micro-op too. Fetch restarts at
``pc``: the correct next PC of the named instruction, or its own PC when
inclusive (a refetch). The table lists the fields.

==================== ====================== ===================================================
Field                Type                   Meaning
==================== ====================== ===================================================
``valid``            logic                  a redirect in this cycle
``pc``               ``pc_t``               PC to fetch from
``ftq_pointer``      ``ftq_pointer_t``      FTQ entry of the named micro-op
``inclusive``        logic                  the named micro-op is killed too
``kind``             ``branch_kind_e``      kind of the named instruction
``taken``            logic                  outcome of the named instruction
``compressed``       logic                  the named instruction is 16 bits
``folded_history``   10 bits                as delivered in the branch record
``frontend``         ``frontend_state_t``   as delivered; the history pointer names the micro-op
==================== ====================== ===================================================

For a micro-op that is not a control transfer the core sends ``kind`` =
``KIND_NONE`` and ``taken`` = 0, and ``frontend.history_pointer`` built as in
section 5 from the micro-op's ``ftq_pointer`` and ``uop.offset``. The front
end rebuilds its global history, path history and return stack from the
FTQ entry and from ``kind``, ``taken`` and ``compressed``: a conditional branch
adds its direction, a call pushes ``pc + 2`` or ``pc + 4`` of the named
instruction, a return pops. Nothing of the named instruction is applied when
``inclusive`` is set. The other fields are ignored.

A redirect that names a micro-op already committed, or one never delivered,
breaks the port rules. The bound checker of the top level asserts on it.

3.3 Flush
---------

A flush comes from the ROB for a trap, an interrupt, MRET, SRET, FENCE.I,
SFENCE.VMA and a write of satp. It kills every micro-op that has not
committed, and fetch restarts at ``pc`` under ``privilege``. FENCE.I,
SFENCE.VMA and a satp write set ``invalidate``. The table lists the fields.

============== ================= ===================================================
Field          Type              Meaning
============== ================= ===================================================
``valid``      logic             a flush in this cycle
``pc``         ``pc_t``          PC to fetch from
``privilege``  ``privilege_e``   mode that fetch and the micro-op cache run under
``invalidate`` logic             clear the micro-op cache
============== ================= ===================================================

The privilege mode after reset is machine mode. A flush with ``invalidate``
clears every valid bit of the micro-op cache at the end of cycle 0 and drops
every fill not yet written, so no line filled before the flush hits after
it.

3.4 Commit
----------

``core_efe_commit_i`` names the youngest micro-op committed in the cycle by
its ``ftq_pointer`` and ``offset`` (the micro-op's ``uop.offset``). Every FTQ
entry older than the named one is freed, and the named entry too when the
micro-op is the last of its block. Commits come in program order. A commit
that names a micro-op not delivered breaks the port rules.

3.5 Fetch requests and answers
------------------------------

A request (``efe_memory_request_o``) asks for one aligned window. The table
lists its fields.

================ ================ ====================================================
Field            Type             Meaning
================ ================ ====================================================
``valid``        logic            a request
``address``      ``pc_t``         window address, aligned to ``WINDOW_BYTES``
``noncanonical`` logic            the address is not canonical and must be faulted
``privilege``    ``privilege_e``  mode of the fetch
``epoch``        4 bits           epoch of the request
================ ================ ====================================================

The request is taken in a cycle with ``memory_efe_ready_i`` high. It leaves a
flop in cycle f. The memory side answers a hit in cycle f and a miss later,
and keeps request order. An answer (``memory_efe_answer_i``) carries the
window's bytes (byte 0 in bits 7:0), a fault (``FAULT_NONE``,
``FAULT_PAGE``, ``FAULT_ACCESS``) and the request's epoch. It has no flow
control. The memory side faults a request with ``noncanonical`` set with a
page fault, and checks execute permission by privilege mode: machine mode
fetches untranslated, supervisor mode may not execute user pages, user mode
only user pages.

The epoch advances by one (modulo 16) at every core redirect, flush and
front-end redirect, and the front end drops every answer whose epoch
differs from the current one. ``efe_memory_cancel_o`` is raised from a flop
for one cycle in the cycle after an epoch change, with the new epoch, and the
memory side then drops every unanswered request of another epoch. The front
end sends a request only when its fetch buffer has a free window for the
answer, so answers are never refused.

3.6 Prefetch
------------

``efe_memory_prefetch_o`` carries a 64-byte line address for a block ahead of
delivery whose line differs from the last hint. It is taken when
``memory_efe_prefetch_ready_i`` is high and may be dropped by the memory
side. No hint is sent while prefetch is disabled (section 9). A restart
clears the last hint. While prefetch is disabled, candidates are dropped and
still become the last hint.

4. Micro-op format
==================

A micro-op (``uop_t``) is 88 bits in the large build and at most 96 bits in
every build, which is its stored form in a micro-op cache line. The table
lists the fields from the most significant.

==================== ======= ==============================================================
Field                Bits    Meaning
==================== ======= ==============================================================
``unit``             4       execution unit (``unit_e``)
``op``               5       operation within the unit (``OP_*`` codes of ``efe_pkg``)
``word``             1       32-bit integer operation (the ``W`` forms)
``size``             2       access size 0 byte, 1 half, 2 word, 3 double; integer side
                             of an FP conversion 2 word, 3 long
``unsigned_op``      1       zero-extending load, unsigned conversion
``double_op``        1       FP operation on double precision
``rounding``         3       ``rm`` field of an FP instruction that has one, else 0
``ordering``         2       ``aq`` (bit 1) and ``rl`` (bit 0) of an AMO, LR or SC
``destination``      7       class (none, integer, float) and register number
``source1``          7       first source
``source2``          7       second source
``source3``          7       third source (FP fused multiply-add only)
``use_immediate``    1       ``immediate`` is an operand
``immediate``        32      immediate, sign-extended to 32 bits unless said otherwise
``branch_kind``      3       kind of a control transfer, ``KIND_NONE`` otherwise
``compressed``       1       the instruction is 16 bits
``offset``           4       half-word offset of the instruction in its window (3 small,
                             2 formal)
==================== ======= ==============================================================

Fields that the table in section 4.1 does not name for an instruction are
zero, except ``branch_kind``, which is ``KIND_NONE`` for every micro-op that
is not a control transfer, illegal ones included. A fetch-fault micro-op has
every ``uop`` field zero except ``compressed`` and ``offset``, ``branch_kind``
included, because its bits were never read, and its ``branch`` bit is 0. An
unused register is class none with number 0. Integer register
x0 is given as class none with number 0 wherever it is a source or a
destination, so a source of class none reads zero. A compressed instruction
gives the micro-op of its 32-bit expansion with ``compressed`` set and the
expanded immediate.

4.1 Fields by instruction
-------------------------

The table lists the fields of each instruction group. rd, rs1, rs2 and rs3
are the instruction's register fields, integer unless marked F.

================================== ============== ================================= ======================================
Instructions                       unit, op       registers                         other fields
================================== ============== ================================= ======================================
LUI, AUIPC                         ALU, LUI/AUIPC dst rd                            imm = inst[31:12] << 12, use_imm
ADDI SLTI SLTIU XORI ORI ANDI      ALU, ADD..AND  dst rd, src1 rs1                  imm = I-immediate, use_imm
SLLI SRLI SRAI                     ALU, SLL/SRL/  dst rd, src1 rs1                  imm = shamt (6 bits, zero-extended),
                                   SRA                                              use_imm
ADDIW SLLIW SRLIW SRAIW            ALU            dst rd, src1 rs1                  as above with word = 1 (shamt 5 bits)
ADD SUB SLL SLT SLTU XOR SRL SRA   ALU            dst rd, src1 rs1, src2 rs2
OR AND
ADDW SUBW SLLW SRLW SRAW           ALU            as above                          word = 1
MUL MULH MULHSU MULHU, MULW        MULTIPLY       dst rd, src1 rs1, src2 rs2        word = 1 for MULW
DIV DIVU REM REMU and W forms      DIVIDE         dst rd, src1 rs1, src2 rs2        word = 1 for the W forms
BEQ BNE BLT BGE BLTU BGEU          BRANCH         src1 rs1, src2 rs2                imm = B-offset, use_imm,
                                                                                    kind conditional
JAL                                BRANCH, JAL    dst rd                            imm = J-offset, use_imm, kind call if
                                                                                    rd is x1 or x5, else jump
JALR                               BRANCH, JALR   dst rd, src1 rs1                  imm = I-immediate, use_imm, kind
                                                                                    section 4.2
LB LH LW LD LBU LHU LWU            LOAD, MEMORY   dst rd, src1 rs1                  size, unsigned_op, imm = I-immediate,
                                                                                    use_imm
FLW FLD                            LOAD, MEMORY   dst F rd, src1 rs1                size 2 or 3, imm, use_imm
SB SH SW SD                        STORE, MEMORY  src1 rs1, src2 rs2                size, imm = S-immediate, use_imm
FSW FSD                            STORE, MEMORY  src1 rs1, src2 F rs2              size 2 or 3, imm, use_imm
LR.W/D                             ATOMIC, LR     dst rd, src1 rs1                  size 2 or 3, ordering
SC.W/D, AMO*.W/D                   ATOMIC         dst rd, src1 rs1, src2 rs2        size 2 or 3, ordering
FADD FSUB FMUL FDIV .S/.D          FLOAT          dst F rd, src1 F rs1, src2 F rs2  double_op, rounding
FSQRT                              FLOAT          dst F rd, src1 F rs1              double_op, rounding
FSGNJ FSGNJN FSGNJX FMIN FMAX      FLOAT          dst F rd, src1 F rs1, src2 F rs2  double_op
FCVT.S.D, FCVT.D.S                 FLOAT, FCVT_FF dst F rd, src1 F rs1              double_op = result format, rounding
FCVT.W/WU/L/LU.S/D                 FLOAT, FCVT_FI dst rd, src1 F rs1                size, unsigned_op, double_op = source
                                                                                    format, rounding
FCVT.S/D.W/WU/L/LU                 FLOAT, FCVT_IF dst F rd, src1 rs1                size, unsigned_op, double_op = result
                                                                                    format, rounding
FMV.X.W, FMV.X.D                   FLOAT, FMV_FI  dst rd, src1 F rs1                double_op
FMV.W.X, FMV.D.X                   FLOAT, FMV_IF  dst F rd, src1 rs1                double_op
FEQ FLT FLE                        FLOAT          dst rd, src1 F rs1, src2 F rs2    double_op
FCLASS                             FLOAT          dst rd, src1 F rs1                double_op
FMADD FMSUB FNMSUB FNMADD          FLOAT          dst F rd, src1..3 F rs1..rs3      double_op, rounding
CSRRW CSRRS CSRRC                  CSR            dst rd, src1 rs1                  imm[11:0] = CSR number, use_imm
CSRRWI CSRRSI CSRRCI               CSR            dst rd                            imm[11:0] = CSR number, imm[16:12] =
                                                                                    uimm, use_imm
ECALL EBREAK MRET SRET WFI         SYSTEM
SFENCE.VMA                         SYSTEM         src1 rs1, src2 rs2
FENCE                              FENCE, FENCE   none                              imm[11:0] = inst[31:20]
FENCE.I                            FENCE,         none
                                   FENCE_I
Illegal encoding                   ILLEGAL, 0     none                              imm = encoding, zero-extended
================================== ============== ================================= ======================================

The AMO op codes are ``OP_AMOSWAP`` to ``OP_AMOMAXU`` in ``efe_pkg``. A
load's ``size`` and ``unsigned_op`` are ``funct3[1:0]`` and ``funct3[2]``.
``ordering`` is ``inst[26:25]``. ``double_op`` is the ``fmt`` field
(``inst[25]``) except where the table names another format. The CSR op codes
equal ``funct3``. The CSR number and FENCE's ``inst[31:20]`` are
zero-extended into ``immediate``, and ``double_op`` is 0 for FLW, FLD, FSW and
FSD. Decoding does not check the CSR number, the privilege mode or
``mstatus.FS``, which are the core's.

The table gives the code of each unit and of each operation within it, as
``unit`` and ``op`` hold them.

============ ==== ================================================================================
Unit         Code Operations (``op`` code)
============ ==== ================================================================================
``ALU``      0    ADD 0, SUB 1, SLL 2, SLT 3, SLTU 4, XOR 5, SRL 6, SRA 7, OR 8, AND 9, LUI 10,
                  AUIPC 11
``BRANCH``   1    BEQ 0, BNE 1, BLT 4, BGE 5, BLTU 6, BGEU 7, JAL 8, JALR 9
``MULTIPLY`` 2    MUL 0, MULH 1, MULHSU 2, MULHU 3
``DIVIDE``   3    DIV 4, DIVU 5, REM 6, REMU 7
``LOAD``     4    MEMORY 0
``STORE``    5    MEMORY 0
``ATOMIC``   6    LR 0, SC 1, AMOSWAP 2, AMOADD 3, AMOXOR 4, AMOAND 5, AMOOR 6, AMOMIN 7, AMOMAX 8,
                  AMOMINU 9, AMOMAXU 10
``FLOAT``    7    FADD 0, FSUB 1, FMUL 2, FDIV 3, FSQRT 4, FSGNJ 5, FSGNJN 6, FSGNJX 7, FMIN 8,
                  FMAX 9, FCVT_FF 10, FCVT_FI 11, FCVT_IF 12, FMV_FI 13, FMV_IF 14, FEQ 15, FLT 16,
                  FLE 17, FCLASS 18, FMADD 19, FMSUB 20, FNMSUB 21, FNMADD 22
``CSR``      8    CSRRW 1, CSRRS 2, CSRRC 3, CSRRWI 5, CSRRSI 6, CSRRCI 7
``SYSTEM``   9    ECALL 0, EBREAK 1, MRET 2, SRET 3, WFI 4, SFENCE_VMA 5
``FENCE``    10   FENCE 0, FENCE_I 1
``ILLEGAL``  15   0
============ ==== ================================================================================

The W forms take the code of their operation with ``word`` set, and the
immediate forms that of the register form (ADDI is ADD).

4.2 Control-transfer kinds
--------------------------

A register is a link register when it is x1 or x5. The kind of each control
transfer is given by the table. A JALR whose rd and rs1 are both link
registers is a call.

=============================== ===================================
Instruction                     Kind
=============================== ===================================
Conditional branch              ``KIND_CONDITIONAL``
JAL, rd a link register         ``KIND_CALL``
JAL, other rd (C.J included)    ``KIND_JUMP``
JALR, rd a link register        ``KIND_CALL`` (C.JALR included)
JALR, rs1 a link register only  ``KIND_RETURN`` (C.JR x1 included)
JALR, otherwise                 ``KIND_INDIRECT``
=============================== ===================================

4.3 Illegal encodings
---------------------

An encoding is illegal when it is not an instruction of RV64IMAFD, C, Zicsr,
Zifencei or the privileged set named in section 1, with these rules:

* Low bits 11 make a 32-bit instruction. Those with bits 4:2 equal to 111
  (longer encodings) are illegal and taken as 32 bits.
* An FP instruction with a ``rm`` field of 101 or 110 is illegal.
* FENCE ignores its ``fm``, rd and rs1 fields, and FENCE.I its immediate,
  rd and rs1 fields. SYSTEM encodings with ``funct3`` 000 or 100 other than
  the six named (with every unused field zero) are illegal.
* Compressed: the all-zero half-word, C.ADDI4SPN with a zero immediate,
  C.LWSP and C.LDSP with rd x0, C.JR with rs1 x0, C.ADDIW with rd x0,
  C.ADDI16SP with a zero immediate, C.LUI with a zero immediate, quadrant 0
  with ``funct3`` 100, and quadrant 1 ``funct3`` 100 with bits 11:10 equal
  to 11, bit 12 set and bits 6:5 equal to 10 or 11 are illegal.
* The compressed HINT encodings (C.NOP with a nonzero immediate, C.ADDI with
  a zero immediate, C.LI, C.LUI, C.MV and C.ADD with rd x0, C.SLLI with rd x0
  or a zero shift, C.SRLI and C.SRAI with a zero shift) are legal and decode
  as their expansion.

5. Branch record
================

Every control transfer leaves with a branch record at the widths of
Eindhoven-BRU. The table lists the fields of ``branch_record_t``.

===================== ======= ============================================================
Field                 Bits    Meaning
===================== ======= ============================================================
``pc``                64      PC of the instruction
``kind``              3       section 4.2
``compressed``        1       the instruction is 16 bits
``predicted_taken``   1       predicted direction (always 1 for a JAL or a return)
``predicted_target``  64      predicted target when taken, else the fall-through
``low_confidence``    1       the direction came from a weak counter
``folded_history``    10      folded global history of the block
``history_pointer``   10      FTQ index in bits 9 to 4 (large build) and half-word offset
                              in the low bits
``path_history``      16      path history before the block
``ras_pointer``       5       return-stack pointer before the block
``ras_top``           64      return-stack top entry before the block
===================== ======= ============================================================

``history_pointer`` is ``{ftq_pointer.index, uop.offset}`` packed from bit 0
up and zero-extended to 10 bits. An instruction that the prediction did not
know is sent predicted not taken with the fall-through as its target, except
a direct jump or call (JAL) or a return, which the branch check redirects to
and marks predicted taken with the target it chose (PC plus offset, or the
return-stack top saved with the block). A JALR call is therefore sent like an
indirect jump. It is predicted taken to the prediction's target only at a
predicted taken slot of kind call, and otherwise not taken with the
fall-through.

5.1 Predictors
--------------

The prediction that the branch record and the delivered path follow is the
front end's own. The direction predictor's index and tag hashes, counters,
useful bits, provider and allocation rules, and the next-block predictor,
block target buffer, return stack and indirect-target table are stated
exactly in *Eindhoven-FE branch prediction*, sections 2 to 8, so that a model
can be written from them.

6. Timing
=========

6.1 Redirect latency
--------------------

A core redirect or flush presented in cycle 0 is acted on in cycle 0: the
prediction pipeline restarts at its PC and the micro-op cache looks the PC
up. Its first micro-op is at the output:

* in cycle 4 when the micro-op cache hits,
* in cycle 7 when it misses and the memory side answers in the request's
  cycle, and in cycle 8 when the first instruction straddles two windows.

The fetch request for the redirect PC leaves only after the lookup has
missed, so every request belongs to a block.

6.2 Throughput
--------------

A taken branch held by the next-block predictor costs no prediction cycle.
An override by the main predictors costs two. The stream path delivers one
line per cycle, the build path one window per cycle with up to W
instructions decoded per cycle, and the output W micro-ops per cycle while
the queue holds them and rename is ready.

7. Meeting rules
================

The table gives the outcome wherever requests meet.

============================================== ============================================================
Requests in one cycle                          Outcome
============================================== ============================================================
Flush and core redirect                        the flush wins, the redirect is ignored
Flush or core redirect and front-end redirect  the core's request wins, the front-end redirect is dropped
Any of the above and a P2 override             the override is dropped with everything younger
Commit and core redirect                       both are applied; the commit names a micro-op older than or
                                               equal to the redirect's, and the named micro-op is not
                                               freed by a non-inclusive redirect
Commit and flush                               the commit is applied first, then the flush kills the rest
Redirects in consecutive cycles                each is applied in its cycle; the second may name any
                                               delivered micro-op that the first did not kill
Redirect naming the youngest delivered         nothing delivered is killed (non-inclusive); micro-ops in
micro-op                                       the queue and paths that are younger are killed
Redirect while rename is stalled               killed slots leave the output from cycle 1; older held
                                               slots stay. A group taken in cycle 0 is taken whole, and
                                               the core drops its own micro-ops younger than the named one
Flush with invalidate during a fill            the fill is dropped and counted neither as a fill nor as a
                                               dropped fill; lines written before the flush are invalid
Answer in the cycle of a cancel                dropped when its epoch is old
============================================== ============================================================

8. Reset
========

While ``rst_ni`` is low and for two clock edges after it rises, the block is
in reset: no group is presented (every slot invalid), no request, cancel or
prefetch is raised, ``efe_csr_ready_o`` is low, and inputs are ignored. In the
first cycle after reset the block takes a redirect, flush, answer or register
request. After reset the FTQ, the micro-op queue and the micro-op cache are
empty, the privilege mode is machine mode, the epoch is 0, and fetch waits
for the first flush, which gives the reset PC and mode. A clear walk then
writes every predictor table one row per cycle, and until it ends every
block is predicted sequential and nothing trains.

9. Register map
===============

Registers are 64 bits wide at 8-byte aligned addresses on a 12-bit byte
address. ``efe_csr_ready_o`` is high in every cycle after reset, so one
request is accepted per cycle. A read returns its data in the cycle after
the request (``efe_csr_response_o.valid``). A write gives no response and
takes effect at the end of its cycle. Addresses not in the map read 0 and
ignore writes. The table lists the registers.

======= ========================= ====== ================================================
Address Name                      Access Contents
======= ========================= ====== ================================================
0x000   ``CONTROL``               RW     enables (table below)
0x100   ``BLOCKS_PREDICTED``      RW     blocks written into the FTQ
0x108   ``OVERRIDES``             RW     P2 overrides
0x110   ``FRONTEND_REDIRECTS``    RW     redirects raised by the branch check
0x118   ``CORE_REDIRECTS``        RW     core redirects taken
0x120   ``FLUSHES``               RW     flushes taken
0x128   ``UOP_CACHE_LOOKUPS``     RW     micro-op cache lookups
0x130   ``UOP_CACHE_HITS``        RW     micro-op cache hits
0x138   ``UOP_CACHE_FILLS``       RW     lines written into the micro-op cache
0x140   ``FILLS_DROPPED``         RW     fills dropped at a full fill buffer
0x148   ``PATH_SWITCHES``         RW     handovers between the stream and build paths
0x150   ``STREAM_UOPS``           RW     micro-ops written into the queue by the stream path
0x158   ``BUILD_UOPS``            RW     micro-ops written into the queue by the build path
0x160   ``QUEUE_EMPTY_CYCLES``    RW     cycles with the micro-op queue empty
0x168   ``RENAME_STALL_CYCLES``   RW     cycles with a valid group and rename not ready
0x170   ``FTQ_FULL_CYCLES``       RW     cycles with the FTQ full
======= ========================= ====== ================================================

The fields of ``CONTROL`` are listed in the table below. A disabled
predictor predicts nothing and trains nothing. A disabled micro-op cache
neither hits nor fills. From the cycle after the write that clears
``UOP_CACHE_ENABLE``, no line is written, and lines still waiting in the fill
buffer are dropped at the end of that cycle. Such lines count neither in
``UOP_CACHE_FILLS``, which counts only lines written into the cache, nor in
``FILLS_DROPPED``. Lines written before the disable stay valid and can hit
again once the enable is set.

====== ======================= ===== =================================
Bit    Field                   Reset Meaning
====== ======================= ===== =================================
0      ``UOP_CACHE_ENABLE``    1     micro-op cache
1      ``NEXT_BLOCK_ENABLE``   1     next-block predictor
2      ``TAGGED_ENABLE``       1     tagged direction tables
3      ``RETURN_STACK_ENABLE`` 1     return stack
4      ``INDIRECT_ENABLE``     1     indirect-target table
5      ``PREFETCH_ENABLE``     1     prefetch hints
====== ======================= ===== =================================

Bits of ``CONTROL`` not named read 0 and ignore writes.

A counter counts up by the events of each cycle and wraps at 2^64. Each
event is counted at the end of the cycle after the cycle in which the unit
raised it, because the event pulses are registered once. A write to a
counter loads the written value, also when a count falls in the same cycle.
A read returns the value held at the start of its cycle. An address that is
not a multiple of 8 is unmapped. The register header ``sw/include/efe_regs.h``
is generated from the table in ``sw/gen_regs.py``.
