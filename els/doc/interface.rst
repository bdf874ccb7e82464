.. ===========================================================================
.. interface.rst : ports, timing and rules of els_top
.. ===========================================================================

=====================================
Eindhoven-LSU interface specification
=====================================

1. Overview
===========

Eindhoven-LSU (els_top) is the load-store unit of an eight-wide out-of-order
RV64GC core. It holds every memory operation from dispatch until it commits
(loads) or reaches the data cache (stores). It computes addresses, forwards
store data to younger loads, lets loads run ahead of older stores with
unknown addresses and of older fences, and asks the core to replay a load
whose value could break RVWMO. AMOs, LR, SC and I/O loads are performed at
the head of the ROB. The TLB and the L1 data cache with its coherence agent
sit outside the block and are called the memory side.

Stores become visible in program order, one at a time, after they commit.
This is stronger than RVWMO and makes every fence with w or o in its
successor set free.

The block has one clock (``clk_i``) and one active-low asynchronous reset
(``rst_ni``). Every output comes from a flop. The cycle names used below are:

* cycle *a*: a dispatch group is presented and accepted,
* cycles *L1*, *L2*, *L3*: the stages of a load in a load pipe,
* cycles *S1* to *S4*: the stages of a store address in a store-address pipe,
* cycle *c*: a line loss is presented,
* cycle *k*: a kill or flush is presented.

A state change made "at the end of" a cycle takes effect at the rising edge
that ends it and is visible in the next cycle.

2. Build parameters
===================

Each build selects its own copy of ``els_config_pkg``. The table lists the
values that change between builds.

=================================== ===== ===== ======
Parameter                           Large Small Formal
=================================== ===== ===== ======
``WIDTH`` (W)                       8     4     2
``ROB_ENTRIES``                     512   192   8
``PHYS_REGS``                       384   192   8
``LOAD_QUEUE_ENTRIES``              128   48    4
``STORE_QUEUE_ENTRIES``             64    32    3
``LOAD_PIPES``                      3     2     2
``STORE_PIPES``                     2     1     1
``STORE_DATA_PORTS``                2     1     1
``PADDR_W`` (physical address bits) 48    48    8
``WAIT_TABLE_ENTRIES``              1024  1024  8
``MISS_HANDLES``                    16    8     2
=================================== ===== ===== ======

Virtual addresses and data are 64 bits wide, cache lines are 64 bytes and
the PC hash is 10 bits. The load-wait table is indexed by the low
``log2(WAIT_TABLE_ENTRIES)`` bits of the PC hash. The store-queue search of
L2 uses physical address bits [11:3], or [``PADDR_W``-1:3] in the formal
build.

2.1 Indices and wraparound
--------------------------

A ROB index (``rob_t``), load-queue index (``lq_t``) and store-queue index
(``sq_t``) hold an index and one wrap bit. The index counts from 0 to the
number of entries minus one, then returns to 0 and the wrap bit toggles, so
the 48-entry load queue and the 192-entry ROB count modulo 48 and 192. Of two
live values, the smaller index is older when the wrap bits are equal and the
larger index is older when they differ. Live values never span more than one
lap, so the rule is exact. ``els_pkg`` gives the compare (``rob_older``,
``lq_older``, ``sq_older``), the modulo step (``lq_add``, ``sq_add``) and the
distance (``lq_distance``, ``sq_distance``).

After reset both queues are empty, their heads and tails are index 0 with
wrap bit 0, and the core's ROB is expected to start at the same value.

3. Ports
========

The port types are packed structs of ``els_pkg``. Arrays are indexed by pipe
or port number. The table lists the ports of els_top.

