Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete case,
and the plan was fixed before the RTL was written. A second reading of the
plan, and the protocol models of the slice (see the protocol model guide),
added further cases. The last column names the test or run that covers each
case, or says that none does. ``tag_pipe::name`` is a test of the slice testbench in
``dv/unit/tag_pipe``, and ``top_module::name`` a top-level test module in
``dv/tests``, run by ``make test`` through ``dv/tests/test_top.py`` on the
builds that its suite lists.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A miss allocates an MSHR in D while a read of the same line is in C.
       The read misses the new MSHR and allocates a second one and a second
       way. A read behind the eviction of its own dirty line fetches stale
       data from memory.
     - high
     - D compares its line with what the op one ahead allocated, freed or sent
       to the replay queue, and takes that outcome.
     - ``tag_pipe::same_line_back_to_back``,
       ``top_review::same_line_back_to_back``, protocol pipeline model
   * - A write merges into an MSHR in D and writes the fill buffer in O, while
       the fill op one cycle behind reads the buffer in M. The answered write
       is lost.
     - high
     - Merges write the fill buffer in M, memory and self-fill data write only
       bytes outside the merge mask, and the fill op sees every merge ahead of
       it.
     - ``tag_pipe::merge_before_fill``,
       ``top_review::write_merged_just_before_fill``, protocol pipeline
       model
   * - A fill passes D while its MSHR still answers targets. A partial write
       then self-fills and opens a second MSHR for the line.
     - high
     - The MSHR stops matching and is freed when its fill passes D. The fill
       op carries the line and its targets to O.
     - ``tag_pipe::four_targets_then_write``,
       ``top_review::four_targets_then_partial_write``, MSHR uniqueness
       checker ``bw_mshr_chk``
   * - A replay that needs an MSHR re-enters without a reservation while new
       misses hold every MSHR. D overwrites a live MSHR or the pipeline hangs.
     - high
     - Replays pass the same admission check as new requests.
     - ``tag_pipe::mshrs_busy_one_way`` (16 MSHRs, one-way mask),
       ``top_review::one_way_mask_with_every_mshr_busy``
   * - A partial write to a line with an uncorrectable word self-fills and
       re-encodes the bad word as good. A later read returns corrupt data with
       OKAY.
     - high
     - Poison bits per word in fill buffers and write-back entries. Poisoned
       words are written with the poison pattern, self-fills write only the
       touched words, and poisoned write-backs are logged.
     - ``tag_pipe::data_errors`` (two-bit error, partial write, eviction
       with strobes low, reload), ``top_errors::partial_write_keeps_poison``,
       ``top_ecc::data_errors_on_every_word_and_path`` (two-bit RAM error in
       each word, partial write to another word, the stored bad word read
       back unchanged and SLVERR on later reads)
   * - A clean of a range reports done while a dirty line it covers, evicted
       by traffic during the walk, waits in the write-back buffer.
     - high
     - Done waits for the B of every write-back entry busy when the last op
       commits.
     - ``top_maint::done_waits_for_b_of_evicted_line``,
       ``top_maint::read_of_line_in_write_back_buffer``, done rule of the
       scoreboard
   * - Maintenance starts right after reset, during the state RAM walk, and
       writes back lines with random tags.
     - high
     - Start is refused until initialization has finished.
     - ``top_maint::start_refused_while_busy_and_during_initialization``
   * - Software raises the lower threshold limit above the live threshold in
       mid-period, so the threshold stays outside its limits. A threshold below
       8 that steps down wraps.
     - medium
     - The live threshold is clamped in every cycle, the step is computed one
       bit wider, and a lower limit above the upper is refused.
     - ``top_cost::limit_write_in_mid_period``, threshold checker in
       ``bw_cost_chk``
   * - The model takes its order from the commit records, so two same-ID
       writes to one line that commit swapped still pass.
     - high
     - The scoreboard checks the commit order against port facts.
     - ``dv/model/test_order_bug.py`` (deliberate test bug on a copy of the
       stream)
   * - Idle read-hit latency walked cycle by cycle is 13 to 14 cycles against
       a 12-cycle target.
     - high
     - Slice input FIFOs fall through when empty, and a complete line at the
       head of its ID loads the R register directly.
     - ``top_perf::idle_read_hit_latency``
   * - Streaming misses return an MSHR after 114 cycles, 84.2% of the memory
       R peak against 85%.
     - high
     - MSHR freed at the fill's D, fill op arbitrates on its last beat,
       classification finished before M.
     - ``top_perf::streaming_misses_every_slice``,
       ``tag_pipe::streaming_misses``
   * - Stages C and D each need about 2.2 ns of a 2.22 ns cycle.
     - medium
     - Raw tag compare with syndromes alongside and replay on a nonzero
       syndrome. Victim eligibility starts in C.
     - ``make synth`` (timing guide, section "Results"). On commit
       ``880e1b8`` stage C of the default slice has +363.7 ps, its victim
       sort +524.6 ps and stage D +339.9 ps from its own registers. The victim
       sort moved to stage C after the slice built alone had missed by
       133 ps on the path from the way-mask input.
   * - Single-beat read hits saturate near 76% per port because one slice
       output register blocks the response crossbar.
     - medium
     - One output queue per destination port in each slice.
     - ``top_perf::read_hit_throughput_single_beat``
   * - A partition counter fed by eight slices in one cycle needs a popcount
       and a 48-bit add in one stage.
     - medium
     - Events are registered and counted a stage later, counters are split
       with a registered carry, occupancy is a running total.
     - ``top_partition::counters_with_every_slice_hitting_one_partition``;
       ``make synth`` shows every counter stage met

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A clean line under a partial-write self-fill is chosen as the victim of
       another miss before the self-fill's fill op. The answered write is lost,
       or the line's tag lands over the other line's data.
     - high
     - A self-fill marks its way pending in the same state write and the fill
       op clears it.
     - ``tag_pipe::self_fill_pending``, protocol models
   * - An op replayed for line order misses its only wake-up event (the fill
       that freed the MSHR passed D while the op was still in C) and sleeps for
       ever when no other miss is outstanding.
     - high
     - A line-order replay is ready as soon as no older op to its line remains
       in the replay queue or between A and D.
     - ``tag_pipe::fifth_target_wakeup``, ``tag_pipe::line_order_wait``,
       protocol models
   * - A maintenance op meets a line with a live self-fill MSHR. Skipping the
       line loses dirty data from the walk, and freeing the way lets the
       self-fill write into another line.
     - high
     - A maintenance op replays while its line, or for a set walk any way of
       its set, has a live MSHR, and wakes when that MSHR retires.
     - ``top_maint::partial_write_meets_clean_invalidate`` (line op behind a
       self-fill), ``top_maint::set_walk_waits_for_pending_ways`` (set op
       behind a miss and a self-fill), replay causes of the scoreboard
   * - A write-back of a line whose memory read failed writes seven undefined
       words over memory data nobody wrote.
     - high
     - A write-back drives WSTRB low for every poisoned word and keeps the log
       entry and interrupt.
     - ``top_errors::poisoned_write_back_keeps_memory_words``
   * - A partial-word write hit replaces the line's cost with the history
       value and its partition with the writer's, although a whole-word write
       would have left both.
     - medium
     - A self-fill's fill op keeps the cost and partition of the state row.
     - ``tag_pipe::self_fill_keeps_row``

