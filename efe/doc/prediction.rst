.. ===========================================================================
.. prediction.rst : prediction pipeline and predictor tables
.. ===========================================================================

=================================
Eindhoven-FE branch prediction
=================================

1. Design
=========

The prediction pipeline (``efe_predict``) produces one fetch block per cycle
in three stages. P0 chooses the block's start PC and addresses every table,
P1 reads the tables and compares tags, and P2 forms the block, checks it
against the choice that P0 made for its successor, writes it into the FTQ and
updates the speculative history and return stack. The block target buffer
(``efe_btb``), the direction predictor (``efe_direction``) and the target
predictors (``efe_target``) sit under ``efe_predict``. Training
(``efe_train``) takes committed FTQ entries one per cycle and writes the
tables through ``efe_predict``.

Every table that training writes is a one-read one-write RAM or flops, so a
training write never takes a prediction read. A lookup always reads with
addresses set in P0 and uses the data in P1. When the pipeline holds, the
rows of the block in P1 are read again in every held cycle. A read of a row
that training writes in the same cycle returns the row being written, which
is forwarded from a register beside the RAM.

The notation is as follows. ``s`` is the block's start address
(``VA_BITS`` bits, bit 0 always zero), ``s[a:b]`` a bit range of it,
``WS`` = log2(``WINDOW_BYTES``), ``^`` bitwise exclusive OR, and ``{a, b}``
concatenation with ``a`` in the upper bits. A block's slots are numbered in
program order. Slot offsets are half-word offsets in the block's aligned
fetch window (``offset_t``).

2. Speculative history
======================

2.1 Global history
------------------

The global history is a circular buffer of ``GLOBAL_HISTORY_BITS`` bits with
a pointer to its newest bit. ``h[0]`` is the newest bit and ``h[i]`` the bit
``i`` places older. Shifting in a bit ``b`` advances the pointer by one and
writes ``b`` there. In P2, each conditional branch slot that the block covers
shifts in its predicted direction, in slot order: slot 0 when valid and
conditional, then slot 1 when valid and conditional and slot 0 is not
predicted taken. A block therefore shifts in zero, one or two bits. A block
predicted while the clear walk runs, or with a flagged (non-canonical) start,
shifts in nothing.

The history used by a block's lookup is the history when the block enters
P0. It includes every block that has left P2 and none of the blocks still in
P1 and P2. After an override the restarted block sees the overriding block's
bits, and after a restart it sees the rebuilt history of section 2.4.

2.2 Folded histories
--------------------

A fold of length ``L`` and width ``W`` is the ``W``-bit value whose bit ``j``
is the exclusive OR of every ``h[i]`` with ``0 <= i < L`` and
``i mod W = j``. Each fold is kept in a register and updated at every shift of
a bit ``b`` as

#. rotate left by one (bit ``W``-1 moves to bit 0),
#. bit 0 ^= ``b``,
#. bit ``L mod W`` ^= the old ``h[L-1]`` (the bit leaving the window).

A block that shifts in two bits applies the step twice, the second time with
the old ``h[L-2]`` as the leaving bit. The table lists the folds. ``L_t`` is
``TAGGED_HISTORY[t]``, ``I`` = log2(``TAGGED_ENTRIES``) and ``K`` =
``TAGGED_TAG_W``.

======================= ================ ========== ==============================
Fold                    Length           Width      Use
======================= ================ ========== ==============================
``index_fold[t]``       ``L_t``          ``I``      index of tagged table ``t``
``tag_fold[t]``         ``L_t``          ``K``      tag of tagged table ``t``
``tag_fold_short[t]``   ``L_t``          ``K``-1    tag of tagged table ``t``
``record_fold``         min(32, G/2)     10         branch record folded history
======================= ================ ========== ==============================

``G`` is ``GLOBAL_HISTORY_BITS``. The record fold length is 32 in the large
and small builds and 8 in the formal build. All folds and the buffer are zero
after reset.

2.3 Path history
----------------

The path history is 16 bits, zero after reset. A block predicted to end
taken (any kind) updates it in P2 to ``{path[14:0], 0} ^ next[16:1]``, where
``next`` is the block's predicted next PC and address bits past ``VA_BITS``-1
read as zero. A block that does not end taken leaves it unchanged.

2.4 Restart
-----------