===================================== === ========================================= ====================================
Port                                  Dir Type                                      Purpose
===================================== === ========================================= ====================================
``clk_i``                             in  logic                                     core clock
``rst_ni``                            in  logic                                     asynchronous reset, active low
``core_els_dispatch_i``               in  ``dispatch_group_t``                      dispatch group, W slots
``els_core_dispatch_status_o``        out ``dispatch_status_t``                     free entries, tails, dispatch block
``core_els_load_issue_i``             in  ``load_issue_t [LOAD_PIPES]``             load issue per load pipe
``els_core_load_issue_allowed_o``     out ``logic [LOAD_PIPES]``                    issue allowed per load pipe
``core_els_store_issue_i``            in  ``store_issue_t [STORE_PIPES]``           store-address issue per pipe
``els_core_store_issue_allowed_o``    out ``logic [STORE_PIPES]``                   issue allowed per store-address pipe
``core_els_store_data_i``             in  ``store_data_issue_t [STORE_DATA_PORTS]`` store data per port
``els_core_writeback_o``              out ``writeback_t [LOAD_PIPES]``              load results per load pipe
``els_core_address_completion_o``     out ``address_completion_t [STORE_PIPES]``    store address halves
``els_core_data_completion_o``        out ``data_completion_t [STORE_DATA_PORTS]``  store data halves
``core_els_commit_i``                 in  ``commit_t``                              retiring counts and ROB head
``els_core_commit_limit_o``           out ``commit_limit_t``                        oldest operation that may not commit
``els_core_head_performing_o``        out logic                                     irrevocable access at the ROB head
``core_els_kill_i``                   in  ``kill_t``                                kill and flush
``els_core_replay_o``                 out ``replay_t``                              load to refetch
``els_memory_load_request_o``         out ``load_request_t [LOAD_PIPES]``           load lookups
``memory_els_load_response_i``        in  ``load_response_t [LOAD_PIPES]``          load results from the memory side
``els_memory_translation_request_o``  out ``translation_request_t [STORE_PIPES]``   store translations
``memory_els_translation_response_i`` in  ``translation_response_t [STORE_PIPES]``  translation results
``memory_els_wake_i``                 in  ``wake_t``                                fills and TLB refills done
``memory_els_line_loss_i``            in  ``line_loss_t``                           line lost by the hart
``els_memory_drain_o``                out ``drain_t``                               committed store to the cache
``memory_els_drain_ready_i``          in  logic                                     drain accepted
``els_memory_nonspec_request_o``      out ``nonspec_request_t``                     non-speculative access
``memory_els_nonspec_ready_i``        in  logic                                     non-speculative request accepted
``memory_els_nonspec_response_i``     in  ``nonspec_response_t``                    non-speculative result
``els_memory_reservation_hold_o``     out ``reservation_hold_t``                    defer probes of the reserved line
``csr_els_request_i``                 in  ``csr_request_t``                         register request
``els_csr_ready_o``                   out logic                                     register request accepted
``els_csr_response_o``                out ``csr_response_t``                        register read data
===================================== === ========================================= ====================================

3.1 Dispatch
------------

A group is presented in cycle *a*, slot 0 oldest. The table lists the fields
of one slot (``dispatch_slot_t``).

================ ========= ==================================================================
Field            Width     Meaning
================ ========= ==================================================================
``valid``        1         slot holds a memory operation
``kind``         3         load, store, fence, AMO, LR, SC (``kind_e``)
``size``         2         byte, half, word, double (``size_e``)
``sign_extend``  1         load result is sign-extended
``fp_word``      1         single-precision FP load, result is NaN-boxed
``rob``          ``rob_t`` ROB index of the operation
``destination``  9 / 8 (3) physical register written by a load, LR, SC or AMO
``pc_hash``      10        hash of the PC, indexes the load-wait table
``predecessor``  4         fence predecessor set (i, o, r, w from bit 3 down)
``successor``    4         fence successor set, same order
``amo_function`` 4         swap, add, xor, and, or, min, max, minu, maxu (``amo_function_e``)
``aq``, ``rl``   1 each    acquire and release bits of an AMO, LR or SC
================ ========= ==================================================================

In cycle *a* each load, fence, AMO, LR and SC takes the next load-queue entry
and each store, AMO and SC takes the next store-queue entry, in slot order.
A slot's load-queue index is the load tail plus the number of older slots of
its group that take a load-queue entry, and its store-queue index is found
the same way. The core presents FENCE.TSO as a fence with rw in both sets
and FENCE.I as a fence with iorw in both sets.

The group is accepted when it is presented and is dropped when a kill or
flush is presented in the same cycle. The core must not present a group
that needs more entries of a queue than its free count, nor any group while
``block`` is high. The block also drops such a group, and the testbench
checker flags it.

The dispatch status (``dispatch_status_t``) comes from flops and describes
the next cycle. The table lists its fields.

