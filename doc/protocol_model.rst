Protocol model guide
====================

The slice keeps its own order. Every operation is decided at stage D, and the
miss entries (MSHRs), the write-back buffer and the replay queue decide what a
later operation to the same line sees. Two Murphi models check these rules at
the smallest size at which requests collide. The message model treats each
decision as one atomic step and lets every other event happen in any order.
The pipeline model steps stages A, T, C, D and M one clock at a time, so the
one-cycle gaps between a match in C and a decision in D are visible. A third
run, the maintenance model, is the pipeline model with set ops,
clean-invalidate and the done of a maintenance operation switched on.

Both models use two requesters, two lines in one set, two ways, two MSHRs,
two write-back entries and a replay queue of two entries. Requester 0 has a
partition mask of way 0 only and may keep two requests in flight. Requester 1
may use both ways and keeps one request in flight. One maintenance op (clean
or invalidate of one line) can be in flight. A read target limit of one
stands in for the limit of four, so the second read to a missing line takes
the fifth-target replay. The maintenance model keeps these sizes, allows two
requests instead of three, and runs one maintenance operation of any kind
(clean, invalidate or clean-invalidate) on one line or as a walk of the set.

Running the models
------------------

You run every model with ``make model``. The make fragment copies each model
into ``build/protocol`` (for the maintenance model, a copy of the pipeline
model with ``MAINT_FULL`` set and a request budget of two), generates a
verifier with rumur, compiles it with ``cc -O2 -mcx16`` and runs it with a
limit of 300 seconds. A model fails on
any error, on a time-out and on a log without rumur's final "No error found"
line. Set ``MODEL_THREADS`` to use more threads (the default is 2).

``make model-variants`` switches the earlier rules back on, one at a time, in
a copy of the model, and passes only when each copy fails with the expected
property. These copies are deliberate test bugs. They are never part of the
product.

.. list-table:: Results of ``make model``
   :header-rows: 1

   * - Model
     - Scope explored
     - States
     - Result
   * - ``slice_message.m``
     - every order of 4 requests (at most 3 in flight) and 1 maintenance op
       from reset
     - 1,340,500
     - no error
   * - ``slice_pipeline.m``
     - every order and timing of 3 requests and 1 maintenance op from reset
     - 2,057,096
     - no error
   * - ``slice_maint`` (``slice_pipeline.m`` with ``MAINT_FULL``)
     - every order and timing of 2 requests and 1 maintenance operation of
       any kind and scope from reset
     - 315,339
     - no error

The message and pipeline models took between 80 and 100 seconds on the shared
build machine with two threads, and up to 215 seconds while it was heavily
loaded. The maintenance model took 17 to 62 seconds. The state counts do not
depend on the machine. With three requests the maintenance model passed 4.9
million states without finishing in three minutes, so it keeps two.

Properties
----------

Data is kept as one flag per byte group that is set while a copy holds the
latest committed value. A write clears the flag in every other copy of its
bytes (cache way, fill buffer, write-back entry, memory), so a stale copy
can never pass for the latest one. Two byte groups are modelled. The partial
write touches group 0 only and the full-line write touches both.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - one MSHR per line
     - No two live MSHRs hold the same line.
   * - one MSHR per way
     - No two MSHRs reserve the same way.
   * - one copy per set
     - No two valid ways hold the same line.
   * - read value
     - Every read returns the latest committed write. A hit is checked when
       it reads its way, a read target when its fill op writes the line.
   * - order
     - Requests of one requester to one line commit in issue order.
   * - no dirty data lost
     - A line without a live MSHR holds its latest value in its way, and
       a clean or uncached line also holds it in memory or the newest
       write-back entry. The pipeline model checks this when stages T to M
       are empty.
   * - every request answered
     - Once the request budget is spent, every request is answered, the
       maintenance operation is done and every MSHR and write-back entry is
       freed (rumur liveness, checked from every reachable state).
   * - done never early (maintenance model)
     - When a clean or clean-invalidate is done, memory holds the latest value
       of every line in scope that its last op found dirty or still on its
       way to memory, unless a later write replaced that value.

