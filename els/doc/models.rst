.. ===========================================================================
.. models.rst : Murphi models of the memory-ordering rules
.. ===========================================================================

===============================
Eindhoven-LSU ordering models
===============================

1. Design
=========

The ordering rules of the block are checked in three Murphi models before
the ordering logic is written. The message model
(``model/els_message.m``) runs two harts against a coherent memory side,
with AMO, LR and SC and the loss of a reservation, and checks the
guarantees of the memory model on committed values. The pipeline model
(``model/els_pipeline.m``) runs one hart cycle by cycle through L1 to L3,
S1 to S4 and the line-loss pipe, and checks that no committed load holds a
stale value and that no wake is lost. The store-data and wait model
(``model/els_pipeline_wait.m``) is the pipeline model with store data
that arrives on its own port, the retry response and the load-wait table,
and without line losses. All three are checked by rumur with ``make
model`` (section 7).

Each line holds one byte-sized value, and that value is the line's
version: the number of writes to the line in the coherence order. A store,
an AMO write or an SC write that reaches the line takes the next version.
The data that a load returns is therefore its position in the coherence
order, and the checks compare versions.

2. Message model
================

2.1 Contents
------------

The model holds two harts, each with the state listed below, and a memory
side with one directory entry per line.

====================== ================================================================================
State                  Contents
====================== ================================================================================
Operations             one record per program position: kind, stage, line, version read, forward source
Load queue             3 entries (loads, fences, AMO, LR, SC), freed at commit
Store queue            2 entries (stores, AMO, SC), freed at drain, or when the AMO or SC write is done
Cache                  per line: invalid, shared or modified, data, pending request (shared or modified)
Reservation            valid, line, hold
Channels               per hart and line: request, probe (invalidate, downgrade), ack, fill
Directory              per line: memory data, owner, sharers, busy, requester, acks awaited
====================== ================================================================================

An operation moves through the stages unknown address, known address
(a parked load waits here), locked (an AMO between its two halves),
performed, committed (stores) and retired. Loads generate their address,
then perform in any order: a load forwards from the youngest older store
of its line whose address is known, reads the cache on a hit, or parks
and asks for the line. A load never forwards from an AMO or SC entry and
waits until that entry drains. A store address triggers the violation
search over younger performed loads of the line. The commit is in program
order. Committed stores drain in order, one at a time, into a modified
line. FENCE (predecessor and successor sets rw) performs once every older
load-queue entry has performed and every older store has drained.

The atomic sequencer starts an AMO, LR or SC at the head once every older
store has drained. The AMO takes the line modified, reads it and locks it,
then writes it and unlocks it in a second step. Probes to a locked line
wait. The LR reads the line, sets the reservation and raises the hold,
which makes probes to the reserved line wait until the SC, a loss of the
line, a flush or the end of the hold. An SC without a valid reservation
of its line fails at once. Otherwise it writes when the line is modified
and the reservation is still valid. Any SC clears the reservation.
A reservation is lost in two ways: another hart writes the line after the
hold has ended (tests 8, 9 and 11), which reaches the reserving hart as a
probe and so as a line loss, or the line is evicted.

A line that leaves a hart's cache (invalidate, eviction) or loses write
permission (downgrade) gives a line loss to that hart in the same step.
The loss replays the oldest performed load of the line that is younger
than the oldest ordering predecessor, and clears a reservation of the
line. A replay is an inclusive kill at the load, and the killed positions
are dispatched again. An interrupt flush (one per hart and run) squashes
every uncommitted operation except an irrevocable one at the head and
clears the reservation.

Each probe, ack and fill is received by a rule that names the states that
expect it. Any other state executes an Error statement: an invalidate to
an invalid line, a downgrade to a line that is not modified, a fill
without a request or in the wrong state, an ack that the directory does
not wait for, and data from a hart that is not the owner.

2.2 Programs
------------

Each run loads one of the litmus programs below into the two harts and
restarts from reset when both have committed and drained everything. X
and Y are the two lines.