=============== ========= =============================================
Field           Width     Meaning
=============== ========= =============================================
``free_loads``  8 / 6 (3) free load-queue entries
``free_stores`` 7 / 6 (2) free store-queue entries
``load_tail``   ``lq_t``  index taken by the next load-queue operation
``store_tail``  ``sq_t``  index taken by the next store-queue operation
``block``       1         no group may be presented
=============== ========= =============================================

The free counts may lag the queues by up to three cycles and never exceed the
free entries. A group accepted in cycle *a* is counted in the status of
cycle *a+1*.

3.2 Issue
---------

A load issue is presented in L1, a store-address issue in S1 and a store
data write in the cycle it is presented. The tables list their fields.

============= ==================== =============================
Field         Width                Meaning
============= ==================== =============================
``valid``     1                    issue in this cycle
``index``     ``lq_t`` or ``sq_t`` queue index given at dispatch
``base``      64                   base register value
``immediate`` 12                   signed offset
============= ==================== =============================

================ ======== =========================================
Store data field Width    Meaning
================ ======== =========================================
``valid``        1        data write in this cycle
``index``        ``sq_t`` store-queue index of the store, AMO or SC
``data``         64       source register value, low bytes used
================ ======== =========================================

Each load pipe and store-address pipe takes one issue per cycle, and each
store-data port one write per cycle. ``els_core_load_issue_allowed_o[p]``
high in cycle *t* permits an issue on pipe *p* in cycle *t+1*, and the same
holds for the store-address pipes. Only the last pipe of each kind ever
lowers it, for one cycle per slot that the block takes for a replay, a
parked store or a sequencer result. The other pipes are always allowed
outside reset. An issue presented while it is not allowed is lost and
flagged by the checker. The core issues each load and store address once.
Parked loads and stores are issued again by the block itself.

Store data may arrive before, in or after the S3 cycle of its store. An AMO
or SC needs both its address issue and its data write.

3.3 Writeback and completions
-----------------------------

Writebacks and completions come from flops, one per pipe or port per cycle,
and have no flow control. The tables list their fields.

=============== ========= ============================================================
Writeback field Width     Meaning
=============== ========= ============================================================
``valid``       1         result in this cycle
``destination`` 9 / 8 (3) physical register
``data``        64        result, extended or NaN-boxed
``rob``         ``rob_t`` ROB index
``exception``   2         none, misaligned, page fault, access fault (``exception_e``)
``address``     64        faulting virtual address, valid with an exception
=============== ========= ============================================================

================ ========= =================================================
Completion field Width     Meaning
================ ========= =================================================
``valid``        1         completion in this cycle
``rob``          ``rob_t`` ROB index
``exception``    2         address completion only, as for the writeback
``address``      64        address completion only, faulting virtual address
================ ========= =================================================

A load, LR or I/O load completes with its writeback. A store completes when
both its address completion and its data completion have arrived, in any
order and possibly in one cycle. The address half leaves from S4, after the
store's violation check. The data half leaves in the cycle after its data
write. An AMO or SC sends both halves and then a writeback with its result,
and the writeback is always the last of the three. A fence has no
completion. The core treats it as complete at dispatch, and the commit
limit holds it until it has performed.

A writeback or completion is never sent for an operation squashed by a kill
presented in an earlier cycle. One leaving in the cycle of a kill that
squashes it must be dropped by the core.

3.4 Commit, commit limit and head performing
--------------------------------------------

The commit port (``commit_t``) is presented every cycle. ``loads`` counts the
retiring operations that hold a load-queue entry (loads, fences, AMOs, LR,
SC) and ``stores`` counts retiring plain stores, at most W each. ``head`` is
the ROB index of the oldest operation not retiring in this cycle. AMO and SC
store-queue entries are released by the sequencer and are not counted in
``stores``.

The commit limit (``commit_limit_t``) is registered. When ``valid`` is high,
the core must not retire the operation at ``rob`` or any younger memory
operation in the next cycle. When it is low, every completed memory
operation may retire. Section 5.3 defines the limit.

``els_core_head_performing_o`` is registered. It rises in the cycle after the
memory side accepts the first request of an AMO, LR, SC or I/O load and
falls in the cycle after the operation retires, or after the flush that
squashes it following a fault answer (section 6). While it is high the core
must not flush for an interrupt.

3.5 Kill, flush and replay
--------------------------