Error reporting
---------------

The first RTL listed these tag error faults as known limitations. The
specification now gives the rules in its section on memory errors, and the
top-level tests inject the errors into the RAM rows.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A tag error and a data error reported by one slice in one cycle share
       one report, and the tag error is neither counted nor logged.
     - medium
     - Tag and data errors have separate counts and captures, and both are
       taken in one cycle.
     - ``top_ecc::tag_and_data_errors_in_one_cycle``
   * - An uncorrectable tag is reported again by every op on its set until
       the row is written, and its way gives back no occupancy.
     - medium
     - The op that finds it drops the way in its state write and replays.
       The drop is counted once and the partition loses one line.
     - ``top_ecc::tag_errors_are_corrected_or_drop_the_way``
   * - Ops of a set already between T and D when a tag is corrected count the
       same error again.
     - low
     - Each tag error is counted by the op that handles it. Other ops only
       replay.
     - ``top_ecc::tag_errors_are_corrected_or_drop_the_way`` (four ops in one
       cycle), ``top_ecc::random_traffic_with_ram_errors``

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A read becomes a target of a miss, and a write to the same line merges
       into that miss afterwards. The fill answers the read with the write's
       bytes, which a model that evaluates reads at their own commit rejects.
     - low
     - Specification rule: a read target is answered with the line as the fill
       leaves it. The reference model evaluates targets at the fill's commit.
     - protocol message model; reference model
   * - An op replays a second time and re-enters the replay queue behind a
       younger op of the same line, which then commits first.
     - high
     - A replayed op keeps its place in line order until it commits.
     - ``top_hazards::write_replayed_twice_keeps_its_place``,
       ``top_hazards::fifth_read_replayed_twice_keeps_its_place``, line
       order of the scoreboard. Found by reasoning, since the protocol models
       cannot reach it at two lines. Undone (U12 and U13, min, odd and
       default) by a copy that puts a replayed op back at the queue's tail:
       the fifth-read test fails with a missing replay, and the write test
       passes, because the younger write replays behind the older one again.
   * - A miss runs stage C in the cycle of a write-back entry's B handshake
       and orders its copy one cycle later, from D. The entry has already
       been freed and can even be taken by that same op's dirty victim.
     - high
     - An entry is freed no earlier than the end of the cycle after its B and
       not before every copy ordered from it has read it.
     - protocol pipeline model; ``bw_writeback_chk``