==== =============================================== ================================= ===========================
Test Hart 0                                          Hart 1                            Case
==== =============================================== ================================= ===========================
0    load X, load X, load X                          store X, store X                  CoRR
1    load X, fence, load X                           store X, store X                  fence between loads of X
2    store X, store Y                                load Y, fence, load X             MP
3    store X, fence, load Y                          store Y, fence, load X            SB
4    store X, load X, store X, load X                store X, load X                   own stores, forwarding
5    load Y, store X, load X                         store X, store Y                  unknown store address
6    load X, load Y, fence, load X                   store Y, store X                  two lines and a fence
7    AMO X, load X, AMO X                            AMO X, load X                     AMO counter
8    LR X, SC X, load X                              LR X, SC X, load X                LR/SC counter
9    load X, LR X, load X, SC X                      store X, load X                   load to the line of an LR
10   store X, AMO X, load X                          store X                           load behind an AMO
11   LR X, store X, SC X                             AMO X, load X                     store between LR and SC
==== =============================================== ================================= ===========================

2.3 Checks
----------

Each hart keeps a ghost record of what commit has seen: ``seen[x]``, the
newest version of line x that a committed load or own drained write
carries, and ``floor[x]``, the version of x current when the youngest
committed barrier performed. The table gives the checks.

============================ ====================================================================================
Check                        Rule
============================ ====================================================================================
CoRR and own stores          a committed load of x that read the cache carries a version at least ``seen[x]``,
                             and then sets ``seen[x]``; a drain sets ``seen[x]`` to its own version
Own older store              at commit, a load that read the cache has no older store of x left in the store
                             queue, and a forwarded load names the youngest older store of x
Fence                        a committed load or LR of x carries a version at least ``floor[x]``; a barrier
                             records the versions of every line when it performs and raises ``floor`` at commit
Fence predecessors           a fence performs only after every older store has drained
AMO atomicity                the unlocking write gets the version right after the one the locked read returned
LR/SC atomicity              a successful SC follows an LR of its line, and no other hart wrote the line since
Store order                  stores drain in program order
Coherence                    at most one hart holds a line modified, a cached copy holds the latest version, and
                             memory holds it while no hart owns the line
Deadlock                     every reachable state has a rule that changes it (the end of a run restarts)
============================ ====================================================================================

An AMO read, an LR read and the drain of a store with a forwarded load
behind it resolve the version of that load: a load that forwarded from a
store takes the store's version when the store drains.

The checks were shown to fire by turning off one rule at a time, with a
switch in the model for the reservation, lock and hold rules and in a
copy of the model for the others. The table gives the check that stopped
each run.

========================================== =================================================== ==========================
Rule turned off                            Check that fired                                    Run
========================================== =================================================== ==========================
Line loss replays the younger load         fence                                               copy
Store address violation search             own older store                                     copy
Line loss clears the reservation           LR/SC atomicity (test 8, 949,989 states)            ``LOSS_CLEARS_RESERVATION``
Probes wait for a locked AMO line          a write without write permission (test 7)           ``PROBES_WAIT_FOR_LOCK``
Fence waits for older stores to drain      fence predecessors                                  copy
========================================== =================================================== ==========================

With the switch ``HOLD_DEFERS_PROBES`` off (probes no longer wait for
the hold of an LR) the message model found no error in 1,539,912 states.
The hold serves the progress of an LR and SC pair (D-2), and the model
checks no progress beyond deadlock, so it does not show the hold to be
needed.

In the test 8 trace hart 0 reads X with its LR, loses X by an eviction,
and hart 1 then runs its LR and SC on X. Hart 0 takes X back, and its SC
writes with the reservation that the loss should have cleared.

The fence-predecessor check is an assertion in the rule that performs the
fence, so its row shows only that the check is reached.

3. Pipeline model
=================

3.1 Contents
------------