A kill (``kill_t``) with ``valid`` high squashes every uncommitted operation
younger than ``rob``, and the operation at ``rob`` too when ``inclusive`` is
high. ``flush`` squashes every uncommitted operation, whatever ``valid`` and
``rob`` hold. Neither squashes committed stores or an irrevocable operation
(section 6). The core may present a kill in any cycle, including the cycles
in which ``block`` is high.

The replay output (``replay_t``) is registered. It names the ROB index of a
load to refetch and its cause (store-load or ordering). The core answers
with an inclusive kill at that load, at any later cycle. The block keeps the
load from committing until that kill, or any kill or flush that squashes the
load, has arrived. While a replay is outstanding, a replay is sent only for
a load older than it.

3.6 Load requests and responses
-------------------------------

A load request is registered at the end of L1 and is valid during L2. The
memory side answers in the same cycle (L2), and the block registers the
response into L3. The table lists the response fields.

=========== ========= ========================================================================
Field       Width     Meaning
=========== ========= ========================================================================
``valid``   1         answers the request of this cycle
``result``  3         hit, miss, TLB miss, retry, page fault, access fault (``load_result_e``)
``handle``  4 / 3 (1) miss handle, valid with a miss
``address`` 48 (8)    physical address, valid with hit, miss or retry
``io``      1         the address is in an I/O region
``data``    64        the aligned 8-byte word holding the access, valid with a hit
=========== ========= ========================================================================

The request holds the virtual address and size. A request for an I/O
address must not touch the device. The memory side answers it with ``io``
high and any result other than a fault, and the block then hands the load
to the atomic sequencer. A response presented in cycle *t* must reflect
every line loss presented in cycles up to *t*. A load that misses is later
reissued by the block, and the memory side is expected to hit or to name a
handle again.

3.7 Store translation
---------------------

A store translation request (``translation_request_t``: valid, virtual
address, size) is registered at the end of S1. The response is presented in
S2 and carries ``valid``, ``result`` (hit, miss, page fault, access fault),
the physical address and ``io``. The memory side answers every request in
S2 and checks write permission.

3.8 Wake events and line loss
-----------------------------

``memory_els_wake_i.fill`` has one bit per miss handle, high in the cycle the
fill of that handle is done, and ``refill`` is high in the cycle a TLB
refill is done. Several may be high in one cycle.

``memory_els_line_loss_i`` carries one line address (physical address bits
[``PADDR_W``-1:6]) per cycle. The memory side sends a loss for every line
that leaves the hart's cache or loses write permission to another agent,
whatever the reason. A store accepted on the drain port, an unlocking write
and a successful conditional write leave their line in the hart's cache
with write permission, so a later write of that line by another agent is
always presented as a loss. A load that forwarded from its own store relies
on this loss when the store has drained and the load is not yet bound.

3.9 Drain
---------

The drain port sends committed stores in program order, one per cycle, with
valid and ready. ``els_memory_drain_o`` holds the store's physical address,
its data in the byte lanes of the 8-byte word, the byte mask and ``io``. A
store is accepted in a cycle where ``valid`` and ``memory_els_drain_ready_i``
are both high, which is the point at which it becomes visible to other
harts. The request stays unchanged until accepted.

3.10 Non-speculative port and reservation hold
----------------------------------------------

The non-speculative port carries the accesses of the atomic sequencer. The
table lists the request fields.

=========== ====== ==================================================================
Field       Width  Meaning
=========== ====== ==================================================================
``valid``   1      request presented
``kind``    3      locked read, unlocking write, LR read, conditional write, I/O read
``address`` 48 (8) physical address
``size``    2      access size
``data``    64     write data in byte lanes, for writes
=========== ====== ==================================================================

A request is accepted in a cycle where ``valid`` and
``memory_els_nonspec_ready_i`` are both high, and it stays unchanged until
then. At most one request is outstanding. The memory side answers each with
one response (valid, data in byte lanes, success, fault) in a later cycle.
``success`` is meaningful for a conditional write only. ``fault`` raises an
access fault on the operation and means that the memory side performed
nothing for the request: it writes nothing, sets no reservation and keeps
no lock for it. The memory side keeps the line of a locked read from other
agents until its unlocking write.

``els_memory_reservation_hold_o`` is registered. It is valid from the cycle
after an LR read is accepted for 64 cycles, and falls in the cycle after the
reservation is cleared if that comes first. It names the reserved line. The
memory side should defer probes of that line from the cycle it accepts the
LR read, one cycle before the output rises, and then while the output is
valid. A fault answer to the LR read clears the reservation, and the hold
falls in the cycle after that answer.