Every event also checks that the state it meets expects it. A fill op into a
way that is not reserved for its line, a copy from a freed or reused
write-back entry, a target or merge on a retired MSHR, an allocation without
a free MSHR or write-back entry and a replay-queue overflow are all errors.

Message model
-------------

``dv/protocol/slice_message.m`` contains the input FIFOs, the replay queue,
the MSHR file with targets and merge masks, the ways with valid, dirty and
pending bits, the write-back entries with their age order and the memory.
A decision takes the outcome order of the specification: line order, live
MSHR (target, merge, or replay for a maintenance op), tag hit (hit, or
self-fill for a partial write), miss (victim, MSHR, write-back entry for a
dirty victim, fetch from the newest write-back entry, from memory or none for
a full-line write), and replay when no way is eligible. Admission holds back
every op that cannot reserve an MSHR, a write-back entry and a queue slot.

Memory reads, write-back issue, memory writes with their B, copies out of the
write-back buffer and the arrival of self-fill and full-line data are
separate events in any order. No priority between fills, replays and new
requests is modelled, because ops already between A and D are decided after a
fill or replay becomes ready. This allows more orders than the slice has.

The message model leaves out the following:

- cost, partition and LFSR (any eligible way may be the victim, invalid ways
  first), so the self-fill's cost and partition (design review, second
  reading of the plan) are not checked
- poison, error responses and ECC, so the write-back of poisoned words
  (design review, second reading of the plan) is not checked, and neither is
  the tag-syndrome replay
- the output queues and the hold from stage O
- the set walks of maintenance (only clean and invalidate of one line)
- more than four requests, a third line and read target limits above one

Pipeline model
--------------

``dv/protocol/slice_pipeline.m`` has one register per stage from A to M.
Stage E and O are not modelled, so responses are taken in M. A takes a fill
first, then a ready replay, then a new op from any input, and every op but a
fill must pass admission, counting the ops between A and D. C records the
MSHR match, the newest matchable write-back entry and any queued op to its
line as they stand at the start of the cycle. D rechecks these against what
the op one ahead allocated, freed, evicted or sent to the replay queue.

State forwarding from C to M is taken as exact, so D sees the state row that
every older op left. The data RAM and the fill buffer are written in M. A
merge writes its bytes and its mask bits in M, and memory beats, write-back
copies and the self-fill's line read write only bytes outside the mask. A
memory beat and a merge in the same cycle are modelled with the merge winning.
The MSHR stops matching when its fill op leaves D, and the fill op reads the
fill buffer in M. A self-fill marks its way pending in D. A fill op may enter
A in the cycle its last beat arrives, or in the cycle after the self-fill's
line is read in M. The RTL writes that line and raises the fill event in stage
O, one cycle later than the model, and merged bytes win over the line in
either order, so the model lets the fill op in earlier than the RTL does.

A line-order replay is ready when no op to its line is ahead of it in the
queue or between A and D. Other replays wake when a fill op leaves D. A
replayed op keeps its queue entry until it commits.

A maintenance op enters A behind fills and replays, like a new request, and
needs the same reservations. A line op replays on a live MSHR or for line
order. A set op replays while any way of the set is pending and otherwise acts
on the ways to be acted on. Clean writes back the lowest dirty way.
Invalidate drops every valid way. Clean-invalidate drops the clean ways and
writes back and drops the lowest dirty way. A write-back allocates a
write-back entry in D, and the entry takes the way's data in M, exactly as
for a dirty victim. When ways to act on remain, the engine sends the set op
again after the op leaves M. After the last op commits, the engine notes every
write-back entry that is held or issued in the next cycle and is done once
each has had its B and the last op has left M.

The pipeline model leaves out everything the message model leaves out, and
also:

- the global hold, since output queues are not modelled
- more than three requests
- memory latency as a number (beats, B responses and copies may come after
  any number of cycles, including none)