One rule is one clock cycle. Its parameters are the inputs of the cycle:
the load and the store the core issues, the memory side's response to the
load in L2 (hit, miss or TLB miss), a line loss, a fill, a TLB refill and
the core's kill for a raised replay. The issue inputs are registered, so
a load issued in one cycle is in L1 in the next, and a store in S1 alike.
The table lists the state.

====================== =================================================================================
State                  Contents
====================== =================================================================================
Load queue             3 entries: waiting, in the pipe, parked on a fill or refill, ready, performed
Store queue            2 entries: address known, completed (after S4), committed
Load pipe              L1 (slot), L2 (slot), L3 (slot, registered response, data, forward source,
                       fill and refill of the L2 cycle)
Store pipe             S1, S2, S3 (slot), S4 (slot, violation mask)
Line-loss pipe         c+1 (line, performed set), c+2 (replay mask)
Replay                 the registered pick (output in the next cycle), the raised replay and its age
Outputs                issue allowed, dispatch block, commit limit
Memory side            line present, one miss handle per line, refill pending
====================== =================================================================================

The stages do what the plan's pipeline tables give, with exactly the
bypasses below.

- The L2 store-queue search sees the address that S3 writes in the same
  cycle.
- A load in L3 parks with the fill and refill of its L2 cycle and of its L3
  cycle compared.
- A hit response in the cycle of a loss of its line is not possible, because
  a response reflects every loss up to its own cycle.
- The violation search of S3 and the performed set of a loss take the load
  in L3 that holds a hit or a forward.
- The violation mask of S4 and the loss mask of c+2 join one oldest pick,
  registered as the replay, which leaves in the next cycle.
- A kill squashes the entries, pipe stages, mask bits and replay of the
  killed positions, and dispatch is dropped in the kill cycle and blocked in
  the next.
- The commit limit is registered. It is the oldest unperformed load-queue
  entry, clamped to the oldest load of every check in flight (from S3 and
  from the loss cycle on), of the pick and of the raised replay until its
  kill.

The core commits at the first chance that the last cycle's limit allows,
which is the hardest case for a stale commit, and answers each replay with
a kill one or two cycles after the replay leaves. A committed store drains
in the next cycle, after the lookups of that cycle.

3.2 Programs
------------

Each run loads one of the programs below and allows two line losses. X
and Y are the two lines.

==== ============================= ==========================================
Test Program                       Case
==== ============================= ==========================================
0    load X, load X, load X        CoRR, loss in the hit, L3 and park cycles
1    load X, fence, load X         fence between two loads of one line
2    store X, load X, load X       forward, S3 bypass, violation in L3
3    load Y, store X, load X       load ahead of an unknown store address
4    load X, load Y, load X        predecessor of another line
5    load X, store Y, load X       store of another line between two loads
==== ============================= ==========================================

3.3 Checks
----------

The table gives the checks of the pipeline model.

======================== ====================================================================================
Check                    Rule
======================== ====================================================================================
No stale commit          a committed load that read the cache carries a version at least ``seen[x]`` and
                         at least ``floor[x]``, has no older store of x left in the store queue, and a
                         forwarded load names the youngest older store of x
Fence point              ``floor`` is raised at fence commit to the latest versions at the last read or
                         drain of a fence predecessor, recorded when that read or drain happens
No committed kill        a kill never reaches a committed load or store
No lost fill wake        a load parked on a fill has its miss handle outstanding
No lost refill wake      a load parked on a TLB refill has a refill outstanding
Deadlock                 every reachable state has a rule that changes it (the end of a run restarts)
======================== ====================================================================================

A line loss takes the next version of its line, as if another agent wrote
it, and a drain takes the next version of its own line.

4. Store-data and wait model
============================

4.1 Contents
------------

The model keeps the cycle rule, the stages, the bypasses and the checks of
section 3 and adds the state in the table below. It has no line loss, so
the line-loss pipe stays empty.

====================== =================================================================================
State                  Contents
====================== =================================================================================
Store queue            per entry also: data written
Load queue             per entry also: wait bit read at dispatch, and the parks on retry, on store data
                       and on older store addresses