3.11 Register port
------------------

The register port follows the protocol of Eindhoven-BRU. A request
(``csr_request_t``: valid, write, address, write_data) is accepted in a cycle
where ``els_csr_ready_o`` is high, which is every cycle after reset. A read
returns its data in the next cycle on ``els_csr_response_o`` (valid, data).
Section 11 gives the registers.

4. Pipelines
============

4.1 Load pipe
-------------

The table follows a load issued into L1.

===== ===== ============================================================================
Cycle Stage Work
===== ===== ============================================================================
*i*   L1    base + immediate, misalignment check, entry read, request registered
*i+1* L2    memory-side lookup, store-queue search, older unknown store address
*i+2* L3    response registered, address confirm, data merge, align, extend, entry write
*i+3*       writeback leaves the block
===== ===== ============================================================================

The store-queue search in L2 looks among the stores older than the load
(those before its store boundary, committed ones included) for the youngest
whose address bits [11:3] match and whose byte mask overlaps the load's. It
sees the addresses written by every store pipe's S3 in the same cycle. In
L3 the full physical address of the picked store is compared. The load
forwards when the addresses match, the store covers every byte of the load,
its data is present, it is not an AMO or SC and forwarding is enabled.
Otherwise it takes the cache data, unless one of the park conditions below
holds. A load records the store it forwarded from.

A load parks in its entry instead of writing back in the cases of the table.
It is woken by the listed event and issued again through the last load
pipe.

====================== ================================================================================================ ==============================================
Condition (``park_e``) Cause                                                                                            Wake
====================== ================================================================================================ ==============================================
``PARK_FILL``          cache miss                                                                                       fill done for its handle
``PARK_REFILL``        TLB miss                                                                                         any TLB refill done
``PARK_RETRY``         memory side said retry                                                                           any fill done, or 16 cycles
``PARK_STORE_DRAIN``   picked store covers some bytes, another page or word, is an AMO or SC, or forwarding is disabled that store has drained
``PARK_STORE_DATA``    picked store has no data yet                                                                     that store's data is written or it has drained
``PARK_ADDRESSES``     an older store address is unknown and the wait-table bit is set, or speculation is disabled      every older store address is known
``PARK_SEQUENCER``     LR, or ``io`` high on a load                                                                     performed by the atomic sequencer
====================== ================================================================================================ ==============================================

When several conditions hold, the first of this order applies: no response
(retry), TLB miss, I/O or LR (sequencer), unknown older store address,
picked store that cannot forward (drain, then data), then the cache result.
A load that can forward does not park on a miss.

A fill or refill presented in the L2 or L3 cycle of the load that parks on
it wakes the load, so such a wake is never lost. The store conditions are
levels and cannot be missed. A load parked on store data is woken by that
store's drain as well, because a younger store can take the entry and clear
its data before the load issues. The replay scheduler issues the oldest woken
load into the last load pipe's L1 and lowers that pipe's issue allowed in
the cycle before. A result of the atomic sequencer takes the same slot and
goes first.

A woken load enters L1 no later than ``LOAD_QUEUE_ENTRIES`` + 3 cycles (7 in
the formal build) after the cycle in which its wake event is presented, its
store condition first holds or it parks together with its event. The bound
assumes that no kill or flush, no second sequencer result and no second
issue of an older load fall in that time, and it is counted again from any
of them.

4.2 Store-address pipe and store data
-------------------------------------

The table follows a store address issued into S1.

===== ===== ========================================================================================
Cycle Stage Work
===== ===== ========================================================================================
*s*   S1    base + immediate, misalignment check, translation request registered
*s+1* S2    translation
*s+2* S3    address and byte mask written into the entry, violation search
*s+3* S4    violation pick, replay and wait-table training registered, address completion registered
*s+4*       replay and address completion leave the block
===== ===== ========================================================================================

The violation search covers every load-kind entry from the store's load
boundary on that has performed, and every load in a load pipe's L3 that
performs in that cycle, with overlapping bytes in the same 8-byte word and
a forward source older than the store or none. Each such load read a stale
value. The oldest one is replayed (cause store-load), and the load-wait
table bit of its PC hash is set when that replay is sent. A pick that
section 3.5 does not send sets no bit.