The maintenance model also leaves out partitions, so the group of a set op
is every way to be acted on, range scopes of more than one line, tag errors
and a third request. It was written before the specification gave a set op a
start way, a fence on its set while it waits and a margin of replay-queue
slots at admission. A set op sent again in the model starts from way 0, later
ops of the set do not replay behind a waiting set op, and a maintenance op is
admitted like a new request.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Case
     - What the models showed
     - Rule now in the specification
   * - A partial-write self-fill leaves its way free
     - Both models. A miss of another line by a requester whose mask holds
       only that way takes it as the victim before the self-fill's fill op,
       so two MSHRs own one way and the answered write has no place to land.
     - A self-fill marks its way pending until its fill op commits.
   * - A line-order replay waits for a fill
     - Both models. An op that replays for line order after the last fill of
       the slice is never woken (liveness fails).
     - A line-order replay is ready when no older op to its line remains in
       the queue or between A and D.
   * - A maintenance op meets a live MSHR
     - Both models. An invalidate that drops a line under self-fill lets the
       fill op revalidate the way with stale words.
     - A maintenance op replays while its line has a live MSHR and wakes
       when an MSHR retires.
   * - No recheck in D
     - Pipeline model. A miss one op behind an allocation of its line opens a
       second MSHR, and a read one op behind a fill op becomes a target of a
       retired MSHR.
     - D rechecks its matches against the op one ahead.
   * - A write-back entry is freed at its B while a copy from it is still to
       be read
     - Message model. The copy reads a freed entry.
     - An entry is reused only after its B and after every fill that takes
       the line from it has read it.
   * - A miss whose C runs in the cycle of an entry's B handshake
     - Pipeline model. C may match the entry, but the copy is ordered in D one
       cycle later. An entry freed at the end of its B cycle, with no copy
       ordered yet, is free when D orders the copy. By reasoning, that same D
       could also allocate the entry to its own dirty victim.
     - The entry stays allocated through the cycle after its B handshake, so
       the D of every op that matched it in C can order its copy. The model
       uses this rule.
   * - A read target and a later merged write
     - Message model. A read that becomes a target and a write that merges
       after it both commit, and the fill answers the read with the write's
       bytes.
     - A read target is answered with the line as its fill leaves it. The
       reference model evaluates targets at the fill's commit.
   * - A read one op behind a maintenance write-back
     - Maintenance model. A clean-invalidate writes back and drops a dirty
       line while a read of that line is in C. C found no write-back entry, so
       the read misses to memory and returns stale data.
     - A maintenance write-back counts as an eviction in the recheck of D,
       exactly as a dirty victim does.
   * - A set op that skips pending ways
     - Maintenance model. A set clean commits while a merged write waits in
       the MSHR of a pending way. The fill makes the line dirty after done,
       so memory lacks the write.
     - A set op replays while any way of its set is pending.
   * - Done without the B
     - Maintenance model. A clean is reported done while its write-back is
       still in the buffer, so memory lacks the line.
     - Done waits for the B of every write-back entry busy in the cycle after
       the last commit.
   * - A maintenance op at one MSHR
     - Maintenance model with one MSHR. Admission reserves an MSHR for every
       op except a fill, so a maintenance op never enters while a miss is
       live, and a set op never meets a pending way. The skipping set op
       above passes at that size.
     - No rule changed. The maintenance model uses two MSHRs.
   * - An op that replays twice
     - Found by reasoning, not by the models. If a replayed op re-entered the
       queue at its tail, a younger op of the same requester and line would be
       ahead of it and could commit first. It needs a third line (or MSHRs on
       other lines to wake the first op), which the models do not have.
     - A replayed op keeps its place in line order until it commits.

Decisions taken in the models
-----------------------------

Where the specification left a choice open, the models take the rules below.
The RTL must follow them, or the models no longer describe it.

- A replayed op keeps its replay-queue entry until it commits. An op that
  replays again stays ahead of younger ops to its line.