L3                     also whether any fill was presented in the L2 cycle (the retry wake)
Load-wait table        one bit per program position, which stands for the PC hash
Memory side            one retry answer per run
====================== =================================================================================

Each cycle takes one store event, which is either the address issue of a
store or the write of its data. Data can therefore arrive before, in or
after the S3 cycle of its store, but never in the cycle of its address
issue. The wake input is a TLB refill or the timeout of a retried load,
and the timeout may come in any cycle after the park, in place of the 16
cycles. The stages then work as follows.

- A load in L3 whose wait bit is set parks on older store addresses when
  an older store address is unknown at the start of the cycle. It is woken
  by the level of that condition.
- A load in L3 that picked a store without data parks on that store's
  data. A data write in the same cycle wakes it, as does the data write or
  the drain of that store in any later cycle.
- A retry answer parks the load, unless it forwards. Any fill of the L2 or
  L3 cycle, a later fill or the timeout wakes it.
- Only an L3 load that performs (a hit, or a forward with data present)
  enters the violation search.
- The oldest violation of S4 sets the wait bit of its load, which the
  load reads when it is dispatched again after its kill.
- A store commits only with its address completed and its data written.

4.2 Programs
------------

Each run loads one of the programs below, with at most one retry answer.

==== ============================= ============================================
Test Program                       Case
==== ============================= ============================================
0    store X, load X, load X       forward, data before, in and after S3
1    load Y, store X, load X       violation, training, wait after the kill
2    store Y, store X, load X      wait for the address of another line
3    load X, load X, load X        retry with and without fills
4    store X, store X, load X      training by one store, wait for the other
==== ============================= ============================================

4.3 Checks
----------

The checks of section 3.3 hold, and the model adds those in the table
below.

======================== ====================================================================================
Check                    Rule
======================== ====================================================================================
Wait table               a load dispatched with its wait bit set is never found stale by a violation search
No lost data wake        a load parked on store data names a store in the queue whose data is not written
No lost address wake     a load parked on older store addresses has an older store address unknown
Deadlock                 a load parked on a retry with no miss outstanding is woken (the end of a run restarts)
======================== ====================================================================================

Each of the three new rules has a switch in the model, and each was
turned off in turn. The table gives the check that stopped each run.

============================================ ============================ =========================================
Switch set to false                          Check that fired             Trace
============================================ ============================ =========================================
``DATA_PARK_SEES_WRITE`` (L3 park sees the   no lost data wake            test 1: the data of store X is written
data write of its cycle)                                                  in the L3 cycle of load X, which picked
                                                                          that store
``RETRY_TIMER`` (timeout wakes a retry)      deadlock                     test 0: a load is answered retry while
                                                                          no miss is outstanding, so no fill comes
``WAIT_CHECK_AT_START`` (S3 address of the   wait table                   test 4: the younger store X trains the
cycle not counted as known)                                               load, whose L3 after the kill meets S3
                                                                          of the older store X
============================================ ============================ =========================================

5. Counterexamples
==================

The message model found no counterexample to the plan's rules, and the
store-data and wait model none with its rules on (section 4.3). The
pipeline model has a switch for six of the rules it holds (the wake
compare of LR-3, the clamp on the raised replay, the clamp of the checks
in flight, the same-cycle clamp of a new check, the S3 bypass and the L3
load in the searches), and each was turned off in a copy of the model.
Four of them give a counterexample (MC-1 to MC-4), and one more (MC-5)
came from a point that the plan leaves open. Each is a directed test of
the RTL.

MC-1 (fill in the L2 cycle of a miss). Loads A, B and C of line X issue
in consecutive cycles. A gets a miss in its L2 cycle and takes handle X.
One cycle later B gets a miss for X in its L2 cycle while the fill of
handle X is presented (A, in L3, sees the fill and is woken). In the next
cycle B parks in L3 on handle X and compares only that cycle's fills, so
it is never woken, and the no-lost-wake check fails. The rule broken is
the wake rule of LR-3 when only L3 events are compared. Fix: park compares
the fill and refill that travelled from L2 with those of L3.