A store whose translation misses writes nothing in S3 and parks on the next
TLB refill, with the wake rule of loads. The store replay scheduler issues
it again through the last store-address pipe, lowering that pipe's issue
allowed in the cycle before. Its address completion leaves only after the
issue that translates.

A store-data write lands in the entry at the end of its cycle, wakes the
loads waiting for it and leaves as a data completion in the next cycle.

4.3 Drain
---------

Committed stores drain in order, one per cycle. A store leaves the queue in
the cycle it is accepted, and stays searchable for forwarding until then.
A store with an exception never commits, so it never drains.

4.4 Line loss
-------------

The table follows a line loss presented in cycle *c*.

===== =========================================================================================
Cycle Work
===== =========================================================================================
*c*   line compared with every entry and with each load pipe's L3 load that performs
*c+1* oldest ordering predecessor of the line, and the performed matching loads younger than it
*c+2* that mask joins the violation masks in the one oldest pick, replay registered
*c+3* replay leaves the block (cause ordering)
===== =========================================================================================

A loss also clears a reservation of the same line.

4.5 Visible latencies
---------------------

The testbench measures the figures in the table.

========================================== ===================================
Figure                                     Cycles
========================================== ===================================
Load hit or forward, L1 to writeback       3
Store address S1 to store-load replay out  4
Store address S1 to address completion out 4
Store data write to data completion out    1
Line loss to ordering replay out           3
Kill to ``block`` low                      at most 3 (high in *k+1* and *k+2*)
========================================== ===================================

Every load pipe, store-address pipe and store-data port takes one operation
per cycle while loads hit, W operations are dispatched per cycle while
entries are free, and one store drains per cycle.

5. Memory ordering
==================

5.1 Barriers
------------

A barrier is a fence with r or i in its successor set (FENCE.TSO and
FENCE.I included), or any AMO, LR or SC. A fence performs at the end of the
first cycle that starts with every older load-queue entry performed and,
with w or o in its predecessor set, every older store drained, so each fence
of a chain takes one cycle more than the one before it. A fence with neither r nor i in its successor set performs
at dispatch. An AMO, LR or SC performs when the sequencer delivers its
result, which is never before the older stores have drained.

5.2 Binding
-----------

The ordering predecessors of a load B with respect to line X are its older
load-queue entries that have not performed and are a barrier, a load whose
address is not yet known, or a load of line X. B is bound when it has
performed and has no ordering predecessor left. Only a bound load may
commit. A loss of line X replays the oldest performed load of X that still
has an ordering predecessor, and the core's kill refetches every younger
operation with it.

5.3 Commit limit
----------------

The commit limit is the ROB index of the oldest load-queue entry in the
union of:

* the entries that have not performed (barriers as in section 5.1),
* the candidate mask of every violation search in its S4 cycle,
* the performed loads of a lost line in cycle *c+1*, and those of them
  that still have an ordering predecessor in cycle *c+2*,
* the load of an outstanding replay, until a kill that squashes it.

The limit is valid when the union is not empty. It is registered, so it
holds back commits from the cycle after the state that set it. An entry
with an exception counts as performed.

5.4 Further ordering rules
--------------------------

The rules below complete sections 5.1 to 5.3. They were settled with the
ordering models of ``doc/models.rst``, whose counterexamples MC-1 to MC-5
show what breaks without them.

* The memory side presents a line loss no later than the cycle in which the
  line leaves the hart's cache or loses write permission.
* A load whose translation missed has no physical address yet and is an
  ordering predecessor for every line.
* Stage *c+1* of a line loss reads the load-queue entries as they were
  registered at the end of cycle *c*. A load whose L3 wrote its entry in
  cycle *c* counts as performed, which is safe because its response was
  presented before the loss.
* The wake events of a load's L2 cycle are compared when it parks in L3,
  together with those of the L3 cycle (MC-1).
* A load in L2 sees the addresses that the store pipes write in S3 of the
  same cycle (MC-3), and a load in L3 takes part in the violation search of
  a store in S3 and in the compare of a line loss in cycle *c* (MC-4).
* The replay scheduler issues a parked load only in a cycle whose issue
  allowed it lowered in the cycle before.