Review of maintenance and error handling
----------------------------------------

A review of the maintenance engine and the error handling, made after both
were written, found the cases below. The ``top_maint`` tests named here were
run on the min and odd builds of the fixed design. The start way, fence and
bounds fixes were also undone in copies of the tree (test plan, section
"Top-level maintenance tests"). The hot-writer and miss-stream tests fail
there, but ``start_uses_the_bounds_it_checked`` and
``bounds_written_around_the_start`` pass with the bounds fix undone, so no
test is known to catch that fault. ``clean_of_all_beside_a_stream_of_misses``
failed on the default build while a maintenance op still needed more than four
free replay slots, and ``tag_pipe::stuck_tag_bit`` does not finish on the
design without the drop of a way whose correction did not hold.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A writer keeps writing a line in a low way of a set while a clean of
       all runs. Each re-entry of the set op starts again at way 0, finds
       that line dirty again and writes it back, so a second dirty line of
       the set is never reached and done never comes.
     - high
     - A set op carries a start way, and a re-entry starts one above the
       lead way of the op before it, so a set is entered at most
       ``NUM_WAYS`` times.
     - ``top_maint::clean_of_all_under_a_hot_writer``,
       ``tag_pipe::set_op_hot_writer``, start-way check of the scoreboard
   * - A stream of read misses to new lines of one set keeps some way of the
       set pending at every moment. The set op replays for a pending way
       forever.
     - high
     - A set op that waits fences its set. Later reads, writes and line ops
       of the set replay for line order until it commits, so the wait ends
       within one memory round trip.
     - ``top_maint::clean_of_all_beside_a_stream_of_misses``,
       ``tag_pipe::set_fence``, fence check of the scoreboard
   * - Set ops that wait for pending ways fill the replay queue, and port
       requests that need a replay slot are locked out.
     - medium
     - Maintenance ops hold at most four replay-queue slots. The first fix
       admitted a maintenance op only while more than four slots were free,
       which let reads that wait for the ways of one busy set stall the walk
       of their slice beside a miss stream. A port request now also leaves
       the last free slot to a waiting maintenance op.
     - ``tag_pipe::maint_keeps_replay_slots``, checkers
       ``bw_replay_q_chk`` and ``bw_tag_pipe_chk``
   * - A dirty line whose tag has an uncorrectable error is dropped without
       a report when a data error is reported in the same cycle.
     - high
     - Tag errors have their own report path.
     - ``top_ecc::tag_and_data_errors_in_one_cycle``
   * - Done suggests that memory holds every line in scope, although the B
       of a write-back answered with an error.
     - medium
     - Done counts a failed write-back as written. The write-back error log
       holds the line and ``IRQ_STATUS`` bit 0 is set.
     - ``top_maint::done_after_a_failed_write_back``
   * - A tag bit stuck at a wrong value gives a correctable error on every
       read of its set, so every op of the set replays for the tag
       correction forever.
     - medium
     - A correction that does not hold drops its way. The next op of the set
       that reads the tags after the corrected tag was written drops the way
       as uncorrectable when it finds the same way in error.
     - ``top_ecc::stuck_tag_bit_does_not_hold_its_set``
   * - Occupancy counters drift when a way with an uncorrectable tag is
       dropped.
     - medium
     - A dropped way gives back its occupancy.
     - ``top_ecc::tag_errors_are_corrected_or_drop_the_way``
   * - The refusal check reads the bounds in one cycle and the engine
       captures them in another, so a ``MAINT_ADDR`` write just before the
       start changes the operation after it was checked.
     - medium
     - The engine captures the bounds in the cycle of the check.
     - ``top_maint::start_uses_the_bounds_it_checked``,
       ``top_maint::bounds_written_around_the_start``. Both pass with the
       fix undone, so the fault is not shown to be caught.
   * - A read that follows a clean-invalidate of a line with a poisoned word
       gets SLVERR or memory's own word, depending on whether it takes the
       line from the write-back entry or from memory.
     - low
     - The specification states both outcomes.
     - ``top_ecc::read_after_clean_invalidate_of_a_poisoned_word``
   * - The rule that a miss after an invalidate reads memory contradicted
       the write-back window, in which a miss takes the line from its
       write-back entry.
     - low
     - The specification refers to the write-back window rule.
     - Not tested. The reference model applies the window rule to every
       miss.

