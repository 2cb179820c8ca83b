Formal proof guide
==================

A few rules of the cache are hard to break in simulation and easy to state as
safety properties: one live MSHR per line, legal victims, same-ID response
order, one answer per reorder entry, no write-back entry reused before its
B, a drained write-back entry freed once no op in C or D needs it, an
in-flight count of the memory port that equals its waiting entries,
stash fields that a live MSHR keeps from its allocation and threshold
controllers whose live thresholds stay within ``THRESH_LIMITS``. SymbiYosys proves them on small instances of the RTL. Each harness in
``dv/formal`` instantiates one unit, drives its inputs freely within the
assumptions listed below and keeps a shadow of the unit's bookkeeping from its
ports. The same properties are also concurrent assertions in the bound
checkers of ``dv/checkers``, so every simulation of ``make test`` checks them
at full size.

An input that the unit takes from another unit of the cache is constrained
only by what that unit guarantees, and each such assumption is listed below
with its reason.

Running the proofs
------------------

You run every proof with ``make formal``, which is part of CI. The make
fragment ``dv/formal/formal.mk`` writes an absolute file list of the RTL into
``build/formal``, runs each proof in its own folder there, ``FORMAL_JOBS`` at a time
(``JOBS`` by default, which follows ``nproc``) or, under a parallel make
such as ``make ci``, as many as its job server allows, and passes only when
SymbiYosys reports ``PASS`` for every job. A counterexample, an undecided result, a tool error and a time-out all
fail the target. A bounded job passes when no assertion fails up to its
depth, and a cover job when every cover statement is reached. Each job has a limit of 900 seconds inside SymbiYosys (300 for the
victim choice) and 960 seconds outside it, which leaves room for a heavily
loaded machine.

The proof front end has no ``$onehot``, so the make fragment copies the SECDED
decoder with ``$onehot(syndrome)`` spelled out as ``syndrome != 0 &&
(syndrome & (syndrome - 1)) == 0``, which has the same meaning, and checks
that the rewrite took place. Every other file is read as it is.

Results
-------

.. list-table:: Results of ``make formal``
   :header-rows: 1
   :widths: 22 14 22 12 16 8 8

   * - Property
     - Unit (job)
     - Size
     - Engine
     - Bound
     - Result
     - Processor time (wall)
   * - Victim inside the way mask, on and never pending, victim found
       whenever an eligible way exists, same choice from the stage C sort
     - ``bw_repl`` (``repl_ways*``)
     - 8, 10, 12 and 16 ways
     - abc pdr
     - unbounded
     - proved
     - 0 to 1 s each (1 to 2 s)
   * - Same-ID order, every entry answered once, no starving or stalled
       entry, a waiting entry that leaves in the cycle after its
       predecessor, error flags, no offer of a held entry, head reported
       for the first line of an ID
     - ``bw_rob_order`` (``rob_order2``)
     - 2 entries, 2 IDs
     - abc pdr
     - unbounded
     - proved
     - 2 s (2 s)
   * - As above
     - ``bw_rob_order`` (``rob_order3``)
     - 3 entries, 2 IDs
     - abc pdr
     - unbounded
     - proved
     - 45 s (48 s)
   * - As above
     - ``bw_rob_order`` (``rob_order4_one_id``)
     - 4 entries, 1 ID
     - abc pdr
     - unbounded
     - proved
     - 194 s (199 s)
   * - As above, without same-ID order
     - ``bw_rob_order`` (``rob_order4``)
     - 4 entries, 2 IDs
     - abc pdr
     - unbounded
     - proved
     - 131 s (138 s)
   * - Same-ID order
     - ``bw_rob_order`` (``rob_order4_order``)
     - 4 entries, 2 IDs
     - abc bmc3
     - bounded, 16 cycles
     - no failure
     - 16 s (18 s)
   * - No write-back entry allocated or counted free before its B
     - ``bw_writeback`` (``writeback``)
     - 16 entries, 2 MSHRs, 4 lines
     - abc pdr
     - unbounded
     - proved
     - 10 s (8 s)
   * - In-flight count equal to the waiting read and write entries, and at
       most ``NUM_MSHRS + 16``
     - ``bw_writeback`` (``writeback_in_flight``)
     - 16 entries with at most 2 busy, 2 MSHRs, 4 lines
     - abc pdr
     - unbounded
     - proved
     - 32 s (33 s)
   * - Drained entry freed once no copy and no valid op in C or D needs it,
       entry matched by D kept while its op is in D, with three invariants
       of the marks
     - ``bw_writeback`` (``writeback_release``)
     - 16 entries with at most 4 busy, 2 MSHRs, 4 lines
     - abc pdr
     - unbounded
     - proved
     - 94 s (91 s)
   * - Stash flag and stash cost of a live MSHR as allocation wrote them,
       allocation of a free MSHR
     - ``bw_mshr`` (``mshr3``, ``mshr4``)
     - 3 and 4 MSHRs
     - abc pdr
     - unbounded
     - proved
     - under 1 s each (1 s each)
   * - Live threshold of every controller, of the fill and of the readback
       within ``THRESH_LIMITS``, threshold step within the limits of its
       period end, controller indices of the end pipeline valid, restart of
       every controller, controllers 1 and up unchanged in slice scope
     - ``bw_cost_period`` (``cost_parts2``, ``cost_parts3``)
     - 2 and 3 controllers
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 4)
     - proved
     - 4 s and 5 s (6 s and 8 s)
   * - One live MSHR per line, allocation of a free MSHR, victim legality in
       the pipeline
     - ``bw_tag_pipe`` with ``bw_mshr``, ``bw_replay_q`` and ``bw_repl``
       (``tag_pipe``)
     - 2 sets, 2 ways, 2 MSHRs, 4 lines
     - smtbmc bitwuzla
     - bounded, 20 cycles
     - no failure
     - 64 s (63 s)
   * - Reach of the bound above (cover statements)
     - ``bw_tag_pipe`` (``tag_pipe_reach``)
     - as above
     - smtbmc bitwuzla
     - 14 cycles
     - every cover reached
     - 139 s (137 s)