A restart (``restart_t``) from the FTQ drops P0 to P2 and starts P0 at its PC
in the same cycle. With ``restore`` set, the state saved with the named block
is loaded and then updated, in program order, by

#. each valid conditional slot of the block with an offset below
   ``named_offset``, shifting in its recorded direction and stopping after
   the first one recorded taken,
#. the named instruction, unless ``inclusive`` is set or ``named`` is clear:
   a conditional branch shifts in ``taken``; any kind with ``taken`` set
   updates the path history with the restart PC as ``next``; a call pushes
   ``named_pc`` plus 2 (``compressed``) or 4; a return pops.

The saved state carries, for each fold, the three bits that the fold would
lose in the next three shifts, so the rebuild reads nothing from the buffer.
With ``restore`` clear the current state is kept. The rebuilt history is the
one used by the lookup of the restart's own block in P0.

3. Direction predictor
======================

The direction predictor gives a direction and a confidence for each of the
two branch slots of a block. It has one bimodal table and ``TAGGED_TABLES``
tagged tables. The table lists its sizes.

==================== ============ ============ ========= ========================
Parameter            Large        Small        Formal    Symbol
==================== ============ ============ ========= ========================
Bimodal rows         4096         2048         8         2^B
Tagged tables        4            4            1         T
Tagged rows          1024         512          4         2^I
Tag width            10           9            4         K
History lengths      8 16 32 64   8 16 32 64   4         L_t
==================== ============ ============ ========= ========================

3.1 Rows
--------

A bimodal row holds one 2-bit counter per slot. A tagged row holds a valid
bit, a ``K``-bit tag and one 3-bit counter per slot. Each tagged row also has
one useful bit per slot, kept in flops because the periodic reset of
section 3.4 clears all of them in one cycle. The useful bits are zero after
reset. Counters are unsigned. A 2-bit
counter predicts taken at 2 or 3 and is weak at 1 or 2. A 3-bit counter
predicts taken at 4 to 7 and is weak at 3 or 4.

3.2 Index and tag
-----------------

The rows of a block are chosen from its start address and the folds in P0.

============================ ====================================================
Value                        Definition
============================ ====================================================
bimodal index                ``s[B:1]``
index of table ``t``         ``s[I:1] ^ s[2I:I+1] ^ index_fold[t]``
tag of table ``t``           ``s[K:1] ^ tag_fold[t] ^ {tag_fold_short[t], 0}``
============================ ====================================================

3.3 Provider, alternate and confidence
--------------------------------------

A tagged table hits when tagged tables are enabled, its row is valid, its
tag equals the block's tag for that table.
The provider is the hitting table with the longest history, or the bimodal
table when none hits. The alternate is the hitting table with the next
longer history below the provider, or the bimodal table, which is also the
alternate of a bimodal provider. Both slots take the
same provider. A slot's direction is the provider's counter for the slot,
and its confidence is low when that counter is weak.

3.4 Update
----------

Training updates the direction predictor once per committed block. Slot
``s`` of the update is the ``s``-th control transfer of the committed block.
It has an outcome when that transfer is a conditional branch, and the outcome
is its final direction. The predicted direction of slot ``s`` is recomputed
from the stored provider and counters. Every value read at prediction comes
from the FTQ entry, and no row is read at training. The rules apply in one
cycle.

#. Provider bimodal: each slot with an outcome steps its counter by one
   toward the outcome, saturating at 0 and 3. The row is written with both
   counters only when one of them changed.
#. Provider tagged table ``p`` (tagged tables enabled at training): each slot
   with an outcome steps its counter toward the outcome, saturating at 0 and
   7, and the row is written with valid set, the stored tag and both counters
   only when one changed. For each slot with an outcome whose provider
   direction differs from the alternate direction, the useful bit is set when
   the provider direction equals the outcome and cleared otherwise.
#. Allocation (tagged tables enabled at training): when at least one slot
   with an outcome was mispredicted, one row is allocated in the shortest
   table longer than the provider whose row read at prediction had both
   useful bits clear. It is written valid, with that table's tag of the block,
   and with counter 4 for a slot with outcome taken and 3 for every other
   slot. Its useful bits are cleared.
#. Failed allocation: when a mispredicted block has a longer table but none
   was free, an 8-bit counter (zero after reset) is incremented. The failure
   that wraps it from 255 to 0 clears every useful bit of every table in the
   same cycle, and this clear wins over a useful bit that rule 2 would write
   in that cycle.