- A line-order replay waits while any op to its line, a fill op included, is
  between A and D.
- A merge and a memory beat in the same cycle leave the merged bytes.
- A write-back entry stays allocated through the cycle after its B handshake
  and until every copy ordered from it has read its data.
- An invalidate that drops a dirty line makes the newest write-back entry for
  the line, or memory, the latest value. A later read returns that value.
- A maintenance op needs a free MSHR and write-back entry at admission, like
  any op but a fill.
- A maintenance write-back sets the eviction flag that D of the op behind
  rechecks.
- The engine sends the next op of a set after the previous one leaves M, and
  reports done no earlier than the cycle after the last op leaves M. The
  entries that done waits for are those held or issued in the cycle after the
  last commit. An entry in its B cycle or later has already had its B.

Earlier rules
-------------

``make model-variants`` runs these deliberate test bugs. Each is an earlier
rule, switched on by a constant in a copy of the model.

.. list-table::
   :header-rows: 1

   * - Model
     - Constant
     - Expected failure
   * - message, pipeline
     - ``SELF_FILL_WAY_NOT_PENDING``
     - one MSHR per way
   * - message, pipeline
     - ``LINE_REPLAY_WAITS_FOR_FILL``
     - every request answered
   * - message, pipeline
     - ``MAINT_IGNORES_MSHR``
     - no dirty data lost
   * - message
     - ``WB_FREED_AT_B``
     - write-back entry freed before its copy was read
   * - message
     - ``READ_VALUE_AT_OWN_COMMIT``
     - read target returned a write that committed after the read
   * - pipeline
     - ``NO_RECHECK_IN_D``
     - one MSHR per line
   * - pipeline
     - ``WB_FREED_IN_B_CYCLE``
     - copy ordered from a free write-back entry
   * - maintenance
     - ``DONE_WITHOUT_B``
     - maintenance done before its write-backs reached memory
   * - maintenance
     - ``SET_OP_SKIPS_PENDING``
     - maintenance done before its write-backs reached memory
   * - maintenance
     - ``MAINT_WB_NOT_RECHECKED``
     - read returned a value other than the latest committed write

Counterexamples as tests
------------------------

Each counterexample gives a directed test. Lines A and B share a set,
requester 0 has a partition mask of one way, and requester 1 may use both.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - Self-fill way
     - Requester 1 writes part of a word of A (A fills into the way of
       requester 0's mask). Requester 0 writes part of a word of A (self-fill)
       and reads B right behind it, before the self-fill's fill op.
   * - Line-order wake
     - Invalidate A while A's miss is outstanding, so it replays. When A's
       fill wakes it, send a read of A that reaches C while the invalidate is
       still queued, with no other miss outstanding. The read must be
       answered.
   * - Maintenance and self-fill
     - Write all of A and B, write part of a word of A (self-fill), then
       invalidate A before the self-fill's fill op. Read A afterwards.
   * - Recheck in D
     - A miss on A followed in the next cycle by a read of A, and a read of A
       one op behind A's fill op.
   * - Copy in the B cycle
     - Requester 1 writes all of B into the shared way. Requester 0 writes A
       and evicts dirty B. Requester 1 reads B so that its C stage falls in
       the cycle of the write-back's B handshake.
   * - Read target and merge
     - Read A (miss), then write A before the fill. The read returns the
       written bytes.
   * - Read behind a maintenance write-back
     - Write part of a word of A (miss) and let the fill commit, so A is
       dirty. Start a whole-cache clean-invalidate, and read A so that its C
       falls in the cycle in which the set op commits. The read takes A from
       the new write-back entry and returns the written bytes.
   * - Set op and pending way
     - Read A (miss), write part of a word of A while the miss is outstanding,
       and start a whole-cache clean before the fill returns. The set op
       replays until the fill commits. At done, memory holds the written
       bytes.
   * - Done and the B
     - Write all of A and let its fill commit, then clean the range of A alone
       while memory holds back B. Done stays low until B, and memory then
       holds A.