Every row is measured by ``make formal``, which prints the processor time that
SymbiYosys reports for each job and the wall time in parentheses. The figures
come from one run of ``make formal FORMAL_JOBS=2`` on the RTL of commit
``ded7cbd``, with way power-down. It passed all 14 jobs in 151 seconds of wall
time while a synthesis run ended beside it on the shared build machine
(8 cores, load average 3 to 5). The reach of the tag pipeline bound is the
longest job, at 139 seconds of processor time.

The reorder rows come from the harness and RTL of commit ``7f5ef97``, in
which a waiting entry can leave in the cycle after its predecessor. Only the
five jobs of the reorder harness were run there, two at a time (``make
formal FORMAL_JOBS_LIST="rob_order2 rob_order3 rob_order4 rob_order4_one_id
rob_order4_order" FORMAL_JOBS=2``), while top-level tests shared the
machine. All five passed in 248 seconds of wall time. The other jobs of
``make formal`` were not run on that commit.

The in-flight count row comes from ``make formal FORMAL_JOBS=2`` on commit
``aea09c7``, with cost weighted by queue depth, which passed all 17 jobs in
169 seconds of wall time. In that run ``tag_pipe`` used 61 s of processor
time (60 s wall), ``tag_pipe_reach`` 132 s (131 s) and ``writeback`` 8 s
(8 s).

The threshold controller rows come from a later run of ``make formal
FORMAL_JOBS=2`` on commit ``c63b4ae``, which passed all 16 jobs in 415
seconds of wall time while the load average of the shared machine stood
between 14 and 25. In that run ``tag_pipe`` used 140 s of processor time
(218 s wall) and ``tag_pipe_reach`` 265 s (375 s).

The release row comes from commit ``c056f8c``, on which only the five jobs
of the write-back and tag pipeline harnesses were run, two at a time through
their targets of the make fragment (``make -j2 build/formal/JOB.pass``), while
the load average of the shared machine stayed below 6. All five passed.
``writeback_release`` used 94 s of processor time (91 s wall), ``writeback``
12 s (10 s), ``writeback_in_flight`` 40 s (38 s), ``tag_pipe`` 106 s (104 s)
and ``tag_pipe_reach`` 231 s (227 s). The other jobs of ``make formal`` were
not run on that commit.

The runs below were made on earlier RTL, mostly on a heavily loaded machine,
and show why each job has a limit of 900 seconds. The first, before stage O
took over the data correction, ran four jobs at a time and passed in 262
seconds of wall time, with 100 seconds of processor time for ``tag_pipe``
and 174 for the reach job.

Once stage O took over the data correction, whose decoders now lie inside the
tag pipeline harness, ``make formal`` was run again with two jobs at a time,
while the load average of the shared machine stood between 30 and 58. The
first run passed ten jobs, and ``tag_pipe`` and ``tag_pipe_reach`` reached the
900-second limit, the reach with every cover statement but the reuse of a
freed MSHR. The two jobs were then run again. ``tag_pipe`` passed in 878 s of
wall time (126 s of processor time). ``tag_pipe_reach`` reached the limit once
more, and passed on a third run, alone, in 646 s (193 s of processor time). The
processor times are within a third of those of the first run, so the limit
was reached because of the load on the machine. The whole target has not passed in
one run on this RTL.

On the RTL with stash writes, ``make formal FORMAL_JOBS=2`` passed all 14 jobs
in 658 seconds of wall time while the load average of the shared machine stood
near 40. ``tag_pipe`` used 89 s of processor time (426 s wall) and
``tag_pipe_reach`` 157 s (576 s).

On an earlier RTL with way power-down, in which each slice gives the victim
unit the ways that are on, ``make formal FORMAL_JOBS=2`` passed all 14 jobs in one
run of 622 seconds of wall time, while the load average of the shared machine
stood near 25. ``tag_pipe`` used 132 s of processor time (246 s wall) and
``tag_pipe_reach`` 276 s (499 s).

Properties and assumptions
--------------------------

Victim choice
~~~~~~~~~~~~~

The harness drives the row (valid, pending and cost vectors), the way mask,
the ways that are on (``on``) and the ways with uncorrectable tags freely
every cycle. Whenever a way is in the mask, on and not pending, ``found`` is
set and the victim is such a way, below ``NUM_WAYS`` (``a_victim_legal``,
``a_victim_on``). The victim reports valid exactly when its way is valid. The
LFSR runs from its reset seed, and the proof holds for every state it can
reach.

The harness assumes that at least one way of the mask is on. The register
block refuses every write that would leave a partition's mask without a way
that is on (interface specification, section "Way power-down", "Refused
writes"). The properties do not depend on it: a copy of the harness without
this assumption passed ``repl_ways8`` and ``repl_ways16`` in one run outside
``make formal``.

Stage C of the tag pipeline sorts the row one cycle ahead and passes the sort
to ``bw_repl`` on the ``early_*`` inputs, with ``early_ok`` high when stage D
may use it. The harness drives these inputs as the pipeline does, which gives
the following assumptions:

- While ``early_ok`` is high, the sort is that of ``bw_repl_eligible`` over the
  same pending bits, costs, mask and ways on that ``bw_repl`` sees, and over
  the valid bits before the ways with uncorrectable tags are removed. The
  pipeline lowers ``early_ok`` when the op one stage ahead writes the row of
  the set (``d_forward``) and when the mask or the ways that are on change
  while the op waits in D (``d_mask_changed``). In every other cycle the
  row, mask and ways on of D are the registered copies of those that stage C
  sorted, and stage D only clears valid bits of ways whose tags are
  uncorrectable.
- While ``early_ok`` is low, the sort inputs are free, because they hold the
  sort of an older row.

A second ``bw_repl`` in the harness chooses from the row of D alone
(``early_ok`` tied low), and the proof shows that both make the same choice,
victim, valid flag and lowered costs in every cycle (``a_early_same``).

Reorder entries
~~~~~~~~~~~~~~~

The harness keeps, for every entry, whether it is live, whether its answer
has arrived, its ID and which live entries are older. It proves the
following at every cycle:

- An entry leaves by selection only when it is live and answered, and by
  bypass only when it is live and its answer arrives in that cycle.
- Selection and bypass never name the same entry in one cycle.
- An entry never leaves, by either path, while an older live entry of its ID
  remains. The proof allows no exception for a bypass in the cycle in which
  the older entry is selected.
- An offered entry is free, and below ``ENTRIES``.
- An answered entry at the head of its ID is passed over in fewer than
  ``ENTRIES`` cycles in which the unit takes an entry, so every entry is
  answered exactly once.
- While a linked entry whose answer arrived two or more cycles before has
  no older live entry of its ID, some entry is ready (``select_valid``,
  ``a_ready_when_eligible``). The unit registers each answer before it
  reaches the entry flags, so an entry is ready at the earliest two cycles
  after its answer. An entry whose predecessor left in the cycle before
  counts as eligible, although its wait flag is still set. The bound above counts only cycles in
  which an entry is taken, so without this property an entry that waits on
  a predecessor that has already left, or whose answer was lost, would stall
  the unit unnoticed.
- When such an entry's older entry of its ID left in the cycle before and
  the RAM stage can take an entry, an entry leaves in that cycle
  (``a_leave_behind_leave``). A same-ID chain that waits in the RAM
  therefore leaves at one entry per cycle.
- A line that arrives for a linked entry with no older live entry of its ID
  finds ``query_head`` high (``a_head_when_first``). This includes the cycle
  after the predecessor left, in which the entry's wait flag is still set
  and the unit compares the predecessor with the registered leave
  (``released``). Without it, the lines of an in-order same-ID stream
  would all go through the RAM, which no order property notices.
- The error flag in the record of a selected entry, and of the entry held in
  the RAM stage, is set exactly when the entry was allocated in error or an
  answer for it carried an error (``a_select_err``, ``a_held_err``).
- The ID in the record of a selected entry is the ID it was allocated with
  (``a_select_id``). The record is read through the one-hot pick, so this
  checks that read for every entry.
- An offered entry is never the entry held in the RAM stage of ``bw_resp``,
  whose record is still being read (``a_offer_not_held``).

The environment follows the ingress and the response unit:

- The ingress allocates only when ``avail`` is high.
- The slice answers each live entry once, at any cycle after its
  allocation, and names an entry below ``ENTRIES``. A real answer passes the
  request register of the ingress and stages A to D of a slice, so it comes
  four or more cycles after allocation, but the unit does not rely on this.
  An answer reaches the entry flags a cycle after it arrives, so an answer
  in the first link cycle reaches them in the join cycle. It keeps its done
  flag, because the join sets that flag only for an entry in error, and its
  error is merged into the record that the join writes.
  ``bw_rob_order_chk`` asserts in simulation that no answer comes in the
  allocation cycle (``a_answer_after_alloc``).
- Entries with ``err`` set are answered at allocation and get no slice answer.
- The harness models the RAM stage of ``bw_resp`` as it is written. The unit
  takes a selected entry whenever the stage is empty or is emptied in that
  cycle, and holds that entry until the R register is free. An arriving line
  bypasses the RAM when ``query_head`` is high, the R register is free and the
  stage is empty. Whether the R register is free is left to the solver in
  every cycle.

The harness uses IDs 0 and 1, which at 4 entries is enough for an entry of
another ID to sit between two of one ID. The proof sets the start values of the link record
(``link_info_q``), the burst records (``info_q``) and the tail live flags
(``tail_live_q``) to zero, so that the other 254 ID tails drop out of the
model. The two records are read only after a link has written them, and the
tail live flags are reset in the first cycle.

The proof runs at three sizes. At 2 and 3 entries with both IDs, and at 4
entries with ID 0 alone (``IDS`` set to 1), every property is proved without
a bound. At 4 entries with both IDs the properties other than same-ID order
are proved without a bound, and same-ID order is checked to a depth of 16
cycles from reset. A run of that job at 24 cycles, outside ``make formal``
on the RTL of commit ``c5f0aeb``, found no failure in 668 s of processor
time (679 s wall). Cover statements in a copy of the harness reach, by cycle
11, the bypass of an entry reused after a bypass, in the cycle after an
older entry of its ID left and with three entries live, so the 16 cycles
include the release from the registered leave and the late clear of a
bypassed entry. Longer sequences with an entry of another ID between two of one ID are
not covered at that size, but 3 entries with both IDs hold such a sequence
and are proved without a bound. The bounded job checks only the order
properties, because the others are proved without a bound at the same size.
With every property in it and answers allowed from the cycle after
allocation, the bounded job reached only depth 14 within its 900 seconds on
the loaded machine. An unbounded run of the order properties at 4 entries
with both IDs (abc pdr) was stopped after 15 minutes without an answer, on
the harness that still held answers back for three cycles.

As a check that the properties see a head reported or an entry made ready
too late, the five reorder jobs were run on copies of commit ``7f5ef97``
outside the repository, each with one deliberate test bug. The bounded job
``rob_order4_order`` checks only same-ID order, which neither bug breaks,
and passed with both.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - ``query_head`` leaves out the release, so an arriving line finds its
       entry at the head only once its wait flag is low
     - ``a_head_when_first`` fails at step 6 in ``rob_order2``,
       ``rob_order3``, ``rob_order4`` and ``rob_order4_one_id``
   * - the released entries are never taken (``behind_select`` and
       ``behind_bypass`` tied to zero), so a waiting entry is picked only
       once its wait flag is low
     - ``a_leave_behind_leave`` and ``a_ready_when_eligible`` fail at step
       6 in ``rob_order2``, ``rob_order3``, ``rob_order4`` and
       ``rob_order4_one_id``

In the shortest case of the first bug, entry 0 is allocated in error and
entry 1 of the same ID behind it. Entry 0 is selected in the cycle in which
entry 1 joins, and the line of entry 1 arrives in the next cycle, while its
wait flag is still set. In the shortest case of the second, entry 0 is
allocated in error and entry 1 of the same ID behind it, whose line arrives
while the R register is busy and goes to the RAM. Entry 0 is selected at
step 5, and at step 6 entry 1 is linked, complete and released, but no
entry is ready.

At 3 entries the index field of an answer can hold 3, which names no entry.
The harness must keep the arriving index below ``ENTRIES``, because an index
past the end reads the shadow state out of range, which the solver may set
freely. Before that limit was added, the 3-entry run failed at cycle 3 with a
bypass of entry 3 (``a_bypass_order``), a fault of the harness and not of
the RTL. The product has 128 read and 64 write entries, so every index it
receives names an entry. The proof covers ``bw_rob_order`` with a
model of the RAM stage, not the R register and RAM of ``bw_resp`` themselves.
In simulation ``bw_resp_chk`` checks the RAM hazards and the R and B
handshakes, and the top-level tests check the order of responses per ID at
the ports.

Write-back buffer
~~~~~~~~~~~~~~~~~

The harness marks an entry owed when the pipeline allocates it and clears the
mark when memory returns B with the entry's ID. It proves that an allocation
never names an owed entry and that no owed entry is free, so no entry is
counted in ``free_count`` or reused before its B. The pipeline allocates only
when ``free_count`` is not zero, sends victim data once for an entry that
waits for it, and orders copies only from live entries with room in the order
queues. Memory returns B only for a write whose AW was accepted and not yet
answered, at any time after that. AW, W, AR and R handshakes and read data are
free. Lines are limited to 4 values, which lets two entries of one line and
one of another line coexist.

Stage C is given by ``match_valid`` and ``match_line``, and ``advance`` moves
its op into D. These are free inputs, except that C is empty after a reset
cycle and holds its op while ``advance`` is low. The tag pipeline harness
asserts both facts of ``bw_tag_pipe`` within its bound (``a_match_line_held``,
``a_match_valid_held``, ``a_match_empty_after_reset``). Allocations and copy
orders may come in any cycle, not only when D advances.

In a job of its own (``writeback_release``), the harness follows the op that
D took from C, with the entry that C matched for it, and proves two rules of
release. A drained entry with no copy to read, no copy ordered in the cycle
and a line that no valid op in C or D holds is free in the next cycle
(``a_drained_free``), so an idle slice frees it. The entry that the op in D
matched is not freed while that op is in D (``a_d_entry_kept``). The proof
needs three invariants of the marks, which it proves too: the marks of D name
only live entries of the line in D (``a_marks_in_d``), the entry that D
matched is marked (``a_d_match_marked``), and a line has at most one newest
matchable entry. The pipeline keeps at most four entries busy in this job
(``RELEASE_ENTRIES``), which still holds two entries of one line beside an
entry of another. With all 16 entries (``RELEASE_ENTRIES=16`` in a copy of
the proof file) the job was proved on commit ``c056f8c`` in 770 s of
processor time (860 s wall, load average 12 to 14), too close to its limit of
900 seconds for CI.

Of the Bs that no entry waits for (interface specification, section
"Unexpected memory responses"), only one that arrives between the AW handshake
and the last W beat of its entry is among the inputs of the proof. The others
are covered by the checker and the slice tests alone. A version of the harness that let memory send a B
with any of the 64 IDs in any cycle, and cleared the mark only for a B after
the entry's AW handshake, reached the 900-second limit of ``make formal``
undecided in its one run and was not kept.

The same harness, in a job of its own (``writeback_in_flight``), proves that
the in-flight count of queue depth weighting (``in_flight``) equals the number
of miss entries in ``read_wait_q`` plus the number of writes in ``aw_sent_q``
in every cycle, and that it never exceeds ``NUM_MSHRS + 16``
(``a_in_flight_waiting``, ``a_in_flight_bound``). In both jobs the pipeline
orders a read for a miss entry only while the entry owes no read, from its
read order to its second taken beat, because stage D sends one fetch per
MSHR. In the count job the pipeline also keeps at most two write-back
entries busy (``COUNT_ENTRIES``), so that only entries 0 and 1 are ever used,
because an allocation takes the lowest free entry. With all 16 entries in
use, the count job reached the 900-second limit undecided in its one run, on
commit ``8b57029``. With three busy entries it passed in 354 s of wall time
(273 s of processor time), and two were kept to spare CI time. R beats keep every ID, every ``rlast`` and every
cycle, so a beat before the AR handshake, a third beat and a beat for a free
entry are all among the inputs. Bs are limited as above, which still lets a
B arrive between the AW handshake and the last W beat of its entry.

MSHR file
~~~~~~~~~

The harness keeps, for every entry, whether it is live and the stash flag and
stash cost that its allocation wrote. It proves that an allocation takes an
entry below ``NUM_MSHRS`` that is not live, and that the fixed fields read for
a live entry (the read port of the fill op) carry the stash flag and cost of
its allocation, so no merge, target or release of any entry changes them.

The environment follows the tag pipeline, which is also what ``bw_mshr_chk``
asserts in simulation. At most one of allocation, target, merge and release
comes in one cycle. An allocation comes only while ``free_count`` is not zero,
because admission reserves a free entry. A target is added, a merge marked and
an entry released only for a live entry, and a target only while the entry
holds fewer than four. Every field of an allocation, the read indices and the
line compared are free. Sizes 3 and 4 take in a file whose size is not a power
of two, where an index can name no entry.

Threshold controllers
~~~~~~~~~~~~~~~~~~~~~

The harness runs ``bw_cost_period`` alone and drives every setting, the
restart and load pulses, the scope and select, the fill's controller and the
trained fill freely in every cycle. It proves, whenever the lower limit is at
most the upper one, that the live threshold of each controller (the stored
threshold, or ``THRESH_INIT`` in a load or restart cycle, clamped into the
limits), the threshold of the fill being classified and the readback all lie
within ``THRESH_LIMITS`` (``a_live``, ``a_fill_live``, ``a_read_live``). The
fill and readback properties are also written as clocked ``assert property``
statements of one expression. The proof also shows that the captured live
threshold and the stepped threshold of a period end lie within the limits
captured with them (``a_end_live``, ``a_step_live``), that the readback of the
fill's own controller equals the fill's threshold and CS state
(``a_read_is_fill``), and that the controller index of each end pipeline stage
and of the delayed issued sum names a controller (``a_end_index``,
``a_closing_index``, ``a_delta_index``).

The harness keeps the previous cycle's settings and controller state. After a
restart cycle, every controller holds the ``THRESH_INIT`` value of that cycle,
the automatic CS state on, a previous average and a sum of 0 and a count of
at most one, and neither end stage is busy (``a_restart_state``,
``a_restart_drops_ends``). After a cycle in slice scope with neither a restart
nor a load, controllers 1 and up hold the state of that cycle
(``a_slice_quiet``).

The environment follows the register block and the cost unit. The select and
the fill's controller are below ``NUM_PARTS``, because the register block
refuses a larger ``THRESH_SELECT`` or ``PART_MAP`` field. The fill's
controller is 0 in slice scope, as ``bw_cost`` chooses it. ``PERIOD`` lies
within 4 to 16 and the mode is never 3, because both are refused. The scope
changes only in a cycle with a restart, because the register block sends the
new scope and the restart pulse to the slices in the same cycle. The limits
are not ordered by an assumption, because every property states its own
condition. Three controllers take in a count whose index can name no
controller.

The proof is by k-induction of depth 4. Its base case covers only the first 4
cycles after reset, in which no period can end, so a fault in the step shows
as a failed induction step and an undecided result, which fails ``make
formal`` as every result other than a pass does. The classification compare
of ``bw_cost``, which does not build the clamped threshold, is checked in
simulation only (``a_class_against_live`` in ``bw_cost_chk``).

Tag pipeline
~~~~~~~~~~~~

The harness runs ``bw_tag_pipe`` with its MSHR file, replay queue, tag and
state arrays (behavioural, 2 sets) and ``bw_repl``, which takes the stage C
sort from the pipeline as in the slice. Its way power vector holds every way
looked up, eligible and running, and ``bw_repl`` sees every way on, so no way
drains, sleeps or wakes in this proof. It rebuilds the MSHR file from the
commit record: an outcome of miss or self-fill allocates the
recorded MSHR for the recorded line, and a fill commit frees it. It checks
that no two live MSHRs hold one line, that the fill buffer allocation and the
commit record agree, that an allocation takes a free MSHR and a fill frees a
live one, and that every victim taken lies in the requester's way mask and is
not pending. It also checks what the write-back proof assumes of stage C: the
line and valid bit that the pipeline gives the write-back buffer hold while
``advance`` is low, and C is empty after a reset cycle.

The four port inputs carry any request on 4 lines, and the maintenance port
carries any line op on those lines or any set op, with any settings. The
settings may change only in a cycle in which the port offers no op and every
op it gave the slice has been reported done. The pipeline registers the
settings and relies on this, and the maintenance engine changes them only when
it starts an operation or a drain from idle, after the last report of the one
before (``bw_maint_chk``: ``a_cfg_stable``, ``a_valid_active`` and
``a_done_idle``).
The data path is free: fill-ready events come at any time after a miss for any
live MSHR without a fill op in flight, the fill buffer, data array, write-back
buffer and cost learning return any values (the data array any codewords, which
the decoders of stage O in the harness correct), and the output queues may refuse
answers at any cycle, which holds the pipeline. The way masks of the next
cycle (``next_way_mask``) may change every cycle. Tags may hold any value from
power-up, so tag errors and their corrections are part of the search.

This proof is bounded. It covers every input sequence of 20 cycles from reset,
which holds the reset walk of the state array and several ops from A to D. The
job ``tag_pipe_reach`` runs the cover statements of the harness to 14 cycles
and fails when one is not reached. It reaches the first miss at cycle 6, a
merge into a live MSHR, a replay of an op whose line has a live MSHR and a
finished maintenance op at cycle 7, a fill commit at cycle 10 and the reuse of
a freed MSHR at cycle 11. Longer sequences are not covered, such as a replay
queue with several waiting ops that are woken in turn. An unbounded attempt
(abc pdr on the same harness) ran for ten minutes without an answer on the RTL
before the stage C sort, and it was not repeated.

Way power-down
~~~~~~~~~~~~~~

Of way power-down, only the victim choice is proved: the victim is always a
way that is on, at 8, 10, 12 and 16 ways without a bound (``a_victim_on`` and
``a_found`` in ``repl_ways*``), and the stage C sort takes the same ways on as
stage D (``a_early_same``). The way power controller, the refusals of the
register block, the drain walk of the maintenance engine, the RAM shutdown and
the slice's use of the looked-up and shut-down vectors are in no proof. They
are checked in simulation alone, by the bound checkers in the last four rows
of the checker table below, in every top-level test and in the unit tests of
the controller and the tag pipeline.

Planted bugs
------------

Each harness was run against a copy of its unit with a deliberate test bug,
to show that the properties can fail. The table lists these deliberate test
bugs, each run once on the current RTL. The runs are not part of ``make
formal``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Deliberate test bug
     - Job
     - Property that failed
   * - ``bw_repl_eligible``
     - pending ways stay eligible
     - ``repl_ways16``
     - ``a_found`` and ``a_victim_legal``, at cycle 1
   * - ``bw_repl``
     - an eligible way that turned invalid is not moved to the invalid
       candidates (``lost_valid`` tied to zero)
     - ``repl_ways8``
     - ``a_early_same``, at cycle 1
   * - ``bw_repl_eligible``
     - ways that are not on stay eligible
     - ``repl_ways8``
     - ``a_found`` and ``a_victim_on``, at cycle 1
   * - ``bw_repl``
     - the sort of stage D takes every way as on
     - ``repl_ways8``
     - ``a_early_same``, at cycle 1
   * - ``bw_rob_order``
     - a new entry never waits behind the tail of its ID
     - ``rob_order2``, ``rob_order4_one_id`` and ``rob_order4_order``
     - same-ID order of a bypass, at cycle 6 (cycle 8 with one ID)
   * - ``bw_rob_order``
     - the link step counts a tail that left in the cycle before as live
     - ``rob_order2`` and ``rob_order3``
     - ``a_ready_when_eligible``, at cycle 8
   * - ``bw_rob_order``
     - the join writes the done flag from the allocation error, which drops an
       answer that came while linking (the RTL before answers were kept)
     - ``rob_order2``
     - ``a_ready_when_eligible``, at cycle 5
   * - ``bw_rob_order``
     - an error answer in the first link cycle is not carried into the join
     - ``rob_order2``
     - ``a_select_err``, at cycle 5
   * - ``bw_rob_order``
     - the record read drops entry 1 from the one-hot pick
     - ``rob_order2``
     - ``a_select_err``, at step 6 of the trace
   * - ``bw_rob_order``
     - the ID of the selected record is always that of entry 0
     - ``rob_order2``
     - ``a_select_id``, at step 6 of the trace
   * - ``bw_writeback``
     - an entry in flight drains without waiting for B
     - ``writeback``
     - no owed entry free, at cycle 7
   * - ``bw_writeback``
     - marks compare the line in C whether or not C holds an op, and a mark
       is kept until that line changes (``seen_before_q``, the earlier RTL)
     - ``writeback_release``, bounded to 24 cycles
     - ``a_drained_free``, at step 9, with C empty since reset
   * - ``bw_writeback``
     - a drained entry is released whatever the marks of D say
     - ``writeback_release``, bounded to 24 cycles
     - ``a_d_entry_kept``, at step 9
   * - ``bw_tag_pipe_decide``
     - no recheck against an allocation by the op one ahead
     - ``tag_pipe``
     - one live MSHR per line, at cycle 8
   * - ``bw_mshr``
     - adding a target clears the entry's stash flag
     - ``mshr3``
     - ``a_stash_fixed``, at cycle 3
   * - ``bw_cost_period``
     - the fill's threshold is clamped to one above the upper limit
     - ``cost_parts3``
     - ``a_fill_live``, in the base case
   * - ``bw_cost_period``
     - the downward step is not clamped to the lower limit
     - ``cost_parts3``
     - ``a_step_live``, in the induction step (undecided)
   * - ``bw_cost_period``
     - the end stage takes the index one above the fill's controller
     - ``cost_parts3``
     - ``a_end_index``, in the induction step (undecided)
   * - ``bw_cost_period``
     - a restart leaves the issued sums alone
     - ``cost_parts3``
     - ``a_restart_state``, in the base case
   * - ``bw_cost_period``
     - the fill takes controller 1 whenever ``THRESH_SELECT`` is not 0
     - ``cost_parts3``
     - ``a_read_is_fill``, in the base case

The two ``writeback_release`` rows ran as a bounded check of 24 cycles with
smtbmc and bitwuzla, on a copy of the harness without the three invariants of
the marks, because the first bug has no ``seen_held_q``. Each failed within
90 s of wall time. On the unchanged RTL of commit ``c056f8c`` the same copy
found no failure in 24 cycles.

The late release in the second ``bw_rob_order`` row keeps order and the
starvation bound, because the new entry is released when the slot of the
departed tail is next taken. It failed no property until
``a_ready_when_eligible`` was added.

Mutants proved equal
--------------------

``make mutants`` reruns the proofs of the surviving mutants listed in
``dv/tests/cases/mutants/equivalent.txt`` in place of their tests. The methods ``rtl``
and ``reset`` run ``dv/mutants/equiv_rtl.py`` on two copies of the sources,
one with the mutant applied. It rewrites ``$onehot`` in the SECDED decoder as
``make formal`` does. The ``reset`` method compares the outputs of both
copies in every cycle after one reset cycle with ABC's ``pdr``. Registers
that the reset leaves alone start at zero in both copies, but RAM contents
start free and independent in each copy, so a view must clear or shut down
every RAM before it is read. The ``merged`` method runs ABC's ``scorr``
ahead of ``pdr``, so that the registers which induction shows equal in both
copies are merged before the search. It suits views with large RAMs. M057
took 64 seconds with ``reset`` and was undecided after 900 seconds with
``merged``, so each row names its own method.

M053 drops the lookup gating from the valid bits of the early victim sort in
stage C, so a way whose tags the op did not read can count as valid there.
The view ``dv/mutants/bw_tag_pipe_lookup_seen.sv`` connects stages T and C
(``bw_tag_pipe_lookup``, with its tag and state arrays), the decision of
stage D and ``bw_repl`` as the tag pipeline and the slice do, and compares
every output except the early sort registers, which only feed ``bw_repl``.
It keeps every way shut down and out of use in reset, as the way power
controller does, and lets no op enter stage T in reset or before the state
walk ends, as admission does. Stage D clears the valid bit of every way
outside the lookup, and ``bw_repl`` moves an eligible way that is not valid
in D to the invalid candidates, so both copies pick the same victim and
report the same valid flag and lowered costs.

.. list-table:: M053 proofs with the ``merged`` method (``dv/mutants/run.py --ids M053``, 149 s in all)
   :header-rows: 1

   * - Ways
     - Sets
     - Result
     - SymbiYosys wall time
   * - 2
     - 2
     - equal
     - 9 s
   * - 3
     - 4
     - equal
     - 22 s
   * - 4
     - 4
     - equal
     - 30 s
   * - 8
     - 2
     - equal
     - 84 s

At 16 ways and 2 sets the proof was undecided after 600 seconds, and so it
was at 8 ways and 16 sets, the size of the min build. The proof at 8 ways
and 16 sets passed in 150 seconds in a copy of ``equiv_rtl.py`` that starts
the RAMs of both copies at zero, which is not the committed method. Without
``scorr``, the proof at 2 ways and 2 sets was undecided after 600 seconds.
The netlist method could not be used, because its equivalence checker found
the copies different on the tag syndrome (``d_syndrome``), which the mutated
line does not reach. Its reference leaves the tag RAM free after the shutdown
fills it with unknown values (see ``tools/README.rst``).

The tag arrays in this proof hold only words written with their check bits,
or zeros after a shutdown, so no way is ever uncorrectable there. The victim
choice jobs of ``make formal`` drive uncorrectable ways freely against the
same correction in ``bw_repl``, with a stage C sort that, like the mutant,
ignores the lookup.

Four deliberate test bugs were applied to copies of the tree, and the proof
at 4 ways and 4 sets was run on each. Two of them made the mutant differ from
the design, which shows that the proof reaches the victim choice.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - ``bw_tag_pipe_decide`` does not clear the valid bit of a way outside
       the lookup
     - not equal at step 7, on the victim, the decision and the new row
   * - ``bw_repl`` does not add the ways that lost their valid bit to the
       invalid candidates (``early_now_invalid`` without ``lost_valid``)
     - not equal at step 2, on the victim, its valid flag, the decision and
       the new row
   * - ``bw_repl`` counts every eligible valid way of the early sort as
       lost (``lost_valid`` without ``& ~valid``)
     - equal
   * - the view takes the early sort also when the op ahead forwards its row
       (``early_ok`` without ``d_forward``)
     - equal

With the third bug, both copies take every eligible way as an invalid
candidate, whatever stage C sorted. The fourth leaves M053 equal because
stage D gates every valid bit with the lookup, forwarded row or not.

Five rows drawn on the threshold controllers and on supply faults survive,
and each is proved equal to the design.

.. list-table:: Proofs of rows M062 to M065 and M074 (``dv/mutants/run.py --ids M062 M063 M064 M065 M074``)
   :header-rows: 1

   * - Row
     - Mutant
     - Method and sizes
     - Why it is equal
   * - M062, M063
     - ``bw_cost_period`` declares one period count (M062) or one high-cost
       count (M063) more than there are controllers
     - ``netlist``, 16, 7, 4 and 1 partitions
     - every read of a controller compares its index with ``NUM_PARTS``,
       and no write reaches the extra entry, so it stays at its reset value
       and is never read
   * - M064
     - the lower clamp of the fill's threshold also replaces a threshold
       equal to the lower limit
     - ``netlist``, 16, 7, 4 and 1 partitions
     - the replacement writes the value that is already there
   * - M065
     - ``delta_ctrl_q`` resets to all ones instead of 0
     - ``netlist``, 16, 7, 4 and 1 partitions
     - the index differs only in the first cycle after reset, when
       ``delta_q`` is 0, so the sum written back is unchanged whichever
       controller it names, and no period end, which reads that sum, can
       fall in that cycle
   * - M074
     - ``bw_way_power`` drives a fault of 1 for every way that the build
       lacks
     - ``netlist`` on ``dv/mutants/bw_way_power_seen.sv``, 1 slice and 8
       ways, 3 and 12, 5 and 10
     - the register block masks the fault vector with the built ways, and
       it is the only reader of the vector

The fill's partition and the threshold scope are free inputs of
``bw_cost_period`` in these proofs, so they also cover partitions that name
no controller. The view of M074 masks
the fault vector as ``bw_regs_ways`` does before ``WAY_FAULT`` and
``IRQ_STATUS`` bit 6. The ``rtl`` method fails on it, because that method
compares every internal signal by name, and the unmasked vector inside the
view differs. The ``reset`` method also proved M074 at the three sizes, and
the ``rtl`` method M064 at the four. On the default and max builds, which have 16 ways, the mutated
line is not elaborated.

The five rows took 25, 28, 28, 165 and 11 seconds, every size included. As
a check that the method sees a fault in these units, it finds M069 (a
``THRESH_INIT`` write that neither bypasses nor loads, which ``top_thresh``
kills) not equal at 4 partitions, and M073 (the fault of every built way
tied to 1) not equal on the view at 1 slice and 8 ways. The ``reset`` method
also finds M073 not equal there.

Five rows drawn on cost weighting by queue depth survive their tests and
are proved equal to the design.

.. list-table:: Proofs of rows M081 to M084 and M086 (``dv/mutants/run.py --ids M081 M082 M083 M084 M086``)
   :header-rows: 1

   * - Row
     - Mutant
     - Method, module and sizes
     - Why it is equal
   * - M081
     - the lint sink of the fill's depth and weight in stage A is tied to 1
     - ``reset``, ``bw_tag_pipe_admit``, 2048 and 16 sets
     - the sink drives nothing
   * - M082, M084
     - a self-fill event carries a depth of all ones (M082) or a weight of
       255 (M084)
     - ``reset``, ``dv/mutants/bw_fill_buf_seen.sv``, 2 and 4 MSHRs
     - the other of the two stays 0, and the tag pipeline uses them only as
       their product
   * - M083
     - a self-fill event carries an error
     - ``reset``, ``dv/mutants/bw_fill_buf_seen.sv``, 2 and 4 MSHRs
     - stage A copies the error bit into the fill op, and nothing reads it
       there
   * - M086
     - a line copied from the write-back buffer carries a depth of all ones
     - ``netlist``, ``dv/mutants/bw_writeback_seen.sv``, 16, 48 and 64 MSHRs
     - the copy carries a weight of 0 in the same cycle, and the mutated
       line drives no register

The view of M082, M083 and M084 shows the fill event's depth and weight as
zero where either of them is zero, so equal outputs give equal discounts. It
leaves out the error bit of the event. A search of ``rtl/`` and
``dv/checkers/`` for reads of ``fill.err``, ``fill_data.err`` and of whole
ops finds only stage A's copy into the op, the copies of the op from stage
to stage and the lint sinks, so no logic reads ``op.fill.err``. The hold
assertions ``a_fill_hold`` (``bw_fill_buf_chk``) and ``a_fill_stable``
(``bw_tag_pipe_chk``) still compare the whole event with ``$stable``, error
bit included. The view does not cover them, so a held self-fill event whose
error bit changed would not be seen by this proof. The view also leaves out
the read port of the fill buffers, whose data, merge masks and poison come
from the pins alone and never from a fill event. With that port in the view,
Yosys did not finish its AIG model of the pair at 2 MSHRs within 300
seconds. At 16 MSHRs, the size of the min build, the proof of M082 was
undecided after 300 seconds.

The view of M086 drives every input of ``bw_writeback`` from a pin and
shows only the depth and weight of the fill buffer port, zeroed as above.
The search finds ``fb.depth`` read by the fill buffers, which pass it on in
the event, and by ``a_fill_depth`` in ``bw_writeback_chk``, which looks at it
only in the cycle after a read beat, when ``a_r_taken`` checks that the port
carries that beat. The ``reset`` and ``merged`` methods were undecided after 500
and 600 seconds on an earlier view of the memory master at 4 MSHRs. The
``rtl`` method stops at the memory cells of the write-back buffer. A copy
of it that maps those cells to registers found the view different, and the
cause was not looked into. The ``netlist`` method proves the view at 16, 48 and 64 MSHRs.

.. list-table:: Run of ``dv/mutants/run.py --ids M082 M083 M084 M086 --jobs 2`` on commit ``ee85cd9`` (81 s in all, largest process 1.1 GB)
   :header-rows: 1

   * - Row
     - Result
     - Runner time, every size included
   * - M082
     - equivalent
     - 35 s
   * - M083
     - equivalent
     - 26 s
   * - M084
     - equivalent
     - 45 s
   * - M086
     - equivalent
     - 36 s

As a check that the proofs see a real difference, each was run in a copy of
the tree outside the repository with a deliberate test bug.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - M082 on a copy whose self-fill event also carries a weight of all
       ones, so the product differs
     - not equal at 2 MSHRs in step 1, on the depth and weight
   * - M083 on the view with the error bit as an output
     - not equal at 2 MSHRs in step 1, on the error bit
   * - M086 on a copy whose copy path also carries a weight of all ones
     - not equal at 16 MSHRs, on ``fb_depth``
   * - M086 on a view that shows the depth without zeroing it
     - not equal at 16 MSHRs

Checkers in simulation
----------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - One live MSHR per line, allocation of a free entry
     - ``bw_mshr_chk``: ``a_unique_line``, ``a_alloc_free_entry``,
       ``a_release_live``
   * - Stash fields of a live MSHR unchanged after allocation
     - ``bw_mshr_chk``: ``a_stash_fixed``
   * - Live threshold of every controller within ``THRESH_LIMITS``,
       classification against the fill controller's live threshold, valid
       controller indices, restart and load of every controller, controllers
       1 and up unchanged in slice scope
     - ``bw_cost_chk``: ``a_live_thresh_within_limits``,
       ``a_fill_thresh_within_limits``, ``a_thresh_within_limits``,
       ``a_class_against_live``, ``a_fill_controller``,
       ``a_commit_part_in_range``, ``a_end_index_valid``,
       ``a_closing_index_valid``, ``a_delta_index_valid``,
       ``a_end_pipeline_distinct``, ``a_restart_drops_ends``,
       ``a_restart_state``, ``a_load_state``, ``a_slice_scope_readback``,
       ``a_slice_scope_quiet``
   * - Victim legality, victim never a way that is not on
     - ``bw_repl_chk``: ``a_found``, ``a_victim_legal``, ``a_victim_on``, and
       ``bw_tag_pipe_chk``: ``a_victim_legal``
   * - Same choice from the stage C sort as from the row of stage D
     - ``bw_repl_chk``: ``a_victim_rule`` and ``a_cost_after``, which restate
       the choice from the row of stage D
   * - Same-ID order, answered once, no starving entry, no offer of a held
       entry
     - ``bw_rob_order_chk``: ``a_select_answered``, ``a_bypass_unanswered``,
       ``a_select_in_order``, ``a_bypass_in_order``, ``a_no_starving``,
       ``a_two_leaves_differ``, ``a_offer_not_held``
   * - A complete waiting entry is selectable in the cycle after its
       predecessor left, and selected while waiting in no other cycle
     - ``bw_rob_order_chk``: ``a_ready_behind_leave``,
       ``a_select_behind_leave``
   * - No answer in the allocation cycle (assumed by the reorder proof)
     - ``bw_rob_order_chk``: ``a_answer_after_alloc``
   * - No write-back entry freed before its B
     - ``bw_writeback_chk``: ``a_alloc_not_owed``, ``a_free_not_owed``
   * - A drained write-back entry is freed in the next cycle once no copy
       and no valid op in C or D needs it, and the entry that the op in D
       matched is kept while that op is in D
     - ``bw_writeback_chk``: ``a_drained_free``, ``a_d_entry_kept``
   * - Stage C holds its op while the pipeline stands (assumed by the
       write-back proof)
     - ``bw_writeback_chk``: ``a_match_held``
   * - In-flight count equal to the waiting read and write entries, within
       its bound, and the depth and weight of every fill event
     - ``bw_writeback_chk``: ``a_in_flight_waiting``, ``a_in_flight_open``,
       ``a_in_flight_bound``, ``a_fill_depth``
   * - Way states step on, draining, off and waking as written, with the
       supply request and the slice vectors derived from them
     - ``bw_way_power_chk``: ``a_state_step``, ``a_reset_waking``,
       ``a_off_after_power_good``, ``a_on_after_power_good``,
       ``a_eligible_when_on``, ``a_lookup_when_on_or_draining``,
       ``a_req_follows_state``, ``a_supply_off_only_in_shutdown``,
       ``a_copies_equal`` and the rest of the checker
   * - ``WAY_ENABLE``, ``WAY_MASK`` and ``MAINT_CMD`` writes are refused
       exactly for their causes, a refused write changes no way, and every
       mask keeps a way that is on and not draining
     - ``bw_regs_chk``: ``a_way_enable_refusal``, ``a_way_mask_refusal``,
       ``a_maint_refused_in_transition``, ``a_refused_keeps_ways``,
       ``a_mask_has_usable_way``
   * - A drain is a clean-invalidate set walk of the leaving ways, which
       leaves the software status alone
     - ``bw_maint_chk``: ``a_drain_settings``, ``a_drain_walks_sets``,
       ``a_drain_silent``, ``a_drain_done_ends``
   * - No access to the RAMs of a way that is not looked up or is shut down
     - ``bw_ram_1rw_chk``: ``a_no_request_in_shutdown``, and
       ``bw_tag_pipe_chk``: ``a_tag_no_access_in_shutdown``,
       ``a_tag_write_looked_up``, ``a_data_way_looked_up``