The bimodal table is not updated when a tagged table provided. With tagged
tables disabled at prediction the provider is bimodal, and with them
disabled at training rules 2 to 4 do nothing.

3.5 Ports and timing
--------------------

The table lists the ports of ``efe_direction``. Types are in
``efe_predict_pkg``.

=========================== ===== ========================= ==========================================
Port                        Dir   Type                      Meaning
=========================== ===== ========================= ==========================================
``tagged_enable_i``         in    logic                     tagged tables enabled
``advance_i``               in    logic                     P0 moves to P1 and P1 to P2 at the edge
``hold_i``                  in    logic                     the block in P2 stays there at the edge
``lookup_pc_p0_i``          in    ``vpc_t``                 start PC of the block in P0
``lookup_history_p0_i``     in    ``direction_history_t``   folds of the block in P0
``direction_slot_p2_o``     out   ``direction_slot_t`` x 2  direction and low confidence per slot
``direction_meta_p2_o``     out   ``direction_meta_t``      indices, tags, provider, counters
``update_i``                in    ``direction_update_t``    training or clear walk row
=========================== ===== ========================= ==========================================

A lookup presented in a cycle with ``advance_i`` high enters P1, and its
result appears on the P2 outputs after the next edge that ends a cycle with
``advance_i`` high, for as long as the block stays in P2. Let that cycle be
``c``. The tagged rows are read in cycle ``c``-1 and the useful bits and
``tagged_enable_i`` are taken in cycle ``c``. The bimodal row is read in the
cycle before each cycle in which the result is shown: in cycle ``c`` with the
P1 index, and in every cycle with ``hold_i`` high with the P2 index. The
bimodal row, and so the direction of a bimodal provider, can therefore
change while a block waits in P2. A row read in a cycle holds every write
made up to the end of the cycle before, and a write in the read cycle to
the row read gives the written row in place of the read one. An update
presented in a cycle is written at its end. ``hold_i`` must be high in every
cycle in which a block in P2 does not move on and no restart drops it.

The table lists the fields of ``direction_update_t``. An update with
``clear`` set writes bimodal row ``clear_row`` with counters of 1 and tagged
row ``clear_row`` as all zeros, each only when the table has that row, and
trains nothing. A row past a table's size writes nothing in that table, and
the walk leaves the useful bits unchanged.

======================= ==================================================
Field                   Meaning
======================= ==================================================
``valid``               train one committed block
``tagged_enable``       tagged tables enabled at training
``meta``                metadata stored with the block at prediction
``outcome_valid[s]``    slot ``s`` is a conditional branch of the block
``outcome_taken[s]``    its final direction
``clear``               clear walk row
``clear_row``           row number of the walk
======================= ==================================================

The metadata carries the bimodal index and both bimodal counters, each
table's index and tag, the provider (0 for bimodal, ``t``+1 for table
``t``), the provider's counters (zero for a bimodal provider), each slot's
alternate direction, and for each table whether both useful bits of its row
were clear.

4. Block target buffer
======================

The block target buffer has ``BTB_SETS`` sets of ``BTB_WAYS`` ways. An entry
belongs to one block start and holds a valid bit, a tag and two slots of
offset, kind, compressed bit and target (``vpc_t``). Its fall-through is the
end of the start's aligned window and is not stored.

============================ =====================================================
Value                        Definition
============================ =====================================================
set                          ``s[WS+SB-1:WS]``, ``SB`` = log2(``BTB_SETS``)
tag                          ``{s[WS-1:1], s[WS+SB+H-1:WS+SB]}``, ``H`` = min(12, ``VA_BITS``-``WS``-``SB``)
hit                          valid and tag equal; the lowest hitting way wins
victim                       the lowest invalid way, else the set's round-robin way
============================ =====================================================

Each set has a round-robin way in flops, zero after reset, which advances by
one when training writes a new block into the set. The victim is chosen in
P1 and stored with the block.

Training rewrites the entry of a committed block that is not truncated.
The new slots are the block's control transfers in order, followed by the
stored slots whose offset lies past the block's taken transfer, the first two
kept. A transfer's target is the recorded next PC when the block ended on it,
else the stored target of the stored slot with the same offset and kind, else
the recorded next PC. The entry goes to the hit way, or to the victim when the
block missed and has a transfer. A hit block with no transfer invalidates its
entry. Nothing is written when the new entry equals the stored one.