* One replay is outstanding at a time. An older pick replaces it, and a
  younger one is covered by its kill. The outstanding load holds the commit
  limit until a kill squashes it (MC-2).
* The forward source of a load is kept as a store-queue index with its wrap
  bit and compared with a store pair by pair. A source that has drained is
  older than every store in the queue (MC-5).
* LR reads its line with write permission, so that the reservation hold can
  keep the line until the SC. The kill that answers a replay keeps the
  reservation. An SC, a loss of the reserved line and a flush clear it.

6. Atomic sequencer
===================

The sequencer performs AMOs, LR, SC and I/O loads one at a time. An
operation starts when it is the oldest load-queue entry, its ROB index is
the commit port's ``head``, every older store has drained and, for an AMO or
SC, its address and data are in. The table lists the requests it sends.

============================================== ================================= ===========================================================================
Operation                                      Requests                          Result
============================================== ================================= ===========================================================================
AMO                                            locked read, then unlocking write old value, sign-extended from 32 bits for a word operation, whatever
                                                                                 ``sign_extend`` holds
LR                                             LR read, sets the reservation     value read, sign-extended from 32 bits for a word operation, whatever
                                                                                 ``sign_extend`` holds
SC, reservation valid and covering the address conditional write                 0 on success, 1 on failure
SC, no valid reservation                       none                              1
I/O load                                       I/O read                          value read, extended as ``sign_extend`` gives
============================================== ================================= ===========================================================================

The unlocking write of an AMO is sent two cycles after the read data
arrives. An AMO or SC store-queue entry is released when its write is
accepted. The released entry can still be found by the store-queue search
for up to two cycles after the acceptance, and a load that parks on it is
woken. An SC without a valid reservation sends no request, and its
store-queue entry is released at the end of the cycle after the sequencer
starts it. Any SC clears the reservation, as do a line loss of the reserved
line and a flush that cancels no accepted access. A flush in the cycle in
which the LR read is accepted keeps the reservation. An SC that starts in
the cycle of a loss of its reserved line still sends its conditional write,
which the memory side fails. The result enters the last load pipe's L1 and leaves through its
writeback three cycles later.

Once the memory side accepts the first request of an operation, the
operation is irrevocable: it finishes and writes back, and no kill or flush
squashes it. A fault answer ends the operation with an access fault and no
further request. It stays irrevocable until the cycle of its writeback, and
from that cycle on a kill or flush that covers it squashes it like any
other operation, so the core's flush for the trap removes it. A flush before acceptance cancels it, and it starts again when
it is redispatched. An AMO, LR or SC whose address has an exception, or to
an I/O address, sends no request and writes back with the exception (an
access fault for the I/O case). An LR whose address has an exception writes
back from its own load pipe at L1+3.

7. Kill and flush
=================

A kill or flush presented in cycle *k* squashes the entries and pipe stages
it covers at the end of *k*. The load and store tails roll back to the
oldest squashed entry in *k+2*. ``block`` is high in *k+1* and *k+2*, and the
free counts then follow the rule of section 3.1. A second kill extends this. A group
presented in *k* is dropped. A replay of a load squashed by a kill in its
register cycle is dropped. Squashed operations never write back, complete
or reach the memory side after *k*, except an irrevocable one, which the
kill leaves in place. A flush also cancels the sequencer before acceptance
and clears the reservation.

8. Exceptions
=============

An access that is not naturally aligned raises a misaligned exception. A
page or access fault comes from the memory side. In every case the
operation completes with the exception and its virtual address (writeback
for loads and LR, address completion for stores, AMO and SC), writes
nothing to memory and counts as performed. The ROB traps if it reaches
commit. Loads younger than a store with an exception do not forward from
it.

9. Reset
========

While ``rst_ni`` is low, and for two clock edges after it rises, the block
is in reset: ``free_loads`` and ``free_stores`` are 0, ``block`` is high,
every issue allowed is low and ``els_csr_ready_o`` is low. No valid output
is high, and every input is ignored. The first cycle after that accepts a
full group and a register access, and every issue allowed is high in it, so
the operations of that group can issue on every pipe and store-data port in
the next cycle. After reset the queues are empty with tails at index 0, the
load-wait table is clear, the reservation is invalid, the registers hold
their reset values and the cycle counter of the load-wait clear is 0.