Review of stash writes
----------------------

One reviewer read the plan for stash writes with the requirements and the
block's specification and found the cases below. The plan was fixed for
each of them. The ``top_stash`` tests named here pass on the default, min and
odd builds against the RTL that carries the fixes (``make test`` with
``TESTS=dv/tests/test_top.py`` and ``BW_TB_MODULES=top_stash``). None of them
was run with a fix undone, so they are not shown to catch these faults in a
design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A core's read miss to a line is classified high (cost 3). A stash at
       cost 1 merges into its miss entry, so the fill writes 1 and the line
       is evicted ahead of colder lines. A stash at cost 0 that hits a
       core's line demotes it in the same way.
     - medium
     - The stash cost applies only when the stash allocates the miss entry.
       A stash that hits or merges is an ordinary write.
     - ``top_stash::stash_merged_into_core_read_miss``,
       ``top_stash::stash_hit_on_core_line``. Each checks the victims after
       the stash itself, and the scoreboard checks every victim.
   * - A partial core write self-fills a line, then a stash merges into that
       miss entry. The planned override sat at the select between the learned
       cost and 1, which a self-fill never uses, so the design and a model
       written from the table disagreed.
     - medium
     - Removed by the fix above, because a merge never changes the fill's
       cost.
     - ``top_stash::random_traffic_with_stashes`` on the default, min and
       odd builds, and ``test_model_stash.py::test_stash_merged_into_core_self_fill_keeps_cost``.
       The max and mid builds do not run ``top_stash``.
   * - The model followed the stash flag of the commit record, so an ingress
       that ignored ``AWUSER[5]`` or the enable would pass every stash test.
     - medium
     - The ingress samples the enable in the cycle of the AW handshake under
       the register timing rule. The model decides the stash from ``AWUSER``
       and the enable, and the scoreboard checks the record's flag against
       it.
     - ``top_stash::stash_bit_from_core_is_ignored``,
       ``top_stash::stashing_disabled``,
       ``top_stash::enable_written_under_traffic`` and
       ``test_model_stash.py::test_record_flag_that_follows_the_design_is_caught``.
       No mutant of the ingress filter was run against these tests.
   * - A 48-bit stash counter does not fit the 32-byte block of each
       partition, whose free word is one.
     - low
     - The counters form a new register array at 0x1200 + 8p, and the
       existing block keeps its offsets.
     - ``top_stash::stash_counters_of_every_partition``

Release sign-off
----------------