5. Next-block predictor
=======================

The next-block predictor holds ``NEXT_BLOCK_ENTRIES`` entries in flops, each a
valid bit, a confident bit, a tag ``s[N:1]`` with ``N`` = min(24,
``VA_BITS``-1), and a next PC. It is searched in P0 with the block's start,
and the lowest valid entry whose tag matches gives the P0 choice for the next
block. A miss chooses the end of the aligned window.

Training of a committed block that is not truncated, with the predictor
enabled, applies the first rule that fits. Unlike the RAM tables, an entry
that hit is updated from its value at training, not from the value read at
prediction, because several trips of a loop are predicted before the first
of them trains.

#. A block that ended taken and missed at prediction writes a valid entry
   that is not confident, with its start's tag and its recorded next PC, into
   the entry of a round-robin pointer (zero after reset, advanced by each
   such write). The write goes instead to the lowest valid entry that already
   holds the tag, if any, and then counts as a hit.
#. A block whose entry hit and no longer holds its tag, or is no longer
   valid, changes nothing.
#. A block that ended taken at the entry's next PC sets the entry confident.
#. A block that ended taken elsewhere clears a confident entry's confident
   bit, and replaces the next PC of an entry that is not confident.
#. A block with no taken transfer clears a confident entry's confident bit
   and invalidates an entry that is not confident.

A truncated block leaves the predictor unchanged. A loop exit that was
predicted taken is cut at the exit branch, and would otherwise unsettle the
entry of the loop's block.

Reset clears every valid and confident bit.

6. Target predictors
====================

6.1 Return stack
----------------

The return stack holds ``RAS_ENTRIES`` entries in flops, a pointer to its
top, and a depth that saturates at 0 and ``RAS_ENTRIES``. A block that ends
on a call pushes the call's PC plus 2 (compressed) or 4: the pointer
advances, the entry there is written and the depth grows. A block that ends
on a return takes the top entry as its target and pops: the pointer steps
back and the depth shrinks. A return predicted at depth zero sets the block's
``ras_underflow``. A restart loads the saved pointer and depth and writes the
saved top entry at the saved pointer, then applies section 2.4. With the
return stack disabled a return takes its target from the block target
buffer and nothing is pushed or popped. The entries, pointer and depth are
zero after reset.

6.2 Indirect-target table
-------------------------

The indirect-target table has ``INDIRECT_ENTRIES`` rows of a valid bit and a
target. Its index is ``s[X:1] ^ fold(path)``, where ``X`` =
log2(``INDIRECT_ENTRIES``) and ``fold(path)`` is the exclusive OR of the
``X``-bit pieces of the 16-bit path history taken from bit 0 up, the last
piece padded with zeros. The path history is the one the block sees in P0. A
block that ends on an indirect jump takes the row's target when the row is
valid and the table enabled, else the block target buffer's. A committed
block that is not truncated and ended on an indirect jump writes its recorded
next PC into the row read at prediction, unless the row was valid with that
target.

7. Block formation
==================

In P2 a slot of the buffer's hit entry is predicted taken when it is a jump,
call, return or indirect jump, or a conditional branch whose direction is
taken. The first taken slot ends the block, and later slots are dropped from
it. Its target is the return stack top for a return, the indirect table for
an indirect jump and the buffer's target otherwise. A block with no taken
slot continues at the end of its aligned window. While the clear walk runs,
and for a flagged start, the block has no slots and continues at the window
end.

When the next PC differs from the start that P0 chose for the following
block, P2 overrides: the blocks in P0 and P1 are dropped and P0 restarts at
the next PC in the following cycle, so two prediction cycles are lost. A full
FTQ holds P2, and P0 and P1 behind it. The configuration enables take effect
for blocks that reach the unit after the change.

8. Training and clear walk
==========================

Training takes one committed entry per cycle, and its writes reach the tables
in the next cycle. A block whose start is flagged is not trained. After reset
a clear walk writes row ``r`` of every table in cycle ``r`` of the walk, for
as many cycles as the largest table has rows. It writes invalid buffer
entries in every way, invalid tagged rows, bimodal counters of 1 and invalid
indirect rows. Until the walk ends every block is predicted sequential, and
the committed entries are taken from the FTQ and dropped untrained, so the
FTQ never fills behind the walk.