MC-2 (kill two cycles after a replay). Store S of X, then loads A and B
of X, with S's address not yet known. A misses and is woken by the fill.
B hits with the old value of X and is in L3 in the cycle of a loss of X,
while A is back in L1. S reaches S3 in the next cycle. The loss and S's
violation search both pick B, and the replay leaves three cycles after
the loss. Meanwhile A forwards from S, S commits and drains, and A
performs with the new value and commits in the cycle the replay leaves.
Without the clamp on the raised replay, the limit computed in that cycle
rises above B, and B commits the old value in the next cycle, before the
kill that comes two cycles after the replay. The rule broken is the
commit limit of LR-5. Fix: the limit stays at or below a raised replay
until its kill arrives, from the cycle the pick is registered.

MC-3 (load L2 and store S3 in one cycle). Store S of X, then loads A and
B of X, with X present after a fill for B. A is issued one cycle after S,
so that its L2 cycle is S's S3 cycle. Without the bypass, A's store-queue
search does not see S's address and A reads the old value from the cache.
S's violation search does not see A either, because A is neither
performed nor in L3, so A commits a value older than its own older store
S. The rule broken is the first rule of plan section 7. Fix: the L2
search sees the address that S3 writes in the same cycle.

MC-4 (load in L3 during a store's S3). Store S of X and load A of X
issue in the same cycle, so that A's L2 is S's S2 cycle and A's L3 is
S's S3 cycle. A's search does not see S, A reads the old value, and in
S's S3 cycle A is not yet performed in its entry. Without the L3 load in
the violation search, A commits a value older than S. A line loss of X in
the same cycle misses A in the same way. Fix: the violation search and the
loss's performed set take the load in each pipe's L3 that holds a hit or a
forward, as plan sections 5.3 and 6.2 state.

MC-5 (forward source drains before the load writes its entry). Store S of
X commits. Load B of X is in L2 and forwards from S, which is committed
and still searchable. S drains in the same cycle. In the next cycle B's L3
writes S as its forward source, although S has left the store queue and
its entry can be given to a younger store. A later violation search
compares B's source with a store's age and gets the answer for the new
store. The plan does not say what a drained source means. Fix adopted in
the model: a source that drains before or in the cycle of the load's L3
write counts as older than every store in the queue, so the load counts
as a read of the drained value. In the RTL, the source's age must be
compared pairwise by queue index and wrap bit, which is correct while the
two were less than a queue apart, never relative to the current head.

With the clamp of the checks in flight switched off (the limit held only
by the oldest unperformed entry and the raised replay from the pick
cycle), the pipeline model found no stale commit, and the same holds with
only the same-cycle clamp of a new check switched off. The clamp is kept
because it is the plan's rule, but the model does not show it to be
needed.

6. Decisions
============

The plan leaves the points below open, and the models decide them as
stated.

- D-1. A line loss reaches the hart in the same step as the line leaves
  its cache, which is the memory side's promise of plan section 4. A later
  loss would let an older load read the new value after a fill while a
  younger one keeps the old value without a predecessor.
- D-2. LR reads the line with write permission. With only a shared copy,
  the SC must upgrade behind a probe that the hold defers, and the SC
  fails whenever another hart asked first, so the hold would not ensure
  progress. This was decided and is not a model result.
- D-3. The hold ends at the SC, at a loss or flush, or at any time later
  (in place of 64 cycles). The bound itself is not checked.
- D-4. The kill that answers a replay keeps the reservation. Only a flush
  clears it, including a flush behind an LR that has been accepted, so the
  SC then fails.
- D-5. The memory side keeps a line busy from a request until the
  requester has taken its fill, and evictions are done at the directory in
  one step. This belongs to the memory side model, not to the block.
- D-6. A load whose translation missed has no physical address and is an
  ordering predecessor for every line.
- D-7. The c+1 stage of the line-loss pipe reads the entries as registered
  at its start, so a load whose L3 wrote its entry in the loss cycle counts
  as performed. This is safe because its response came before the loss.
- D-8. The commit limit is computed from the entries at the start of the
  cycle and the checks begun in it, and is used by the core in the next
  cycle.
- D-9. The replay scheduler issues only in a cycle whose issue allowed it
  lowered in the cycle before, and the core issues only while issue allowed
  is high.
- D-10. One replay is raised at a time. A new pick that is older replaces
  it, and a younger one is covered by its kill.
- D-11. A fence predecessor's point is the cycle of its read (L2) or drain.
  In the pipeline model a fence can perform in the cycle of a loss with all
  predecessor reads before it, and a younger load that read before the loss
  is then legal. The message model uses the step in which the fence
  performs, which is a stronger check that the design also meets there.
- D-12. The wait-table condition of L3 uses the store addresses that the
  L2 search saw, the S3 write of the L2 cycle included, which are those
  registered at the start of the L3 cycle. The S3 write of the L3 cycle
  must not count, because the search did not see that store (section 4.3,
  ``WAIT_CHECK_AT_START``).
- D-13. A load whose picked store has no data does not perform in L3, so
  it enters neither the violation search nor the performed set of a loss.
- D-14. The wait bit is read once, at dispatch. A load already in the
  queue when its bit is set does not wait, and its second violation is
  legal.

7. Runs
=======

``make model`` in ``els/`` generates each checker with rumur on one thread,
compiles it with ``cc -O2 -mcx16``, and runs it with a 300-second limit.
It fails unless each run ends by itself with no error and no deadlock and
prints its state count. The table gives the results of ``make model``.

===================== ========== ============ =========== ========== ========== ==========
Model                 State bits States       Rules fired Wall time  CPU time   Result
===================== ========== ============ =========== ========== ========== ==========
``els_message``       496        1,539,912    7,661,039   294 s      98 s       no error
``els_pipeline``      243        171,198      577,674     137 s      70 s       no error
``els_pipeline_wait`` 266        39,469       133,768     34 s       18 s       no error
===================== ========== ============ =========== ========== ========== ==========

The runs shared the machine with other jobs (load average 35 to 50 on 8
cores), so the wall times are upper figures and the CPU times are the
better measure of the one-core cost. The wall time of the message model
came within 6 s of the limit at that load, so a busier machine can fail
the target without a change to the model.

8. Left out
===========

The message model leaves out store data ports, misaligned and faulting
accesses, I/O accesses, the load-wait table, partial overlaps (one value
per line), fences other than rw,rw, the separate effect of aq and rl (every
AMO, LR and SC is a barrier), kills other than replays and one flush per
hart and run, and the 64-cycle bound of the hold. Programs are the twelve
of section 2.2, at most four operations per hart.

The pipeline model has one load pipe and one store-address pipe (the
formal build has two load pipes). It leaves out store data (always ready
at S3), store TLB misses, the retry response, partial forwards and their
park, the load-wait table, AMO, LR, SC and I/O loads, dispatch groups (one
operation per cycle), and the drain port's ready (a committed store drains
in the next cycle). Programs are the six of section 3.2, three operations
each, with at most two line losses per run.

The store-data and wait model brings store data, the retry response and
the load-wait table in, and leaves out line losses, because the state
count and the number of rule instances grew past what fits in five
minutes on the loaded machine with them. It also leaves out a data write
in the cycle of its store's address issue, a second retry in one run, the
16-cycle count of the retry timeout (any later cycle stands for it), the
table clear of ``CLEAR_INTERVAL`` and the ``SPECULATION_ENABLE`` and
``FORWARD_ENABLE`` bits, the PC hash (one bit per program position, so no
two loads share a bit), and everything the pipeline model leaves out.
Programs are the five of section 4.2.