The layout and timing work for the release found the cases below. The
layout and timing guides give the current figures.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``rst_n`` reaches almost every register straight from the port. In
       the third to sixth layout runs, 72,271 to 72,825 of the slice's
       76,584 registers failed hold after the clock tree, because each reset
       was an input path with 20 ps of minimum input delay against a clock
       tree of 623 to 794 ps, and the repair added 86,236 to 91,200 hold
       buffers in every run.
     - high
     - ``rst_n`` feeds one register at the block's edge, and every unit takes
       a registered copy of it (``bw_reset_pipe``), so the other reset paths
       run between registers. The top level closes every handshake output
       in the two cycles after each low sample of ``rst_n``, while the logic
       still runs. The specification gives the reset latency of two cycles
       and what every port does in reset.
     - ``make netlist-reset`` (``rst_n`` drives one register pin of the
       ``llc_min`` netlist, and every control output is known after reset
       from x). ``top_basic`` passes on the min build in ``make four-state``
       with every bound checker, and ``top_reset.reset_alone`` and
       ``top_reset.reset_in_mid_traffic`` on every build, which check the
       closed ports after each low sample of ``rst_n``, the APB wait and
       decode after reset, the first accept and resets of one to eight cycles
       in mid-traffic. ``make pnr`` on commit ``880e1b8`` (layout guide,
       section "Results") lays out this RTL.
   * - The port delays counted from a virtual clock whose 400 ps of source
       latency stood for the clock tree at both corners. The slow corner's
       tree reaches the registers 620 to 700 ps after the clock port, so the
       slow corner gave every input path up to 300 ps of hold delay that a
       neighbour on the same tree would not need.
     - medium
     - Every port delay counts from the clock at the clock pin of a boundary
       register (``-reference_pin``), which follows the tree at each corner.
       The layout report fails on a port delay that has lost its reference
       pin.
     - ``make pnr`` and ``make pnr-report`` on commit ``880e1b8``, where
       every port delay keeps its reference pin
   * - The flat top missed 450 MHz by 164.7 ps in the write reorder unit of
       port 2. The select decoded the priority index to every entry, encoded
       the pick and decoded it again into ``linked_q``, ``done_q`` and
       ``busy_q``, on nets of fan-out 25 to 31. After that fix it still
       missed by 264.7 ps (commit ``3bb12bb``), from ``wait_q`` through the
       pick, its encode and the record read by the index into ``bid_q`` and
       ``berr_q``, on nets of fan-out 23 to 32.
     - medium
     - The priority is a mask with one register per entry, and the entry flags
       are cleared from the one-hot pick. The read reorder unit shares the
       module and has the same change. The B register now takes the ID and
       error through an AND-OR of the one-hot pick, with no encode or decode
       on the path. In ``make synth-resp`` the worst path from the write
       unit into ``bid_q`` went from +354.3 ps (35 cells, largest fan-out
       94) to +850.0 ps (28 cells, largest fan-out 12), and into ``berr_q``
       from +424.0 ps to +860.1 ps.
     - ``make synth-resp``, the reorder proofs of ``make formal`` (which
       check the ID and error of every selected entry), ``top_basic``,
       ``top_order``, ``top_bursts``, ``top_errors`` and ``top_stash`` on the
       min and odd builds, and ``top_perf`` on the default build.
       ``make synth-llc`` was not run on either change.
   * - The flat top missed 450 MHz by 114.8 ps in the read reorder units
       (commit ``84f7619``). Each entry cleared its wait flag by comparing
       its predecessor with the round-robin pick encoded in the same cycle,
       and set its done flag by decoding the index of an arriving answer
       behind the bypass decision. Both ran through nets of fan-out 26 to 30
       on single ``INVx1`` cells.
     - medium
     - Answers and bypass leaves are registered before they reach the entry
       flags, and a waiting entry is released from the registered leaves. A
       line whose predecessor left in the cycle before still counts as at
       the head, so an in-order stream of one ID keeps bypassing. The
       constraints set the library's slew limit of 320 ps on every net.
     - ``make synth`` on commit ``8163edb``, where the flat top meets the
       clock by +29.8 ps and the paths into the entry flags have +345.8 ps
       or more (stage lines ``rob_wait``, ``rob_done``, ``rob_linked`` and
       ``rob_busy``). On commit ``f0f5b98``, the reorder proofs of ``make
       formal``, with ``a_head_when_first`` for the bypass after a leave, and
       ``make test``, with ``top_same_id`` on the min, odd and default builds
       and the cover point ``c_bypass_behind_leave``.
   * - With the registered release, a waiting entry could be picked only in
       the second cycle after its predecessor left. Four ports of
       single-beat read hits of one ID a port reached 50% of peak, and a
       chain of B responses of one ID left at one every two cycles.
     - medium
     - A released entry that is complete is picked in the cycle of its
       release when no entry with a clear wait flag is ready, so the compare
       stays out of the round-robin pick. The live flag of an ID clears two
       cycles after its tail left, and the link step counts leaves of the
       two cycles before, so the per-ID compares load other registers than
       the release.
     - On commit ``f0f5b98``, ``top_perf::read_hit_throughput_single_beat_one_id``
       (99.3%) and ``top_perf::write_hit_responses_one_id`` (98.9%, target
       90% on every port), and ``top_same_id`` on the min, odd and default
       builds, which requires single-beat chains and B chains of one ID to
       leave one a cycle (all four fail on commit ``e0d8065`` at 50%). The
       reorder proofs of ``make formal`` with ``a_leave_behind_leave`` and
       ``a_ready_when_eligible``, which fail at step 6 on a copy with the old
       pick, and the cover point ``c_select_behind_leave``.
   * - Under the slew limit the 256 KiB slice missed 450 MHz by 9.6 ps, from
       the threshold scope bit through the controller index into the lower
       bound of the average window, where one ``INVx1`` drove 32 loads.
     - medium
     - Each per-controller value of the cost unit is read by the fill's
       partition, and the scope then picks it or controller 0's value, so
       the scope no longer gates the index ahead of the 16-way reads.
       Behaviour is unchanged.
     - ``make synth`` on commit ``8163edb``: the 256 KiB slice meets the
       clock by +14.1 ps, with the new stage lines ``cost_lower_bound``
       (+14.1 ps) and ``cost_upper_bound`` (+36.6 ps). The tests of
       ``top_cost``, ``top_cost_cores``, ``top_partition``, ``top_qdepth``
       and ``top_thresh`` in ``make test``, and the cost proofs of ``make
       formal``.
   * - The flat top missed 450 MHz by 111.7 ps from ``penable`` into the
       uncorrectable data count of the error log (29 failing endpoints),
       because the clear of a count went through its adder and saturation.
     - medium
     - The clear selects the increment after the saturating adder. The
       register timing is unchanged. In ``make synth-regs`` the path from
       ``penable`` into that count went from +283.3 ps to +928.0 ps.
     - ``make synth-regs``, and ``top_regs``, ``top_ecc_log`` and
       ``top_errors`` on the min build. ``make synth-llc`` was not run on the
       change.
   * - The router left violations and shorts at the ``fakeregfile_128x64``
       macros in every layout, and extraction refused each layout. One such
       macro routed alone still left 12, so the fault is in its pin access
       and not in congestion.
     - high
     - The two-port RAMs are tiled on ``fakeregfile_64x64`` only, which
       routed alone without a violation.
     - The scratch route of each macro alone (layout guide, section
       "Register file macros"), ``make pnr`` with 0 router violations on
       commit ``880e1b8``, and the RAM unit tests
   * - The hold repair adds about 85,000 buffers. The 50 ps clock
       uncertainty also applies to hold, and a register that feeds itself
       through a multiplexer has less data path than that. Without it, 53
       endpoints instead of 71,953 missed the repair's margin after the
       clock tree. The same count came from the RTL with ``rst_n`` still
       reaching every register, and no endpoint behind ``rst_n`` was under
       the margin once the port delays followed the tree, so most of the
       buffers of the third to sixth runs were also for the uncertainty.
     - low
     - Hold has an uncertainty of its own, 20 ps for the variation of the
       clock tree that the timer does not model, and setup keeps 50 ps
       (layout guide, section "Constraints").
     - ``make pnr`` on commit ``880e1b8`` (layout guide, section "Hold
       repair"): 22,118 hold buffers after the clock tree and 7,154 after
       global routing, with hold met at sign-off at both corners, where 50 ps
       on hold had needed 79,000 to 87,000. The floorplan and the netlist
       changed too, so the share of the uncertainty in the drop is not
       known.
   * - Memory sends an R beat with ``rlast`` for a miss entry that does not
       wait for one, such as a late answer to a read from before a reset. The
       beat is written into the entry's fill buffer and queues a fill, so the
       fill op writes that data into the way of a live miss, or fills a free
       entry, and a second fill of one entry can overflow the fill-ready
       queue. A B for a write-back entry that is not waiting frees it early,
       releases the next write of its line and can log a write-back error for
       an entry that has none.
     - high
     - Each slice tracks in registers which miss entries wait for read data
       and which write-back entries wait for a B, from the handshakes of the
       request to the second beat or the B. It counts two beats per read
       without using ``rlast``, drops every other response with no change of
       state, and logs it in ``STRAY_COUNT``, ``STRAY_FIRST`` and
       ``IRQ_STATUS`` bit 4.
     - ``tag_pipe::stray_responses_while_idle`` and
       ``tag_pipe::stray_responses_under_traffic`` on the small, odd and
       mshr16 slices, the checker ``bw_writeback_chk``, and
       ``top_stray.stray_responses_under_traffic`` and
       ``top_stray.stray_responses_one_by_one`` on the default, min and odd
       builds, which send such responses into every slice under traffic and
       check the data and the log against the reference model.

Review of way power-down
------------------------

One reviewer read the plan for way power-down with the requirements and the
block's specification and found the cases below. The plan was fixed for
each of them. The ``top_waypower`` tests named here passed on the default,
min and odd builds, with every bound checker, in ``make test`` on the RTL of
commit ``ded7cbd`` (the CI run given in the README), and so did the
``tag_pipe`` power tests and the controller's unit tests. Each fix was then
undone in copies of the tree by ``make undone-fixes`` (rows U14 to U41, two
faults per fix, each a deliberate test bug applied to a copy), and the
tests were run there on the min and odd builds. The test plan (section "Way
power-down", "Undone fixes of the review") gives every row.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Partition 2 has ways 3 and 4, and an accepted ``WAY_ENABLE`` write
       clears way 3. The next transfer writes ``WAY_MASK[2]`` with way 3
       alone, and its check still finds way 3 on, because the way states
       change only in the effect cycle. Partition 2 then has no eligible
       way, its misses fill the replay slots and the slice stops. A
       ``MAINT_CMD`` write in that transfer is accepted and takes the engine
       that the drain needs, so the transition never ends.
     - high
     - The transition is busy, and its leaving ways count as draining, from
       the cycle after the access phase of the write. Every refusal check
       reads the register values, never the way states of the slices.
     - ``top_waypower::every_refused_write`` (a way mask write and a
       maintenance start in the transfer right after an accepted
       ``WAY_ENABLE`` write, both refused),
       ``top_waypower::partition_keeps_its_only_stable_way`` and
       ``top_waypower::transition_and_maintenance_in_turn``. Undone (U14 to
       U21, min and odd): with the mask check one cycle late, or busy seen
       one cycle late, ``every_refused_write`` fails (a write accepted that
       the model refuses) and so do the maintenance unit tests
       (``a_way_mask_refusal`` and ``a_way_enable_refusal`` of
       ``bw_regs_chk``). ``partition_keeps_its_only_stable_way`` and
       ``transition_and_maintenance_in_turn`` pass with both faults.
   * - A write clears way 3 and sets way 12, and both reach the slices as
       "not eligible, not shut down". If the slice reads both tag RAMs, it
       reads way 12 while it wakes. If it reads neither, a read of a dirty
       line in way 3 misses, allocates a second copy from stale memory and
       returns stale data.
     - high
     - Each slice receives three vectors with one bit per way: looked up (on
       or draining), eligible (on) and shut down.
     - ``top_waypower::set_and_clear_at_once_with_traffic_to_leaving_way``,
       ``top_waypower::draining_way_hits_before_its_set_is_walked``,
       ``tag_pipe::line_in_way_not_looked_up``, and the checkers
       ``bw_tag_pipe_chk`` (``a_tag_no_access_in_shutdown``,
       ``a_tag_write_looked_up``, ``a_data_way_looked_up``) and
       ``bw_ram_1rw_chk`` (``a_no_request_in_shutdown``) in every
       simulation. Undone (U22 to U28 and U38 to U41, min and odd): a
       leaving way that is not looked up from ``t + 1`` fails both
       ``top_waypower`` tests and the way power unit tests at
       ``a_lookup_when_on_or_draining`` of ``bw_way_power_chk``, and without
       that checker the scoreboard fails both tests on a hit that became a
       miss. A waking way that is looked up fails every test at the same
       assertion in the wake after reset, and without that checker at
       ``a_no_request_in_shutdown``. ``tag_pipe::line_in_way_not_looked_up``
       was not run with these faults, because the slice testbench does not
       hold the controller.
   * - No build could power anything down. The RAM macros had no shutdown
       pin, the ports had no supply request or power-good, a switched-off
       macro's outputs would float into the way multiplexer and the tag
       compare, and a wake time of one cycle let a fill write a tag before
       the RAM was ready.
     - high
     - One ``way_power_req`` output and one ``way_power_ack`` input per way,
       the input synchronized by two flops. Shutdown holds the chip enable
       low and clamps the read data to zero, and ``WAY_WAKE`` counts from
       the synchronized power-good.
     - ``top_waypower::shrink_and_grow_under_random_traffic`` and
       ``top_waypower::drop_to_one_way_and_back`` (random power-good delays),
       ``top_waypower::late_power_good_and_wake_times``,
       ``top_waypower::reset_in_mid_transition``, the RAM checker
       ``bw_ram_1rw_chk`` (``a_no_request_in_shutdown`` and
       ``a_read_zero_in_shutdown``) bound to every RAM wrapper in these runs, ``bw_tag_pipe_chk`` (``a_tag_write_looked_up``
       and ``a_data_way_looked_up``, which flag an access in the wake time),
       and the controller's unit tests in ``dv/unit/way_power``. Undone (U29
       to U37, min and odd): with the settle count started at the write,
       every named test and the unit tests fail (a miss into the joining way
       before ``P + 2 + WAKE``, ports open during initialization, ways on
       early in the reset wake). With the read data clamp removed (U34 to U37,
       run in four states), all four ``top_waypower`` tests fail on both
       builds, but only on ``a_read_zero_in_shutdown`` of
       ``bw_ram_1rw_chk``, which states the clamp. Without that assertion
       they pass, because a way that is not looked up is masked from the tag
       results in stage C and the data RAMs are read through a one-hot way
       select, so the unknown read data reaches no port.

Review of per-partition threshold controllers
---------------------------------------------

A review of the plan for per-partition threshold controllers found the case
below, and the plan was fixed for it. The fix was then undone in copies of
the tree by ``make undone-fixes``, whole and in parts, and the threshold
tests named below were run there on the min and odd builds. The test plan
lists these runs with the other undone fixes, in section "Top-level
maintenance tests".

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stage A picks fill F of partition 2, whose ``now - snapshot`` is 300,
       and a first timing option selected controller 2's live threshold
       (128) and CS state ahead, in that cycle. A ``THRESH_LIMITS`` write
       with a lower limit of 400 takes effect in the next cycle, and F
       commits one cycle later. The specified rule classifies F against 400
       (high cost), the design against 128 (low cost), so the counter, the
       high-cost count and later victims diverge, and F is classified
       against a threshold outside the limits. A ``POLICY_MODE`` write that
       forces CS off in the same window gives F the counter where its cost
       must be 1. A stalled pipeline widens the window without bound.
     - medium
     - Only the stored threshold and the automatic CS state may be selected
       ahead, with a bypass, and the limits clamp and the forced modes are
       applied in the commit cycle, with the scope taken from the commit
       cycle. The design selects all of them in the commit cycle
       (microarchitecture guide, section "Cost learning").
     - ``top_thresh::config_write_while_fill_waits`` and
       ``top_thresh::controller_state_after_the_waiting_fill``. With the
       fix undone (U42) the first fails on min and odd at the limits write
       aimed at offset -2, in the checker ``bw_cost_chk``
       (``a_class_against_live``). With that checker also left out of the
       copy (U44) it fails there on the scoreboard's check of the
       ``HCF_LO`` read of the fill's partition, one high-cost fill short.
       With the mode alone taken at the pick (U45) it fails on min and odd
       in ``a_slice_scope_readback`` of ``bw_cost_chk``, and with the scope
       alone (U46, odd) in ``a_fill_controller``. Without the checker, the
       second test fails on min and odd with the mode alone (U47, the victim
       of the next miss of the fill's set) and on odd with the scope alone
       (U48, the ``SLICE_STATUS`` read of controller 0), so both parts are
       caught at the ports. ``top_thresh::random_traffic_over_every_partition``
       passes on min and odd with the whole fix undone (U43).

Review of cost weighted by queue depth
--------------------------------------

A review of the plan for cost weighted by the downstream queue depth found
the two cases below, and the plan was fixed for both before the RTL was
written. Each fix was then undone in a copy of the tree by ``make
undone-fixes`` (rows U51 to U53, deliberate test bugs applied to a copy), and the
test that targets it was run there on the min and default builds.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The plan let the multiply take a stage of its own ahead of stage A.
       At weight 0, a fill F enters stage A in the cycle after its last R
       beat, so a read R1 of its line that enters A one cycle behind F finds
       the MSHR freed by F in D and hits, raising the cost and the hit
       count. With one more cycle on the fill's path, R1 enters A ahead of F
       and merges into the live MSHR as a target, the line keeps the bare
       counter, no hit is counted, and later decrements and victims differ
       from release 1.3 for the same pins. The model takes its order from
       the commit record, so a comparison at weight 0 would still pass.
     - medium
     - No cycle is added to a fill's path. The depth and weight travel with
       the fill event, stage A registers them beside the fill op, the
       multiply sits in T, the saturating subtract in C, and D keeps its one
       compare (microarchitecture guide, section "Queue depth weighting").
     - ``top_qdepth::weight_zero_read_after_fill_hits``, which checks at the
       ports that each fill commits four cycles after its last R beat, as in
       release 1.3, sends a second read of the line from one cycle before to
       two cycles after that beat, requires a hit of every such read that
       commits after the fill, and checks the ``HIT`` counter. With a cycle
       added to the fill's path (U51) it fails on min and default, at a fill
       that commits five cycles after its last beat.
   * - The plan defined the count by pin handshakes (AR to last R, AW to B),
       while the slice drops responses by its own waiting windows. A B
       after the AW handshake but before the last W beat is dropped by the
       design and counted down by a model that follows the plan, and an R
       beat with ``rlast`` for a miss entry whose AR has not completed would
       lower the count and wrap it. Depths, classifications and victims
       then diverge.
     - medium
     - The count is built on the waiting windows. A read counts from its AR
       handshake to its second taken R beat, a write from its AW handshake
       to its taken B, only AR and AW handshakes raise it and only taken
       responses lower it, so a dropped response never changes it and it
       cannot wrap (interface specification, section "Queue depth
       weighting").
     - ``top_qdepth::dropped_responses_keep_the_depth`` (an R beat before the
       AR handshake, a third R beat and a B before the last W beat, each
       followed by probe misses) and the checker assertions
       ``a_in_flight_waiting``, ``a_in_flight_open`` and ``a_in_flight_bound``
       of ``bw_writeback_chk``. With the count lowered by every R beat with
       ``rlast`` and every B at the port (U52) the test fails on min and
       default in ``a_in_flight_bound``, at the R beat before the AR
       handshake, which wraps the count. With the checker also left out of
       the copy (U53) it fails on min and default at the scoreboard's check
       of ``HCF_LO`` after that beat. The count invariant is also proved by
       SymbiYosys (formal proof guide, section "Write-back buffer").