A reset of the block alone loses every operation in it, committed stores
not yet drained included. It must therefore come with a reset or flush of
the core and must not be applied while the drain port has a store pending
that software relies on.

10. Meeting rules
=================

The table lists what happens where two requests meet.

===================================================== ===================================================
Case                                                  Outcome
===================================================== ===================================================
Load in L2 and store S3 on one word                   the search sees the store's address
Line loss and a hit for that line in one cycle        the hit is after the loss, no replay for it
Wake event and parking of a load waiting for it       the load is woken
Kill and replay of one load                           the replay is dropped
Store S4 and its own data write in one cycle          each half completes on its own port
CSR write and an operation in one cycle               the operation sees the old value
Two violations or a violation and a line loss         one replay for the oldest load
Replay younger than an outstanding replay             not sent
Sequencer result and woken load for the last pipe     sequencer first
Core issue into a slot taken by the block             the block's slot wins, checker flags it
Kill and dispatch group in one cycle                  the group is dropped
Commit and kill in one cycle                          both applied, commits only free older entries
Drain acceptance and kill in one cycle                the store drains, kills never reach it
Data write and L3 read of the same store              the load parks on data and wakes next cycle
Store S3 write and fill wake for a parked load        independent
Line loss on a line with a pending locked read        the memory side holds the line, no loss arrives
Flush after the sequencer's first request is accepted the operation finishes, the flush squashes the rest
Kill or flush in the cycle of a first acceptance      the operation is irrevocable and finishes
===================================================== ===================================================

11. Register map
================

Registers are 64 bits wide at 8-byte aligned addresses on a 12-bit byte
address. One request is accepted per cycle. A write takes effect at the end
of its cycle. Addresses not in the map read 0 and ignore writes. Counters
can be written, which loads them. Each counter counts its events one cycle
after they happen, in the stage that the table names. The table lists the
registers.

======= ==================== ====== =========================================== ==============================================
Address Name                 Access Contents                                    Stage of the event
======= ==================== ====== =========================================== ==============================================
0x000   ``CONTROL``          RW     configuration fields below
0x100   ``LOADS``            RW     load writebacks from the load pipes         L3
0x108   ``STORES``           RW     stores accepted by the drain port           drain acceptance
0x110   ``FORWARDS``         RW     load writebacks with forwarded data         L3
0x118   ``VIOLATIONS``       RW     store-load replays sent                     S4 (violation pick)
0x120   ``ORDERING_REPLAYS`` RW     ordering replays sent                       *c+2* of the line loss (pick)
0x128   ``MISS_PARKS``       RW     loads parked on a cache miss                L3
0x130   ``TLB_PARKS``        RW     loads and stores parked on a TLB miss       L3 for a load, S3 for a store
0x138   ``PARTIAL_PARKS``    RW     loads parked on a store that cannot forward L3
0x140   ``WAIT_PARKS``       RW     loads parked on unknown store addresses     L3
0x148   ``AMOS``             RW     AMOs performed                              acceptance of the unlocking write
0x150   ``SC_FAILURES``      RW     SC that failed                              sequencer start with no valid reservation, or
                                                                                the answer of a failed conditional write
0x158   ``LINE_LOSSES``      RW     line losses presented                       *c* of the line loss
======= ==================== ====== =========================================== ==============================================

An event of an operation that a kill or flush squashes in the cycle of the
event is not counted. A sequencer result in L3 whose operation is still
irrevocable (section 6) is not squashed, so it is counted. Stores at the drain port, AMO writes and conditional-write
answers belong to operations that can no longer be squashed, and a line loss
belongs to no operation.

The fields of ``CONTROL`` are listed in the table below.

==== ====================== ===== ==============================================
Bits Field                  Reset Meaning
==== ====================== ===== ==============================================
0    ``SPECULATION_ENABLE`` 1     loads may run ahead of unknown store addresses
1    ``FORWARD_ENABLE``     1     loads may take data from older stores
12:8 ``CLEAR_INTERVAL``     16    the load-wait table clears every 2^N cycles
==== ====================== ===== ==============================================

The load-wait table clears in every cycle in which the low N bits of a free
running 32-bit cycle counter are zero, so N = 0 clears it in every cycle.
``SPECULATION_ENABLE`` and ``FORWARD_ENABLE`` act on a load with the values
held in its L3 cycle.
With forwarding disabled, a load that would forward parks until the store
has drained.
