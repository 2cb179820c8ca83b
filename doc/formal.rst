Formal proof guide
==================

A few rules of the cache are hard to break in simulation and easy to state as
safety properties: one live MSHR per line, legal victims, same-ID response
order, one answer per reorder entry and no write-back entry reused before its
B. SymbiYosys proves them on small instances of the RTL. Each harness in
``dv/formal`` instantiates one unit, drives its inputs freely within the
assumptions listed below and keeps a shadow of the unit's bookkeeping from its
ports. The same properties are also concurrent assertions in the bound
checkers of ``dv/checkers``, so every simulation of ``make test`` checks them
at full size.

The results below were taken before the stage C victim sort, the two-cycle
reorder linking and the maintenance fixes were merged. On the merged RTL
``make formal`` fails: the victim harness leaves the new sort inputs of
``bw_repl`` free, the reorder harness finds a starving entry at step 9, and
the tag pipeline harness no longer elaborates. The concurrent assertions in
the checkers still run in every simulation.

Running the proofs
------------------

You run every proof with ``make formal``, which is part of CI. The make
fragment ``dv/formal/formal.mk`` writes an absolute file list of the RTL into
``build/formal``, runs each proof in its own folder there, two at a time
(``FORMAL_JOBS``), and passes only when SymbiYosys reports ``PASS`` for every
job. A counterexample, an undecided result, a tool error and a time-out all
fail the target. Each job has a limit of 900 seconds inside SymbiYosys (300
for the victim choice) and 960 seconds outside it, which leaves room for a
heavily loaded machine.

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
     - Unit
     - Size
     - Engine
     - Bound
     - Result
     - Processor time (wall)
   * - Victim inside the way mask and never pending, victim found whenever
       an eligible way exists
     - ``bw_repl``
     - 8, 10, 12 and 16 ways
     - abc pdr
     - unbounded
     - proved
     - under 1 s each (1 to 2 s)
   * - Same-ID order, every entry answered once, no starving entry
     - ``bw_rob_order``
     - 4 entries, 2 IDs
     - abc pdr
     - unbounded
     - proved
     - 78 s (347 s)
   * - No write-back entry allocated or counted free before its B
     - ``bw_writeback``
     - 16 entries, 2 MSHRs, 4 lines
     - abc pdr
     - unbounded
     - proved
     - 11 s (32 s)
   * - One live MSHR per line, allocation of a free MSHR, victim legality in
       the pipeline
     - ``bw_tag_pipe`` with ``bw_mshr``, ``bw_replay_q`` and ``bw_repl``
     - 2 sets, 2 ways, 2 MSHRs, 4 lines
     - smtbmc bitwuzla
     - bounded, 20 cycles
     - no failure
     - 99 s (413 s)

Every row is measured by ``make formal``, which prints the processor time that
SymbiYosys reports for each job and the wall time in parentheses. The run
took two jobs at a time on the shared build machine while its load average was
about 60 on 8 cores, and the whole target took 450 seconds of wall time. On
that machine under a load of about 40, the reorder entry job took 77 seconds
and the tag pipeline job 178 seconds of wall time. From the processor times,
the target should take about three minutes on two free cores, which has not
been measured.

Properties and assumptions
--------------------------

Victim choice
~~~~~~~~~~~~~

The harness drives the valid, pending, mask and cost vectors freely every
cycle. Whenever a way is in the mask and not pending, ``found`` is set and
the victim is such a way, below ``NUM_WAYS``. The victim reports valid exactly
when its way is valid. The LFSR runs from its reset seed, and the proof holds
for every state it can reach. No assumption is made.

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

The ingress allocates only when ``avail`` is high, and the slice answers each
live entry once, no sooner than two cycles after its allocation. The shortest
path through a slice is far longer. Note that an answer in the cycle after
allocation would be lost, because linking writes the entry's done flag in that
cycle, and the entry would never leave. Entries with ``err`` set are answered at allocation and get no
slice answer. A bypass is offered only when ``query_head`` is high, as
``bw_resp`` does. The harness uses IDs 0 and 1, which is enough for an
entry of another ID to sit between two of one ID. The proof sets the start
values of the link record (``link_info_q``), the burst records (``info_q``)
and the tail flags (``tail_valid_q``) to zero, so that the other 254 ID tails
drop out of the model. The two records are read only after a link has written
them, and the tail flags are reset in the first cycle. The proof covers ``bw_rob_order`` alone, not the R register
and RAM stage of ``bw_resp``. The response unit's stage ordering is checked
in simulation by ``bw_resp_chk``.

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

Tag pipeline
~~~~~~~~~~~~

The harness runs ``bw_tag_pipe`` with its MSHR file, replay queue, tag and
state arrays (behavioural, 2 sets) and ``bw_repl``. It rebuilds the MSHR file
from the commit record: an outcome of miss or self-fill allocates the
recorded MSHR for the recorded line, and a fill commit frees it. It checks
that no two live MSHRs hold one line, that the fill buffer allocation and the
commit record agree, that an allocation takes a free MSHR and a fill frees a
live one, and that every victim taken lies in the requester's way mask and is
not pending.

The four port inputs carry any request on 4 lines, and the maintenance port
carries any line op on those lines or any set op, with any settings. The data
path is free:
fill-ready events come at any time after a miss for any live MSHR without a
fill op in flight, the fill buffer, data array, write-back buffer and cost
learning return any values, and the output queues may refuse answers at any
cycle, which holds the pipeline. Way masks may change every cycle. Tags may
hold any value from power-up, so tag errors and their corrections are part of
the search.

This proof is bounded. It covers every input sequence of 20 cycles from
reset, which is the reset walk of the state array and four successive ops
from A to D. That reaches a miss with a second op to its line one, two or
three stages behind it, the fill and reuse of an MSHR, and a replay of an op
that met a live MSHR. It does not cover longer sequences, such as a replay
queue with several waiting ops that are woken in turn. An unbounded attempt
(abc pdr on the same harness) ran for ten minutes without an answer and is
not part of the target. Without the recheck in D against the op one ahead
(a deliberate test bug, applied to a copy), the check fails at cycle 8.

Planted bugs
------------

Each harness was run once against a copy of its unit with one deliberate
test bug, to show that the properties can fail. These runs are not part of
``make formal``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Deliberate test bug
     - Property that failed
   * - ``bw_repl``
     - pending ways stay eligible
     - victim legality, at cycle 1
   * - ``bw_rob_order``
     - a new entry never waits behind the tail of its ID
     - same-ID order of a bypass, at cycle 5
   * - ``bw_writeback``
     - an entry in flight drains without waiting for B
     - no owed entry free, at cycle 6
   * - ``bw_tag_pipe``
     - no recheck against an allocation by the op one ahead
     - one live MSHR per line, at cycle 8

Checkers in simulation
----------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - One live MSHR per line, allocation of a free entry
     - ``bw_mshr_chk``: ``a_unique_line``, ``a_alloc_free_entry``,
       ``a_release_live``
   * - Victim legality
     - ``bw_repl_chk``: ``a_found``, ``a_victim_legal``, and
       ``bw_tag_pipe_chk``: ``a_victim_legal``
   * - Same-ID order, answered once, no starving entry
     - ``bw_rob_order_chk``: ``a_select_answered``, ``a_bypass_unanswered``,
       ``a_select_in_order``, ``a_bypass_in_order``, ``a_no_starving``,
       ``a_two_leaves_differ``
   * - No write-back entry freed before its B
     - ``bw_writeback_chk``: ``a_alloc_not_owed``, ``a_free_not_owed``
