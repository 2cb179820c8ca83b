Test plan
=========

The block is verified at two levels. Units have testbenches of their own:
the slice (``dv/unit/tag_pipe``, with the MSHR file in ``dv/unit/mshr``), the
maintenance engine with the register block (``dv/unit/maint``), the way
power controller (``dv/unit/way_power``), and the RAM wrappers and other
shared units (``dv/unit/common``). The whole
cache is tested through its ports by cocotb on Verilator, checked against the
transaction-level reference model in ``dv/model``. Every test runs from random
initial state with the bound checkers of ``dv/dv.f`` on, on fixed seeds, and
``make test`` runs them all. The design review guide names the test that
covers each review case. A few safety rules are also proved on small
instances of their units with ``make formal`` (formal proof guide), and the
slice's ordering rules are checked by the protocol models with ``make model``
(protocol model guide).

Running the tests
-----------------

``make test`` starts the compiles of the top-level builds with the session
and runs the unit and model tests while they compile. Compiles go through
ccache when it is installed, with the cache in ``build/ccache``. You can
narrow a run with ``TESTS`` (a pytest path), ``BW_TB_BUILDS`` and
``BW_TB_MODULES`` (comma-separated build and module names), for example
``make test TESTS=dv/tests/test_top.py BW_TB_BUILDS=min BW_TB_MODULES=top_basic
JOBS=2``. Under a parallel make (``make -j2 test``) the compiles share its
job server. Outside one, each compile runs one job per processor unless
``BW_BUILD_JOBS`` sets its count, so ``JOBS`` alone does not limit them. Every
test listed as a known issue is expected to fail, and one that passes fails
the run until its entry is removed.

Top-level tests
---------------


Every test runs through ``dv/tests/test_top.py`` (one simulator run per test, one build per build name, seed 1, random initial state). The expected values come from the flat-memory check of the testbench (every read returns the newest answered write or the memory pattern, and a byte may also hold the value of a write that overlapped the read, or overlapped the newest write, in time) and from the scoreboard of the reference model, which checks every port and commit record.

.. list-table::
   :header-rows: 1

   * - Test (module.test)
     - Builds
     - What it drives
     - What it checks
   * - top_basic.smoke_every_port_and_slice
     - all
     - one line per port and slice, written then read from another port
     - data, responses, commit and port bookkeeping
   * - top_basic.random_mix_with_backpressure
     - all
     - reads and writes of random supported shapes into two sets per slice, more lines than ways, random memory latency, AR/AW/W backpressure and R/B gaps on memory, random R/B ready
     - data, order per ID, watchdog 4,000 cycles
   * - top_basic.cocotbext_masters_on_every_port
     - all
     - cocotbext-axi AxiMaster on each slave port, writes and reads inside a line
     - passive monitors rebuild every request from the pins
   * - top_bursts.supported_shapes_read_and_write
     - default, min
     - one random offset for each of the 150 (length, size, burst) classes that fit a line, written, read with the same shape and as a full line; writes with all strobes low
     - data per byte lane
   * - top_bursts.every_offset_of_every_shape
     - default, min
     - all 5,090 supported (offset, length, size, burst) shapes, alternately written and read, on resident lines
     - data per byte lane
   * - top_bursts.unsupported_bursts_answer_slverr
     - default, min
     - 60 shapes drawn from the 1,063 unsupported ones over every AxSIZE, burst type and lengths 1 to 256, as read and write between same-ID supported requests
     - SLVERR, ARLEN+1 zero-data beats, every W beat taken, order of the ID kept
   * - top_bursts.exclusive_access_answered_okay
     - default, min
     - AxLOCK set on reads and writes
     - OKAY
   * - top_order.same_id_over_slices_keeps_order
     - all
     - one ID per port over lines of every slice, random memory latency with interleaved R
     - R and B order per ID, data
   * - top_order.different_ids_complete_out_of_order
     - all
     - a miss followed by hits with other IDs
     - completes (order free; figure logged)
   * - top_order.stalled_port_does_not_block_others
     - all
     - R and B ready of port 0 low for 3,000 cycles
     - every request on ports 1 to 3 completes during the stall
   * - top_order.reads_on_one_port_accepted_back_to_back
     - all
     - 16 resident lines read from port 0 as single-beat reads with distinct IDs, AR held valid
     - all 16 AR handshakes within 32 cycles, so a port does not wait for earlier R beats before it accepts the next read
   * - top_reorder.stalled_r_accepts_129_reads
     - default, min, odd
     - 64 resident lines, R ready of port 0 held low, 161 single-beat and full-line reads with random IDs on port 0
     - exactly 129 AR handshakes and no answer, then ARVALID high and ARREADY low for 500 cycles, and after the release every answer (scoreboard)
   * - top_reorder.stalled_b_accepts_70_writes
     - default, min, odd
     - as above with B ready held low and 86 writes of random shapes
     - exactly 70 AW handshakes and no answer, then AWVALID high and AWREADY low for 500 cycles, and after the release every answer and a read of every line (scoreboard)
   * - top_same_id.in_order_same_id_single_beat_stream
     - default, min, odd
     - 48 resident lines in each of slices 0 to 3 (fewer slices on min and odd), 1,200 single-beat hits of slice 0 with one ID on port 0, then 600 on every port at once, one ID per port, port p reading slice p modulo the slice count
     - at least 90% of the R beats of port 0 in the cycle after the one before, over the middle 80% of its beats. With four ports, each port reaches 90% of its share of its slice, which decides one op per cycle, and a port with a slice of its own also has 90% of its beats back to back. On min the four ports share one slice and on odd ports 0 and 3 share slice 0, so only the share is checked there. Data and order (scoreboard)
   * - top_same_id.same_id_chain_drains_from_the_reorder_ram
     - default, min, odd
     - 100-cycle memory, and on one port at a time and then on all four, a read of a new line followed by 24 (16 on four ports) same-ID hits of the other slices (of the one slice on min), first as 64-byte reads and then as single-beat reads, RREADY high
     - every hit answered by its slice at least 8 cycles before the miss, so that the hits wait in the reorder RAM, then no idle cycle between the beats of the 64-byte hits and one single-beat burst in every cycle, data and order (scoreboard). The idle cycles between the miss and the first hit are logged. Runs in about 10 seconds on default and 3 seconds on min and odd
   * - top_same_id.same_id_write_responses_in_order
     - default, min, odd
     - on port 0 with slice 0 and on port 3 with the last slice, reads of new lines into every way of one set with a 300-cycle memory, a partial write into that set, which replays for want of an eligible way, and 16 writes with its ID behind it: full-line, single-beat and partial-word hits, full-line misses and unsupported bursts spread over every slice
     - the head replays and every write behind it is answered by its slice at least 8 cycles before it, B order and BRESP per ID (scoreboard), and with BREADY high the Bs from the head's on leave in consecutive cycles, one B per cycle. Runs in about 9 seconds on default and 3 seconds on min and odd
   * - top_same_id.random_same_id_mix
     - default, min, odd
     - 480 requests (times ``BW_TB_SCALE``) with one ID on ports 0 and 1 and two IDs on ports 2 and 3: single-beat, 64-byte, other supported and unsupported bursts, reads and writes of resident lines, of two crowded sets per slice and of new lines, memory latency of 10 to 130 cycles with interleaved R, random R and B ready
     - data and order per ID (scoreboard), and at least one read and one write answered by its slice before an older request of its port and ID
   * - top_same_id.answers_around_the_head_leaving
     - default, min, odd
     - a read of a new line with a 100-cycle memory and, 97 to 119 cycles after its handshake, one cycle later in each round, three hits and an unsupported read with its ID, as 64-byte and as single-beat reads. Then a partial write that replays until a 60-cycle fill and, 50 to 79 cycles after the first fetch, two unsupported writes and two hits with its ID
     - data, order and responses (scoreboard), and the earliest answer behind the head moves from at least 8 cycles before the head's answer to at least 8 cycles after it
   * - top_regs.reset_values_and_write_back
     - default, min, mid, max
     - reads of every configuration register, writes, PSTRB
     - reset values, BUILD fields, absent slices and partitions read zero
   * - top_regs.refused_writes_answer_pslverr
     - default, min, mid, max
     - limits and band inverted, PERIOD 3 and 17, mode 3, partition beyond NUM_PARTS, empty mask, read-only, unmapped and unaligned offsets, maintenance commands that break a field rule, all-ones writes to the maintenance bounds
     - PSLVERR and unchanged value, bound fields
   * - top_regs.threshold_readback_follows_limits
     - default, min, mid, max
     - limit writes, THRESH_INIT
     - SLICE_STATUS threshold clamped at once in every slice
   * - top_reset.reset_alone
     - all
     - a power-on reset of one cycle, then resets of 8, 8, 2, 1 and 3 cycles while idle, with the reset traffic below
     - the reset checks below
   * - top_reset.reset_in_mid_traffic
     - all
     - resets of 8, 1, 3 and 2 cycles, each with about 150 requests in flight, with the reset traffic below
     - the reset checks below, and data after every reset
   * - top_partition.victims_stay_inside_masks
     - default, min, odd, mid
     - ways split between partitions, requesters spread, misses into few sets
     - every allocation in the commit record lies inside the mask
   * - top_partition.masks_change_under_random_traffic
     - default, min, odd, mid
     - random reads and writes from all 64 requesters into three sets per slice, more lines than ways, random memory latency and backpressure, with way masks and the requester map rewritten while requests are in flight
     - data, and every victim and outcome against the reference model, watchdog 6,000 cycles
   * - top_partition.shrunk_mask_keeps_lines_resident
     - default, min, odd, mid
     - fill a set, shrink the mask to way 0
     - every resident line still hits, new misses take way 0 only
   * - top_partition.counters_with_every_slice_hitting_one_partition
     - default, min, odd, mid
     - misses then hits on all slices for one partition
     - HIT, MISS, HCF and OCCUPANCY steps
   * - top_cost.threshold_steps_down_to_lower_limit
     - default, min
     - period 16, frozen issued counts
     - threshold -8 per period down to 16, stops there, other slices at 128
   * - top_cost.threshold_steps_up_to_upper_limit
     - default, min
     - counts rising 40 per cycle
     - threshold +8 per period up to 192, stops there
   * - top_cost.limit_write_in_mid_period
     - default, min
     - lower limit raised and restored in mid-period
     - live clamp at once, step from the live value
   * - top_cost.cs_state_in_auto_and_forced_modes
     - default, min
     - averages equal, jumping, equal again; forced modes
     - CS state per period, forced override, learning continues
   * - top_cost.issued_count_wraps_during_long_miss
     - default, min
     - snapshot 0xFFF0, count 0x0010 when the fill arrives, 400-cycle memory
     - misses classified high cost (threshold steps down)
   * - top_cost.io_misses_do_not_count
     - default, min
     - I/O read misses with IO_COST 1
     - no period end from I/O misses
   * - top_cost.period_boundary_under_streaming_fills
     - default, min
     - back-to-back fills across many period ends from interleaved memory beats, mixed rates, cores that stall on their misses, then groups of 13 misses with frozen counts, so that the period end falls at every place of a group
     - fills in consecutive cycles, scoreboard (classification, history, victims), threshold in its limits
   * - top_cost_cores.stalling_and_covering_cores_period_256
     - default, min, odd
     - period 256, band 8 to 16, six core models in three phases (see `Cost learning with core models`_)
     - every status change against the model, CS off and on again after the change, steps down then up, lines of stalling cores outlive those of covering cores
   * - top_cost_cores.stalling_and_covering_cores_period_512
     - default, min, odd
     - as above with period 512 and band 16 to 32
     - as above
   * - top_review.same_line_back_to_back
     - all
     - miss, read, write and read of one line in one cycle on four ports
     - data, one MSHR per line (scoreboard)
   * - top_review.read_of_line_in_write_back_buffer
     - all
     - dirty set, misses into it while memory refuses writes for 600 cycles, reads of the evicted lines
     - data from the buffer, not stale memory
   * - top_review.write_merged_just_before_fill
     - all
     - writes to a missing line at 30 offsets around its fill
     - the write is not lost
   * - top_review.four_targets_then_partial_write
     - all
     - four merged reads, a fifth, a partial-word write, a read
     - data, replay of the fifth target
   * - top_review.one_way_mask_with_every_mshr_busy
     - all
     - one-way mask, twice as many misses as MSHRs
     - completion within the watchdog, data
   * - top_review.all_ways_at_cost_three_while_hit_raises_one
     - all
     - every way of a set at cost 3 but one, a hit that raises that one to 3 and a miss into the set one cycle behind it, four rounds
     - the miss commits in the cycle after the hit, scoreboard victim choice
   * - top_review.write_back_errors_are_logged
     - all
     - a dirty line evicted into a memory error response, then a line with poisoned words evicted (one-way mask forces the victim)
     - ERR_STATUS, WB_ERR_ADDR, IRQ_STATUS and ``irq``, W1C clearing, WSTRB low for poisoned words, clean read back
   * - top_review.memory_read_error_poisons_words
     - all
     - memory error on the first beat of a fill, then a partial write
     - SLVERR for reads that cover the poisoned words, OKAY for the clean half
   * - top_hazards.write_replayed_twice_keeps_its_place
     - default, min, odd
     - in the first and last slice, a one-way mask whose way a 900-cycle miss keeps pending, a full-line write to another line of the set (no eligible way), a word write with the same ID to that line after the first replay, then three rounds of fills in other sets
     - the older write replays again behind the younger one and commits first, a read and memory after an eviction hold the younger word over the older line, line order (scoreboard)
   * - top_hazards.fifth_read_replayed_twice_keeps_its_place
     - default, min, odd
     - in the first and last slice, four reads that take every target of a 900-cycle miss, a fifth read, a word write to the line after the fifth read's first replay, then three rounds of fills in other sets
     - the fifth read replays again behind the write and commits first, the four targets and the fifth read return memory's bytes for the written word, a later read returns the written word
   * - top_hazards.write_after_fifth_read_hits_behind_its_fill
     - default, min, odd
     - in slice 0, a miss in set 1, then 1 to 3 cycles later four reads that take every target of a 150-cycle miss in set 2 and a fifth read that replays, and a one-byte write to that line sent 150 to 163 cycles after the miss, each pair of delays on new lines
     - every outcome against the scoreboard, in particular no replay of the write two or more cycles after the fifth read hit
   * - top_soak.random_mix_seed_2_write_after_fifth_read
     - min
     - the random mix of ``top_basic`` with seed 2, cut at 2,176 requests
     - as ``top_basic.random_mix_with_backpressure``
   * - top_hazards.drained_write_backs_take_a_full_burst
     - default, min, odd
     - in the first and last slice, a one-way mask over 16 sets that each hold a dirty line, bursts of 16 full-line write misses while memory refuses writes: the first use of the write-back entries, a burst after every entry has had its B and the pipeline stood idle for 200 cycles, and a burst to the lines that those drained entries named, then a burst of 17
     - every miss of a 16-miss burst commits before memory takes writes again, exactly one of 17 waits, commit spans logged
   * - top_hazards.drained_write_back_entry_frees_while_idle
     - all
     - in the first and last slice, line H filled in set s + 1, every partition masked to one way, memory holding every B of the slice, and full-line writes of X0 to X15 in set s, each sent after the B of the one before, which leave X0 to X14 in 15 write-back entries. A read of X14 takes its line from entry E and evicts X15, memory sends the B of E alone 30 cycles after that read is answered, and 30 cycles after that B line H is read from another port
     - the read of X14 misses with its line from the write-back buffer and reads no memory, the read of H hits while 15 entries still wait for their Bs, with at most 12 cycles from AR handshake to first R beat, watchdog 400 cycles
   * - top_hazards.random_traffic_with_late_write_responses
     - default, min, odd
     - 24 rounds of 40 to 120 random requests (70% writes, half of them full-line) to one or two slices, into two sets per slice with more lines than ways, with Bs 20 to 420 cycles late in random order and single IDs held for up to 800 cycles. Once at most 4 to 23 requests of a round are open, every B is held, and one B of a slice is let go only when the slice has made no progress for 100 cycles. In the idle gap that follows, each slice in turn may have its last free write-back entries taken by full-line writes to lines that held entries still hold, then gets one B back (most often of an entry whose line one of the latest four ops named), and the other Bs follow in random order
     - a read hit of a resident line, sent while its slice is idle and at least one write-back entry of the slice has had its B, has its first R beat at most 12 cycles after its AR handshake (before and at least four cycles after the single B, and now and then while the rest are released), scoreboard
   * - top_wb_idle.full_line_write_hit_after_one_drained_entry
     - default, min, odd
     - in the first and last slice, line H read into set s + 1 and written whole from port 2 while the slice is idle, every partition masked to one way, memory holding every B of the slice, and full-line writes of X0 to X15 in set s, each sent after the B of the one before, which leave X0 to X14 in 15 write-back entries. A read of X14 takes its line from its entry E and evicts X15, memory sends the B of E alone 30 cycles after that read is answered, and 30 cycles after that B port 2 writes all of line H again
     - the last write hits, and its B follows its AW handshake by exactly as many cycles as on the idle slice, with no other B sent while it is open. A request that is not answered within 200 cycles while the Bs are held fails the test, which then lets every B go and reports when the request was answered
   * - top_wb_idle.partial_write_hit_after_one_drained_entry
     - default, min, odd
     - as above, but the write on the idle slice and the last write are one 32-byte beat at byte 32 of line H whose strobes cover one whole 64-bit word and parts of two others
     - the last write commits as a self-fill, and its B is timed and checked as above
   * - top_wb_idle.read_and_write_hits_after_two_drained_entries
     - default, min, odd
     - as above, but on the idle slice port 2 reads line H and port 3 writes all of it in one cycle, and after the B of E a read of X13 takes its line from its own entry, which memory lets go alone 30 cycles after the read is answered. The read of X13 evicts nothing, because X14 came clean from the write-back buffer, so two entries have had their Bs, and 30 cycles after the second B ports 2 and 3 send the read and write of line H again in one cycle
     - both requests of line H hit, each is answered as many cycles after its handshake as on the idle slice, and memory sends no other B while they are open. Each read back is also answered without a further B
   * - top_perf.idle_read_hit_latency
     - default
     - one resident line per slice read alone from every port
     - AR handshake to first R beat at most 12 cycles
   * - top_perf.read_hit_throughput_64_byte
     - default
     - 2,048 resident lines, 1,500 random 64-byte reads per port
     - R beats at least 90% of 4 per cycle
   * - top_perf.read_hit_throughput_single_beat
     - default
     - as above with 32-byte reads
     - at least 90%
   * - top_perf.read_hit_throughput_single_beat_one_id
     - default
     - 384 resident lines, 48 in each slice, written whole first, 100-cycle memory with Bs 10 cycles after the last W beat, then 600 single-beat reads (``ARLEN`` 0, ``ARSIZE`` 5, INCR) of random resident lines per port, offered back to back with ``ARID`` 0 on every read, RREADY high
     - every read hits, and R beats at least 90% of 4 per cycle between the 10% and 90% points of the beats. The rate of each port is logged. Runs in 10 to 15 seconds
   * - top_perf.write_hit_responses_one_id
     - default
     - as above with 600 single-beat writes (``AWLEN`` 0, ``AWSIZE`` 5, every strobe) per port with ``AWID`` 0 on every write, BREADY high
     - every write hits, and on every port the Bs reach at least 90% of one per cycle between the 10% and 90% points of the port's Bs. The rate of all four ports together is logged. Runs in about 13 seconds
   * - top_perf.streaming_misses_every_slice
     - default
     - 600 new lines per slice, one slice at a time, 100-cycle memory
     - memory R beats at least 85% of one per cycle
   * - top_perf.idle_read_hit_latency_partition_scope, top_perf.read_hit_throughput_64_byte_partition_scope, top_perf.streaming_misses_every_slice_partition_scope
     - default
     - as the tests above, after ``PART_MAP`` spreads the 64 ``AxUSER`` values over the 16 partitions and ``THRESH_SCOPE`` is written 1, with requests from many requesters
     - the same targets
   * - top_perf.idle_read_hit_latency_weighted, top_perf.read_hit_throughput_64_byte_weighted, top_perf.streaming_misses_every_slice_weighted
     - default
     - as the slice-scope tests above, after ``QDEPTH_WEIGHT`` is written 16
     - the same targets
   * - top_qdepth (12 tests)
     - default, min, odd, and four tests on max
     - see `Cost weighted by queue depth`_
     - see `Cost weighted by queue depth`_


Both reset tests drive the same traffic around every reset. A reset edge is
an edge two cycles after one that samples ``rst_n`` low, and cycle 0 starts at
the first edge that samples ``rst_n`` high, as the specification defines them.
A port is closed in the two cycles after every edge that samples ``rst_n``
low. From the cycle in which ``rst_n`` falls, every slave port holds AR, AW
and W valid and R and B ready, and every memory port holds AR, AW and W ready.
In a reset of more than one cycle, every memory port also holds R and B valid
from the first closed cycle to the release. The APB port carries up to three
transfers, with the results that the table gives:

* a write of ``IRQ_ENABLE`` set up in the cycle before ``rst_n`` falls, whose
  access phase is the cycle in which it falls,
* a transfer whose access phase meets the closed port and the reset edges: a
  write of ``POLICY_MODE``, a read of ``IRQ_ENABLE`` after 0x1F was written to
  it, a read of ``ID`` or a refused write of ``ID``,
* a read of ``ID`` set up in cycle 0, 1 or 2, or as soon as the transfer that
  met the reset has completed.

In cycle 0 every slave port presents a full-line read and a full-line write.
The resets of one cycle after power-on start from a block that has finished
initialization, so the logic still runs through cycle 0 with its state from
before the reset. The checks are listed below, where ``W`` is
``max(NUM_SETS, HIST_ENTRIES / 32) + 3``.

.. list-table::
   :header-rows: 1

   * - When
     - Check
   * - The two cycles after every edge that samples ``rst_n`` low
     - ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` of every slave port, ``awvalid``, ``wvalid``, ``arvalid``, ``bready`` and ``rready`` of every memory port, ``pready`` and ``irq`` are 0
   * - Cycle 1, which starts at the last reset edge
     - the same outputs are 0, but for ``bready`` and ``rready`` of every memory port, which are 1
   * - Every other cycle from the first edge that samples ``rst_n`` low on
     - ``pready`` and ``bready`` and ``rready`` of every memory port are 1
   * - APB write done as ``rst_n`` falls
     - completes without PSLVERR at the first edge that samples ``rst_n`` low, and ``IRQ_ENABLE`` reads 0 after initialization
   * - APB transfer that meets the reset
     - completes in cycle 2 with the contents after reset: the write of ``POLICY_MODE`` without PSLVERR and in effect afterwards, the read of ``IRQ_ENABLE`` returns 0, the read of ``ID`` its value, the write of ``ID`` PSLVERR
   * - First APB read of ``ID``
     - completes in cycle 2 when set up in cycle 0 or 1, in cycle 3 when set up in cycle 2, and in cycle 4 behind a transfer that met the reset, with the ``ID`` value and no PSLVERR
   * - AR and AW held valid from cycle 0
     - each accepted in cycle ``W`` on every port (2,051 on default and max, 259 on odd, 131 on min and mid)
   * - After the first accept
     - ``INIT_STATUS`` bit 0 set and the data of the eight requests

A level that reads as unknown on the four-state simulator counts as a
mismatch from the first cycle in which the ports are closed, because the
specification leaves the levels before then open when the block starts from
an unknown state. The first APB read and the requests of the power-on reset
are checked like those of the other resets.

Cycles -1 and 0 may still run on the state from before the reset, because
the logic is reset two edges after ``rst_n``, and cycle 0 ends at the last
reset edge. Their ports are closed, and the commit record, which is no port,
may still show that state. The testbench therefore takes no handshake and no
commit record of those two cycles as an event, and does not require a valid
of cycle 0 to be held into cycle 1.

Every test also checks, on every cycle, that a valid that met a low ready stays high with the same payload (slave R and B, memory AR, AW and W), that no slave port takes AR or AW during reset, and that the run makes progress: a test fails when no request, response or non-replay commit happens for its stated number of cycles while work is outstanding.

Changed state bits and tag errors met by maintenance ops are tested in ``top_ecc``, and maintenance has its own module, both described below.

Suites per build
~~~~~~~~~~~~~~~~

``SUITES`` in ``dv/tests/test_top.py`` gives what each build runs in ``make
test``. An entry is a whole module or a single test (``module.test``). The
default and min builds run every module but ``top_soak`` (min only) and
``top_perf`` (default only). The odd build runs every module but
``top_bursts``, ``top_regs``, ``top_cost``, ``top_ecc_log``, ``top_perf`` and
``top_soak``. The mid and max builds run the modules below. ``make soak``
runs the random tests of every module on every build, whatever these suites
hold (section "Soak run").

.. list-table:: Suites of the mid and max builds in ``make test``
   :header-rows: 1

   * - Build
     - Modules
   * - mid
     - ``top_basic``, ``top_order``, ``top_reset``, ``top_partition``,
       ``top_review``, ``top_errors``, ``top_regs``, ``top_ecc_log``,
       ``top_stray``, ``top_waypower``, and
       ``top_hazards.drained_write_back_entry_frees_while_idle``
   * - max
     - ``top_basic``, ``top_order``, ``top_reset``, ``top_review``,
       ``top_errors``, ``top_regs``, ``top_ecc_log``,
       ``top_hazards.drained_write_back_entry_frees_while_idle``, and four
       tests of ``top_qdepth`` (section "Cost weighted by queue depth")

``top_regs``, ``top_ecc_log``, ``top_stray`` and ``top_waypower`` are new on
mid, and ``top_regs`` and ``top_ecc_log`` on max. They were chosen among the
modules that mid and max did not run by their value and their cost in CI.
Way power-down at ten ways and unexpected responses at five slices were
never tested on those builds, and the register and error log modules are
cheap. Each candidate module was timed on its own with ``make test
TESTS=dv/tests/test_top.py BW_TB_BUILDS=<build> BW_TB_MODULES=<module>
JOBS=2``, with the module added to the build's suite for the run. CPU time
is the user and system time of make and every process under it. The machine
was shared, with a load average between 20 and 58, so the wall times are
longer than on an idle machine and CPU time is the better guide. Every timed
module passed on both builds. ``top_ecc`` on max was not timed, because its
mid figure was already the largest. Divided by the 8 cores of the CI
machine, 60 CPU seconds cost about 7.5 seconds of the test target, if the
target keeps every core busy.

.. list-table:: Candidate modules on mid and max (``make test``, ``JOBS=2``, seconds)
   :header-rows: 1

   * - Module
     - Tests
     - mid wall
     - mid CPU
     - max wall
     - max CPU
     - Added to CI
   * - ``top_regs``
     - 3
     - 12
     - 12
     - 53
     - 47
     - mid, max
   * - ``top_ecc_log``
     - 2
     - 7
     - 8
     - 15
     - 26
     - mid, max
   * - ``top_stray``
     - 2
     - 21
     - 26
     - 66
     - 64
     - mid
   * - ``top_waypower``
     - 12
     - 98
     - 102
     - 418
     - 372
     - mid
   * - ``top_hazards``
     - 4
     - 44
     - 51
     - 110
     - 141
     - no
   * - ``top_stash``
     - 13
     - 70
     - 73
     - 363
     - 332
     - no
   * - ``top_maint``
     - 18
     - 136
     - 170
     - 649
     - 667
     - no
   * - ``top_ecc``
     - 17
     - 386
     - 452
     - not timed
     - not timed
     - no
   * - ``top_partition``
     - 4
     - in CI before
     - in CI before
     - 123
     - 133
     - no (on mid before)
   * - ``top_cost``
     - 7
     - 70
     - 69
     - 225
     - 182
     - no
   * - ``top_cost_cores``
     - 2
     - 145
     - 146
     - 277
     - 229
     - no
   * - ``top_bursts``
     - 4
     - 88
     - 86
     - 243
     - 215
     - no

A second run at a load average of about 15 timed the first, larger choice
for mid in one ``make test`` (the four modules above with ``top_maint``,
``top_hazards``, ``top_stash`` and 15 tests of ``top_ecc``), 69 tests that
all passed in 341 seconds of wall time and 623 seconds of CPU time. Split by
the tests' own times, the four modules now added to mid took 128 of those
CPU seconds, ``top_hazards`` 49, ``top_stash`` 70, ``top_maint`` 187 and the
15 ``top_ecc`` tests 189. A run of the first choice for max (``top_regs``,
``top_partition``, ``top_ecc_log``, ``top_hazards``, ``top_stray`` and two
tests of ``top_waypower``), 17 tests, passed in 300 seconds of wall time and
472 of CPU time, of which ``top_regs`` and ``top_ecc_log`` took 89.

To pay for the additions, CI runs eight random tests of the default build
shorter. The table ``CI_SCALE`` in ``dv/tests/test_top.py`` multiplies
``BW_TB_SCALE`` for each of them, and ``BW_TB_FULL_LENGTH=1`` turns it off.
No directed test was dropped or shortened, and every other build that runs
these tests in CI runs them at full length. The random test of cost weighted by queue depth
(``top_qdepth.random_traffic_with_weights``) runs at half its length in CI on
the default, min and odd builds, and at full length in ``make soak``. The random test of late write
responses (``top_hazards.random_traffic_with_late_write_responses``) runs at a quarter of its length on
the default build only, because its idle gaps visit all eight slices in turn. ``make soak`` calls the tests
without this table, so it runs them at full length times ``SOAK_SCALE`` on
every build. The eight shortened tests passed in one ``make test`` of the
default build with ``TESTS`` naming them and the three tests below
(``JOBS=2``). Six of them also passed at full length in the same form with
``BW_TB_FULL_LENGTH=1``, and the random mix and reset tests in a run made
before the table existed.

.. list-table:: Random runs shortened in CI on the default build
   :header-rows: 1

   * - Test
     - Full length
     - In CI
     - Simulated ns, full
     - Simulated ns, in CI
   * - top_basic.random_mix_with_backpressure
     - 1,200 requests
     - 600 requests
     - 14,489
     - 9,757
   * - top_reset.reset_in_mid_traffic
     - 4 rounds
     - 2 rounds
     - 22,919
     - 13,561
   * - top_partition.victims_stay_inside_masks
     - 600 requests
     - 300 requests
     - 10,063
     - 8,031
   * - top_partition.masks_change_under_random_traffic
     - 800 requests
     - 400 requests
     - 9,641
     - 6,901
   * - top_maint.operations_under_random_traffic
     - 3 operations
     - 2 operations (both kinds)
     - 19,063
     - 14,321
   * - top_ecc.random_traffic_with_ram_errors
     - 12 rounds
     - 6 rounds
     - 11,631
     - 8,073
   * - top_ecc.error_log_read_under_traffic
     - 8 rounds
     - 4 rounds
     - 21,733
     - 12,991
   * - top_stash.random_traffic_with_stashes
     - 800 requests
     - 400 requests
     - 7,353
     - 5,703
   * - top_qdepth.random_traffic_with_weights
     - 1,500 requests
     - 750 requests (also on min and odd)
     - not measured
     - not measured
   * - top_hazards.random_traffic_with_late_write_responses
     - 24 rounds
     - 6 rounds
     - not measured
     - not measured

The eight tests simulate 32% less time in CI (79,338 ns against 116,892).
Each test's saving was estimated from its wall time in the shortened run and
the ratio of its simulated times, and comes to about 200 seconds of test
time, or about 155 CPU seconds at the ratio of CPU to test time of that run.
The four modules added to mid cost about 128 CPU seconds and the two added
to max about 89, so the additions cost about 60 CPU seconds more than the
shortening saves, about 8 seconds of the test target on 8 cores. The other
candidates would have cost several times what the shortening saves, so they
are left to ``make soak``. Half-length runs of
``top_errors.random_traffic_with_memory_errors`` and
``top_stray.stray_responses_under_traffic`` failed their own checks that
every kind of error or response was met (no poisoned write-back and no
write-back error response, and no B before its write data or second B).
``top_order.same_id_over_slices_keeps_order`` simulated only 6% less with
two rounds of three. These three tests run at full length.

No other random run is shortened in CI, and no directed test leaves it. The
section "Running the checks" gives the schedule of the CI targets.

Testbench structure
~~~~~~~~~~~~~~~~~~~

The environment in ``dv/tests/llc_env.py`` drives every port through the agents of ``dv/tests/llc_agents.py`` and checks every port with passive monitors. A test sends requests with ``env.send`` and sets latency, backpressure and errors on the agents, and it never drives a pin of an AXI port itself, except in the cases listed at the end of this section.

Each slave port is driven by the channel sources (AR, AW, W) and sinks (R, B) of cocotbext-axi, the parts from which its ``AxiMaster`` is built. A request becomes exactly one AR or AW with the ID, address, length, size, burst type, lock and user bits of the test, and a write becomes exactly its W beats with their strobes. ``AxiMaster`` itself is not used for this, because it takes an address and a byte string and chooses the burst shape, the ID and the strobes on its own, so it cannot send sparse strobes, narrow, FIXED or WRAP bursts, or the shapes that the cache must refuse. ``top_basic.cocotbext_masters_on_every_port`` runs ``AxiMaster`` on all four ports. The width of the user signals is read from the wrapper's ports, and a request whose user bits do not fit fails the test.

Each memory port is served by the ``AxiSlaveRead`` and ``AxiSlaveWrite`` models of cocotbext-axi, whose memory is the testbench's sparse line store (a line that was never written holds its pattern). A latency stage of the testbench sits between the models and their R and B sources:

* Every AR gets its latency when the monitor sees its handshake (``read_latency`` plus a random part up to ``read_jitter``). The model reads the data when it takes the AR.
* At every falling edge the stage chooses the R beat that the source presents from the next cycle on, among the bursts whose latency has passed and that are the oldest of their ID. It takes the oldest such burst, or a random one when ``interleave`` is set, so beats of different IDs can interleave.
* A B response waits ``write_latency`` cycles, plus a random part up to ``write_jitter``, after the model has taken the last W beat. ``hold_b_until`` holds every B until a cycle, ``hold_b`` holds the Bs of chosen IDs until ``release_b`` lets them go, and a changed ``accept_cycle`` holds one B longer. The Bs of one ID always leave in order, and among the IDs whose B is due the stage takes the oldest, or a random one when ``interleave`` is set.
* The first R beat of a burst is valid exactly ``read_latency`` cycles after the AR handshake when nothing is queued ahead of it, which gives the fixed 100-cycle memory of ``top_perf``.

Random backpressure and gaps on every channel come from the pause generators of cocotbext-axi: AR, AW and W gaps and R and B ready patterns on the slave ports, and AR, AW and W ready (``ar_ready_prob``, ``aw_ready_prob``, ``w_ready_prob``, ``stall_writes_until``) and R and B gaps (``r_gap``, ``b_gap``) on the memory ports. A slave-port generator runs only while its channel has a request to send or a response to wait for, because each one costs a coroutine step in every cycle. Note that a pause applies one edge after the generator gives it, so a ready pattern of a test is known to the cycle only to within one cycle.

A read listed in ``read_error_lines``, or drawn with ``read_error_prob``, makes the memory fail the read of the chosen beats, which the read model answers with SLVERR and zero data. A write to a line in ``write_error_lines`` is stored, and the stage answers it with SLVERR. The models, their channels and the stage reset whenever ``rst_n`` is low, as the specification requires of the memory, so a reset in mid-traffic drops every memory request in flight. The slave-port channels do not follow ``rst_n``. The environment holds them in reset from the moment it drops the requests of a reset until ``rst_n`` rises, so that a test can drive their pins itself while ``rst_n`` is low, and requests queued at the release are presented from cycle 0 on.

The monitors rebuild every request and response from the pins and the wrapper's handshake summaries, feed the scoreboard from every slave and memory port, and check that a valid that met a low ready holds its payload. A request seen on a slave port must match the request that the test sent, in order.

The testbench drives the ports itself only where cocotbext-axi cannot give what a test needs:

.. list-table::
   :header-rows: 1

   * - Use
     - Reason
   * - The latency stage in front of the memory's R and B sources
     - The slave models answer every burst at once and in order, one burst at a time. The stage gives the latency, the random spread, interleaved read data, B responses held and released in a chosen cycle, and the fixed 100-cycle latency of ``top_perf``.
   * - R beats and Bs on the memory ports that no request waits for (``top_stray``)
     - An AXI4 memory must not send them, so the slave models of cocotbext-axi cannot. The responder hands them to the memory's R and B sources in cycles that the latency stage leaves empty (see `Unexpected memory response tests`_).
   * - AR, AW and W held valid on every slave port while ``rst_n`` is low (``top_reset``)
     - This breaks the AXI rule that a master drives its valids low in reset, which no cocotbext-axi source does on purpose. The test writes the pins while the environment holds the sources in reset.

The APB requester and the issued-instruction counts of the cores are drivers of the testbench, because they are not AXI ports.

The supply switches of the ways are a driver of the testbench too (``dv/tests/llc_power.py``, ``env.power``). One switch per way turns its supply on when it sees ``way_power_req`` high and raises ``way_power_ack`` a rise delay later, and it drops power-good a fall delay after it sees the request low. Each change of a request draws its own delay from the range that the test sets, or, with the probability the test sets, from a range of late delays. A delay of zero changes the pin in the cycle after the request. A request that returns before power-good has followed cancels the change. Power-good is driven right after the clock edge like every other input, and a test can hold it at a value for one way to give a late or a missing power-good. The switches start on, and during reset they follow a rising request only, so a reset with every way on keeps power-good high and the reset figures of the specification hold. A hold that would raise power-good while the request is low and the supply is off fails the test.

The environment passes the pins of every cycle to the scoreboard: the request and ``irq`` as sampled, and power-good as driven. The scoreboard checks the request in every cycle from cycle 1 after reset, and ``irq`` in the cycles in which ``IRQ_ENABLE`` holds no bit but bit 5.

Cost learning with core models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two tests of ``top_cost_cores`` run cost learning with periods of 256 and
512 counted misses and the band at the reset proportions, 1/32 and 1/16 of the
period (8 to 16 and 16 to 32). The threshold limits stay at their reset values
and the mode is automatic. ``TOLERANCE`` is set to 64, because a period this
short holds only a few hundred misses, and the share of each core in it moved
the average by up to 16 instructions from one period to the next in the runs
below while the cores behaved the same.

Six core models, two of each kind below, drive their own
``core_issued_count`` elements and send requests on port ``c mod 4`` with
``AxUSER`` and ID equal to the core number ``c``. A core model
(``dv/tests/llc_cores.py``) issues ``rate`` instructions per cycle while it
runs. It stalls when its count has reached the snapshot of its oldest read in
flight plus ``window``, and it keeps at most ``depth`` requests in flight.
A read counts toward the window from the cycle it is sent, or, for a core
that stalls on misses only, from the cycle after the commit record shows it
as a miss or merge. The model adds up the issued instructions of each core's
counted misses, and the test logs the mean per core and phase.

.. list-table::
   :header-rows: 1

   * - Cores
     - Kind
     - Rate, window, depth
     - Issued instructions per miss
   * - 0, 1
     - stalling
     - 1, 0, 1
     - 0, because the count stops in the cycle the read is sent and stays
       until its data returns
   * - 2, 3
     - covering
     - 4, none, 8
     - four times the cycles from the AR handshake to the last memory beat,
       a few hundred with the 100-cycle memory
   * - 4, 5
     - changing
     - 1, 0, 1 on misses only, then 8, none, 8
     - the cycles from the AR handshake to the miss's commit record, about
       10, then twice as many as a covering core

Every request goes to slice 0, into its first ``128 / NUM_WAYS`` sets (16 on
min, 10 on odd, 8 on default), so the cores compete for a few sets. A core
reads a full line or, one time in five, writes one 64-bit word. Two requests
in five go to one of the last eight lines the core used and the others to a
new line. Each test runs in three phases of two periods each:

#. Every core keeps its kind. The stalling and changing cores give more than
   the band's high edge of high-cost misses, so the threshold steps down.
#. The changing cores cover their misses, which moves the average by several
   hundred instructions. CS must turn off at a period end of this phase and
   on again at a later one.
#. The stalling cores only reuse their last eight lines, so high-cost misses
   become rare and the threshold must step up.

The scoreboard checks every commit record against the reference model, which
gives the outcome, victim way, eviction and fill source of each request, and
every memory write. A background loop reads ``SLICE_STATUS[0]`` about every
ten cycles, and each read is compared with the model's threshold and CS state
for its cycle. At the end the sequence of distinct values read must equal the
sequence that the model's period ends give, so every threshold step and CS
change is seen and checked.

The model also counts hits and misses per requester and logs the hit rate of
each core in each phase, which is not checked. The survival check uses the
lifetime of a line, the number of allocations into its set from its fill up to
and including the miss that evicts it. Over the lines filled while CS was on,
the mean lifetime of the stalling cores' lines must exceed that of the
covering cores' lines. Lines still resident at the end are not counted.

The figures below come from one run of ``make test JOBS=2
TESTS=dv/tests/test_top.py BW_TB_BUILDS=min,odd,default
BW_TB_MODULES=top_cost_cores``, in which all six tests passed. The machine's
load average was about 40 on 8 cores during that run, so the seconds are
wall-clock times under that load, and the six runs took 195 CPU seconds in
all. In every run the automatic CS state after the six period ends was off,
on, off, on, on and on.

.. list-table::
   :header-rows: 1

   * - Build
     - Period
     - Cycles
     - Seconds
     - Threshold steps
     - Mean lifetime, stalling and covering cores
   * - min
     - 256
     - 14,400
     - 20
     - -8, -8, -8, -8, 0, +8
     - 16.2 and 5.5
   * - min
     - 512
     - 28,900
     - 42
     - -8, -8, 0, -8, +8, +8
     - 15.1 and 6.1
   * - odd
     - 256
     - 11,100
     - 23
     - -8, -8, -8, -8, 0, +8
     - 22.2 and 7.1
   * - odd
     - 512
     - 21,600
     - 50
     - -8, -8, -8, -8, +8, +8
     - 25.7 and 7.5
   * - default
     - 256
     - 12,800
     - 68
     - -8, -8, -8, -8, 0, +8
     - 30.5 and 9.2
   * - default
     - 512
     - 23,400
     - 99
     - -8, -8, -8, -8, +8, +8
     - 34.4 and 10.3

In the first phase the stalling cores hit on 31% to 40% of their requests and
the covering cores on 17% to 21%. A stalling core's counted misses averaged 0
issued instructions, a changing core's 5 to 11 while it stalled on misses, and
a covering core's 429 to 464.

The stalling cores also stall on reads that hit, for a few cycles each. The
cores never send I/O requests or stashes, and forced modes and limit writes are
left to ``top_cost``. A hit rate or lifetime is read from the model, so it is
only as right as the model, which the scoreboard holds to the design's commit
records in the same run.

Reference model and scoreboard
------------------------------


The reference model in ``dv/model`` computes every outcome, victim, eviction, fetch and read value from the commit order, and the scoreboard checks the commit order against what is seen at the ports. The rows below are proposed for the test plan. Every test runs with ``python3 -m pytest dv/model`` in about five seconds and needs no simulator.

Model tests
~~~~~~~~~~~


.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``test_model_defs.py::test_home_slice_cases``
     - Home slice of hand-worked lines for 1, 3, 5, 7 and 8 slices, including the two-bit top piece of fold8
   * - ``test_model_defs.py::test_home_slice_spread``
     - Home slice equals ``(fold8(line) * slices) >> 8`` for 8,000 random lines at every slice count from 1 to 8, and no slice gets less than 80% of its share
   * - ``test_model_defs.py::test_history_index_*``
     - History index for 12 to 16 index bits, with a zero-extended last piece
   * - ``test_model_defs.py::test_lfsr_*``
     - First LFSR steps from 16'hACE1, a period of 65,535, and the start way ``(lfsr[7:0] * ways) >> 8`` for 8 to 16 ways
   * - ``test_model_defs.py::test_burst_shapes``
     - Supported and unsupported INCR, WRAP and FIXED bursts with their byte lanes
   * - ``test_model_defs.py::test_commit_pack_round_trip``
     - Field order of the packed commit record
   * - ``test_model_replacement.py::test_invalid_ways_first_from_the_lfsr_start``
     - Invalid ways are taken first, from the LFSR start way, and the LFSR advances once per allocation
   * - ``test_model_replacement.py::test_all_at_cost_three_while_a_hit_raises_one``
     - Requirements corner case: every eligible way at cost 3 while a hit raises one, then a miss decrements all by 3 and takes the start way
   * - ``test_model_replacement.py::test_decrement_by_the_eligible_minimum``
     - Ageing by the eligible minimum when no way is at cost 0
   * - ``test_model_replacement.py::test_shrunk_mask_keeps_lines_resident``
     - Requirements corner case: lines outside a shrunk mask stay resident and hit, and a miss picks and ages only ways inside the mask
   * - ``test_model_replacement.py::test_no_eligible_way_replays_without_advancing``
     - A mask whose ways are all pending replays and leaves the LFSR alone
   * - ``test_model_replacement.py::test_lfsr_moves_only_on_allocation``
     - Hits, whole-word write hits and self-fills leave the LFSR alone, a full-line write miss advances it
   * - ``test_model_mshr.py::test_four_read_targets_then_replay``
     - Four read targets per miss entry counting the allocating read, a fifth read replays, writes still merge before it, a later write waits behind it by line order
   * - ``test_model_mshr.py::test_write_target_count_leaves_four_reads``
     - A write that allocates takes no read target, so four reads merge
   * - ``test_model_mshr.py::test_read_targets_see_every_merge_before_the_fill``
     - Every read target returns the line as the fill leaves it, with writes merged after the read, and no write after the fill
   * - ``test_model_mshr.py::test_read_target_error_uses_the_filled_line``
     - A merged write that covers a poisoned word clears SLVERR for a read target of that word
   * - ``test_model_mshr.py::test_empty_strobe_write_*``
     - A write with all strobes low allocates and fetches on a miss, merges, and on a hit raises the cost and marks the line dirty, with no byte changed
   * - ``test_model_mshr.py::test_full_line_write_ignores_a_matching_write_back``
     - A full-line write miss never fetches, even with a matching write-back entry
   * - ``test_model_mshr.py::test_counters_take_self_fills_as_hits_and_merges_as_misses``
     - Partition counters count a self-fill as a hit and a merge as a miss, and skip replays
   * - ``test_model_mshr.py::test_partial_word_write_hit_self_fills``
     - A self-fill keeps cost and partition, raises the cost once, and takes later merges
   * - ``test_model_mshr.py::test_write_back_window``
     - Requirements corner case: a miss to a line in the write-back buffer reads the buffer from one cycle after the eviction until one cycle after the B
   * - ``test_model_mshr.py::test_memory_error_poisons_its_beat``
     - A memory read error poisons four words, a covering write clears one, and the poison follows the line into a write-back
   * - ``test_model_cost.py::test_history_counter_steps_and_saturates``
     - LACS steps D, E1, E2 and F (Section IV), counter saturation at 0 and 3
   * - ``test_model_cost.py::test_threshold_is_strict_and_count_wraps``
     - A count equal to the threshold is low cost, and the issued count wraps modulo 2^16
   * - ``test_model_cost.py::test_period_end_steps_up_two_cycles_later``
     - Requirements corner case: a period ends on a fill, the fill in the next cycle uses the old threshold and counts toward the new period
   * - ``test_model_cost.py::test_step_is_clamped_to_the_limits``
     - The threshold step is clamped at both limits and does not wrap below zero
   * - ``test_model_cost.py::test_cs_turns_off_on_a_jump_and_back_on``
     - LACS optimization 2: CS turns off on a jump of the period average, fills take cost 1, learning continues
   * - ``test_model_cost.py::test_io_misses_use_the_register_class``
     - I/O misses move the counter by the register class and are not counted
   * - ``test_model_ecc.py::test_data_bit_zero_has_column_seven*``, ``test_tag_code_width*``, ``test_single_bits*``, ``test_poisoned_word*``
     - The Hsiao columns of the specification, the tag code width of every set count, correction of one changed bit and detection of two with the XOR of their syndromes, and the poison pattern's syndrome 0x03
   * - ``test_model_ecc.py::test_*data_error*``, ``test_whole_word_write*``, ``test_dirty_victim*``
     - A data error counted on every read of the line, one count per word, SLVERR only for reads that cover an uncorrectable word, a whole-word write that clears the error, a self-fill that leaves the other words as stored, and a dirty victim written back with the uncorrectable word poisoned
   * - ``test_model_ecc.py::test_corrected_tag*``, ``test_uncorrectable_tag*``, ``test_no_op_replays_behind*``, ``test_op_accepted_after*``
     - A corrected tag replays its op once and lets another op of the set replay only among the three commits after it and only if accepted before it, a dropped way lets no other op replay, gives back its occupancy and loses its data, two ways in error take one replay each, lowest first, and the dirty flag of the capture
   * - ``test_model_ecc.py::test_log_under_traffic*``
     - A read under traffic sees a capture from the second cycle after the report and a count from the third, and the tag fields are left open while an op behind a correction has left the next error of its set
   * - ``test_model_ecc.py::test_two_slices*``, ``test_one_uncorrectable_word*``, ``test_register_writes*``
     - The capture takes the lowest slice and then the lowest word, overflow is set exactly when an error is counted and not captured, and writes clear the counts, captures and interrupt causes
   * - ``test_model_ecc.py::test_write_back_log*``
     - The write-back log captures a poisoned write-back alone, counts later errors as overflow, keeps the capture after a clear of the valid bit, takes the lowest slice among reports of one cycle with both flags, and orders a report against a clear by the setup phase of the clearing write, for the valid bit and for interrupt bit 0
   * - ``test_model_ecc.py::test_data_log_clear*``, ``test_tag_log_clear*``, ``test_count_clear*``
     - A data or tag report in the cycle before the setup phase of a write that clears the valid bit finds the bit set and overflows, one in the setup phase, the access phase or the cycle after is captured, and a count clear keeps an increment of a report in the cycle before its setup phase
   * - ``test_model_ecc.py::test_state_changes*``
     - Valid cleared keeps the occupancy and makes the line miss, dirty and pending set and cleared as written, a pending valid way still hits, and changes outside the table of the specification are refused
   * - ``test_model_ecc.py::test_a_held_tag_bit*``
     - A held tag bit is corrected once and then dropped by the next read of the set, and once let go while its way is invalid it leaves no error
   * - ``test_model_stray.py::*``
     - R beats outside a miss entry's wait (an ID with no miss or beyond the entries, in the cycle of the AR handshake, a third beat, after the fill) and Bs outside a write-back entry's wait (before the AW, in the cycle of the second W beat, an ID beyond the entries, a second B) are dropped with no fill data, poison or write-back error, and are logged: the count, saturation, the capture of the lowest slice and of R before B, overflow, the clears, a report before, in and after the setup phase of a clear of the valid bit or the count, a clear without a cycle, the register delays and ``IRQ_ENABLE`` bit 4
   * - ``test_model_registers.py::*``
     - Reset values, the BUILD word, refused writes (PSLVERR), unmapped and unaligned offsets, byte strobes, the two-cycle effect delay, the partition lookup at acceptance, SLICE_STATUS two cycles after a limit write, and partition counters read after traffic has stopped
   * - ``test_model_qdepth.py::*``
     - The weighted delta: raw delta above the threshold and weighted below it high, weighted delta equal to the threshold low, a discount larger than the delta saturating at zero, the raw delta added to the issued sum, a wrapped count with a discount, weight or depth zero giving the raw rule, I/O misses keeping their class, and the fill's own controller in partition scope. Through the scoreboard: the depth counts the reads in flight and those whose last beat lands in the AR's cycle, an R beat before the AR handshake, in its cycle and a third beat change no depth, a write-back counts from its AW with its W beats outstanding and a B before the second W beat is dropped, the weight in force in the cycle of the last beat decides, ``HCF`` and ``QDEPTH_WEIGHT`` read back, and ``SLICE_STATUS`` shows the count of the cycle two before the access phase
   * - ``test_model_stash.py::*``
     - The stash decision from ``AWUSER`` and ``STASH_ENABLE`` (a core, a read and a disabled enable give an ordinary write), the stash cost 0 to 3 written by full-line and partial misses from memory and from the write-back buffer with CS forced on and off, no training and no period count, hits, self-fills and merges that keep the ordinary cost in both directions, the victim that follows a stash cost, the stash counter per partition, the enable offset and the counter array, the enable seen by an AW two cycles after the write's access phase and not one, and a record flag that follows the design instead of the model is caught


Scoreboard tests
~~~~~~~~~~~~~~~~


.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``test_scoreboard_stream.py::test_clean_stream_passes``
     - A synthetic design stream of 1,000 bursts on every build passes. Its read data comes from a flat image written in commit order (read targets of a miss take the image at the fill commit), so it checks the model's data path independently. Its replays follow the model's own line-order rule, so that rule is not checked independently here
   * - ``test_scoreboard_stream.py::test_clean_stream_reaches_every_source``
     - The stream reaches merges, buffer fills, full-line writes, replays, write-backs and stash allocations
   * - ``test_scoreboard_stream.py::test_hot_lines_reach_every_replay_cause``
     - Three hot lines and slow memory reach fifth-target replays and line-order replays, among them replays behind an op that committed in the cycle just ahead
   * - ``test_scoreboard_stream.py::test_stream_with_register_writes``
     - Random register writes during traffic (period, limits, band, mode, way masks, partition map, threshold, I/O class), with refused writes predicted and several period ends per run
   * - ``test_scoreboard_stream.py::test_long_stream_is_fast``
     - 10,000 bursts on the default build
   * - ``test_scoreboard_stream.py::test_deliberate_stream_bugs_are_caught``
     - Deliberate test bugs, each applied to a copy of the stream, must be caught (see below)
   * - ``test_scoreboard_replays.py::*``
     - Line-order replays by the exact rule: an op that commits in the cycle just ahead still holds the line, one that committed two cycles ahead does not, replayed ops commit in the order of their first replay, and the tolerant mode (``strict_replays=False``) accepts both neighbours of the boundary
   * - ``test_scoreboard_directed.py::*``
     - A memory read error answers SLVERR only to reads that cover the failing beat, poisoned words are written back with WSTRB low, and a request accepted during the reset walk is an error
   * - ``test_order_bug.py::test_deliberate_bug_swapped_same_id_writes_fail``
     - Deliberate test bug: two same-ID writes to one line commit swapped, and the scoreboard must fail


The deliberate test bugs live only in the synthetic stream. None of them is a switch in the model or the scoreboard.

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - expected failure
   * - Two same-ID writes to one line commit swapped
     - same-ID requests to one line committed out of acceptance order
   * - One R data byte flipped
     - R data mismatch
   * - Commit record names the wrong victim way
     - commit mismatch (way)
   * - One B dropped
     - B response missing
   * - One write-back data bit flipped
     - write-back data mismatch
   * - B sent in the cycle of its commit
     - B before the write committed
   * - A hit reported as a replay
     - replay without a cause
   * - A miss that must take the write-back buffer reports a memory fetch
     - commit mismatch (src)
   * - Two memory fills commit against the order of their last beats
     - memory fills committed out of last-beat order
   * - A write-back starts before the older write-back of its line got B
     - write-back issued before an older one of its line got B
   * - A merged read answered with the line as it stood when the read merged
     - R data mismatch
   * - An op commits while a replayed op of its line still holds the line
     - missing replay
   * - A core's write with the stash bit set is reported as a stash
     - commit mismatch (stash)


Not covered by these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~


The tag and data error log is predicted by ``expected_error_log`` for reads made once the slices are idle, and by ``expected_error_log_at`` for reads made under traffic, with the register delays of the register guide. Under traffic the tag fields and the interrupt status are left open while an op behind a tag correction has left the next error of its set to a later op, because the model cannot tell whether that op read the tags before or after the correction was written. The write-back error log and interrupt bit 0 are predicted from the report in the cycle after each B that carried poisoned words or an error response, with the capture rules of the register guide. A report in the setup phase of a write that clears its bit, or later, is logged after the clear, and one in the cycle before that setup phase, or later, after a clear of its count. This holds for all four logs and for the interrupt bits, so no clear leaves a field open. The capture fields keep their values after a clear of the valid bit until the next capture. The write-back fields are not compared when a report falls within 32 cycles of the model's cycle, because a test reads the log registers one after another before it asks the model. The unexpected response log and interrupt bit 4 are predicted in the same way, from a report in the cycle after each memory R beat or B that no entry waits for, with the waits of the specification: a miss entry from the cycle after its AR handshake to its second beat, a write-back entry from the cycle after the later of its AW and second W beat to its B. The capture, status and interrupt bit follow two cycles after the report and the count three. A held tag bit is followed with the rule of the specification that the next op of the set to read the tags after a correction was written drops the way when it finds the error again. Which op that is may differ between the model and the design within the three commits after the correction, and the model then takes the design's handling as it does for other tag errors. Changed state bits follow the table of the specification, and a change that the table does not cover (valid or dirty set on an invalid way, pending cleared, a partition that the build lacks) stops the test with an injection error. Partition counters are predicted only when no slice has committed for 12 cycles, because the cycle in which a slice reports an event is not specified. The synthetic stream injects no memory errors, because its flat image cannot stand for lost poisoned data. Memory errors are covered by the model tests and one directed stream only. Another op of a set whose tag was corrected may replay without another cause when it is one of the three ops that the slice commits next after the op that handled the error and was accepted before that op committed, because the specification lets those ops replay and the model does not know which of them read the tags before the corrected tag was written. The op that handled the correction may not replay again for it, and no op may replay behind a dropped way. The model answers the read that allocated a miss entry like the reads that merged into it, with the line as the fill leaves it, because the fill answers every read target. For a merge the scoreboard compares only ``mshr``, and it does not compare ``tag_entry`` with the reorder entry, which is not visible at the ports.

Error-path tests
----------------

The module ``top_errors`` runs on every build, with errors injected at the
memory ports.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - read_error_answers_by_covered_words
     - SLVERR on every beat of a read that covers a word of the failing memory
       beat, OKAY with the right data for reads of the good beat, for merged
       reads, a replayed fifth read and later hits
   * - poisoned_write_back_keeps_memory_words
     - Design review, poisoned write-back case: WSTRB low on the seven poisoned words of a
       write-back, the log and irq, and a reload answered with memory's own
       words plus the written one
   * - merged_writes_clear_poison
     - Whole-word merges clear poison, a partly covered word stays poisoned
   * - partial_write_keeps_poison
     - A self-fill into a poisoned word keeps it poisoned and its bytes never
       reach memory
   * - write_back_error_response_logged
     - A BRESP error is logged with its address, overflow on a second error,
       irq follows IRQ_ENABLE and the write-one-to-clear status
   * - write_back_errors_reported_together
     - Two errors back to back and two slices in one cycle
   * - random_traffic_with_memory_errors
     - Random traffic with read and write errors and backpressure, checked by
       the scoreboard
   * - poison_travels_through_write_back_buffer
     - A refill from the write-back buffer keeps the poison
   * - status_clear_meets_new_error
     - A status clear and a new error in the same cycle leave the bit set

Unexpected memory response tests
--------------------------------

The module ``top_stray`` runs on the default, min, odd and mid builds. Its
responder (``dv/tests/llc_stray.py``) sends R beats and Bs on the memory
ports that no request of the port waits for, beside the memory model. It uses
a port's R or B channel only in a cycle that the latency stage leaves free,
and it sends an ID only when, in the cycle of the response, no read waits
whose AR handshake came before and whose last beat is still to come (for R),
and no write waits whose AW and last W handshakes came before and whose B is
still to come (for B). It follows these requests from the memory port's
pins. Every response it sends must therefore be dropped and logged, and the
test counts them itself, apart from the reference model. The kinds are:

.. list-table::
   :header-rows: 1

   * - Kind
     - Response
   * - R for a free entry
     - an ``rid`` below ``NUM_MSHRS`` with no read waiting
   * - R for an ID beyond the miss entries
     - an ``rid`` from ``NUM_MSHRS`` to 63
   * - Third R beat
     - the ID of a read whose second beat the memory sent in the cycle before
   * - R before the AR handshake
     - the ``arid`` of an AR that the memory port still offers, because memory
       held ``arready`` low
   * - B for a free entry
     - a ``bid`` below 16 with no write waiting for its B
   * - B for an ID beyond the write-back entries
     - a ``bid`` from 16 to 63
   * - B before the write data
     - the ``awid`` of a write whose AW the memory took and whose second W beat
       it has not taken
   * - Second B
     - the ID of a write whose B the memory sent in the cycle before

Each response carries random data, ``rresp`` or ``bresp`` (OKAY or SLVERR)
and ``rlast``, none of which may change the cache.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - stray_responses_under_traffic
     - Random reads and writes into two sets of every slice, more lines than
       ways, with random memory latency, interleaved R beats and AR, AW and W
       backpressure. The responder sends an R beat in a fifth of the free R
       cycles and a B in a fifth of the free B cycles of every slice, and
       takes a chance that lasts one cycle (a third beat, a second B, an R
       before the AR handshake, a B before the write data) at least every
       other time. Data
       (flat memory and scoreboard), no hang (watchdog 6,000 cycles), both
       channels on every slice, every kind at least once, then
       ``STRAY_COUNT``, ``STRAY_FIRST``, ``STRAY_STATUS``, ``IRQ_STATUS``,
       ``irq`` and its first rise against the responses sent and against the
       reference model, no data or write-back error logged, and the clears
   * - stray_responses_one_by_one
     - Single R beats, each followed by reads of ``STRAY_STATUS`` or
       ``STRAY_COUNT`` three cycles apart, from three offsets to the
       handshake, against the register delays of the model (the status
       changes for a read whose access phase is four cycles after the
       handshake, the count five), an R beat and a B of one slice in one
       cycle (the capture takes the R), two slices in one cycle (the capture
       takes the lower), IDs beyond every entry on every slice, and on every
       slice an R before its AR handshake, a third beat and a B before the
       write data, each followed by the request's own response, with the read
       data and the written-back data checked

The log is checked after a quiet spell of 40 cycles. ``irq`` must rise three
cycles after the handshake of the first response after a clear, one cycle
for the report and two for ``IRQ_STATUS``.

The responder is the memory model's guest (``MemorySlave.guest``). At every
falling edge the latency stage first chooses its own R beat and B for the next
cycle, and the responder may then hand a response to an R or B source of
cocotbext-axi that the stage left empty. The source drives the pins, so a
response of the responder can never share a cycle with one of the memory's.
The memory's monitor passes the handshakes of the responder's responses to it
and does not count them as its own, and no list of the stage changes for
them. The responder needs ``r_gap`` and
``b_gap`` at 0, and a response that is not taken in the cycle it was handed
for stops the test. In every other test the scoreboard fails on a memory
response that no entry waits for, because the memory model sends none.

RAM error tests
---------------

The module ``top_ecc`` runs on the default, min and odd builds. It changes
bits of the tag and data RAM rows that the interface specification names
for error injection, while every slice is idle except for the stuck bits
below, and tells the scoreboard which bits it changed. Every test checks the counts of the error
log against its own expectation and every log register against the
reference model, reads the RAM rows to check the stored codes, and runs the
scoreboard, which checks every commit record, read value and response code.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - tag_errors_are_corrected_or_drop_the_way
     - In the first and last slice, one-bit tag errors (the lowest data bit,
       the highest check bit, a random bit) replay the read once, are counted
       once and leave a rewritten tag. A two-bit error on a dirty line, found
       by a hit on the other line of the set, drops the way once: the capture
       holds slice, set, way, dirty bit and syndrome, ``IRQ_STATUS`` bit 3 and
       ``irq`` rise, occupancy drops by one, a later read gets memory's data
       and the line is never written back. A clean drop overflows the
       capture. Two bad ways take two replays, and four ops that meet one bad
       tag in one cycle count it once.
   * - corrected_tag_replays_its_op_once
     - In the first and last slice, reads and word writes in turn each meet
       one one-bit tag error while the slice is idle. Each op commits exactly
       one replay and then a hit, because the slice writes the corrected tag
       before it wakes the op. The error is counted once and the stored tag
       is rewritten.
   * - corrected_tag_replays_once_beside_fills
     - In the last slice, with a fixed memory latency of 20 cycles, a read
       meets a one-bit tag error at 40 offsets from three misses to other
       sets, so that the tag correction competes with their fills for the
       tag RAM. Every read replays exactly once and then hits.
   * - data_errors_on_every_word_and_path
     - One-bit and two-bit errors in each of the eight words, met by a read
       hit, a partial write to the bad word, a partial write to another word,
       a full-line write and a read and write merged into a self-fill. Counts
       per read of the line, SLVERR only on reads that cover an uncorrectable
       word, the corrected data, the stored word after a self-fill (written
       again, poisoned, or left as stored), and ``IRQ_STATUS`` bit 1 with
       ``irq``.
   * - data_errors_on_write_back_and_buffer_reads
     - The same errors in a dirty line that is evicted, with and without a
       read served from the write-back buffer while memory refuses the
       write: one count for the victim read, the corrected word or WSTRB low
       for the bad word, the write-back log, and SLVERR or corrected data
       from the buffer.
   * - tag_and_data_errors_in_one_cycle
     - A two-bit data error and a two-bit tag error in one slice and in two
       slices, swept over seven send offsets so that their reports meet in
       one cycle. Both are counted, each fills its own capture and neither
       overflows.
   * - errors_in_two_slices_in_one_cycle
     - Two-bit data errors, then two-bit tag errors, in the first and last
       slice read in one cycle. Both are counted, the earlier or lower slice is
       captured and the overflow bit is set. On a one-slice build, two bad
       words of one read stand in.
   * - overflow_is_exact
     - The overflow bits of both logs through one error, corrected errors,
       an error while valid, a clear of the valid bit alone, two errors in one
       read and a clear of both bits.
   * - stuck_tag_bit_does_not_hold_its_set
     - In the first and last slice, one tag bit of a resident clean line is
       held at the wrong value for four rounds of reads of that line and of
       more lines of its set than it has ways, from every port. Every read
       completes with memory's data, each correction is followed by one drop
       (``TAG_CORR_COUNT`` equals ``TAG_UNCORR_COUNT``), and the capture
       holds the stuck way with the syndrome of the stuck bit. This test
       runs without the scoreboard, and
       ``stuck_tag_bit_under_the_model`` repeats it with the scoreboard on.
   * - random_traffic_with_ram_errors
     - Twelve rounds of random reads and writes with memory read errors and
       backpressure. After each round the slices go idle and up to four
       random one-bit or two-bit errors are placed in resident tags and words.
       The scoreboard checks every read value, response code, commit record
       and replay, and every log register must equal the model's after
       every round.
   * - tag_errors_met_by_every_op_kind
     - In the first and last slice, one-bit and two-bit tag errors met by a
       partial write, a full-line write, a read miss with a write merged
       into it, a miss whose only eligible way is the bad one and a read
       served from the write-back buffer. Each replays once and then
       self-fills, hits, misses or merges. A corrected victim is written
       back to its own line, and a dropped dirty victim is never written.
   * - read_after_clean_invalidate_of_a_poisoned_word
     - In the first and last slice, a dirty line poisoned by a two-bit data
       error or by a memory error on its fill is clean-invalidated. A read
       taken from the write-back entry gets SLVERR for the poisoned word,
       and a read after the write-back gets memory's own word with OKAY.
       The maintenance read counts the bad words, and the write-back is
       logged as poisoned with ``IRQ_STATUS`` bit 0.
   * - error_log_read_under_traffic
     - Eight rounds with one data or tag error per slice, each line read
       six times from random ports while the log registers are read one
       after another. Every read is compared with the model's log for its
       own cycle, and with the whole log once the slices are idle.
   * - write_back_log_follows_the_model
     - In the first and last slice, a write-back with a poisoned word, one
       answered with SLVERR, a poisoned one followed by a failed one 32
       cycles after its B, and one that is both. ``ERR_STATUS`` bits 11:8,
       ``WB_ERR_ADDR`` and ``IRQ_STATUS`` bit 0 equal the test's own
       expectation and the model's, which must predict every case.
   * - tag_errors_met_by_maintenance_ops
     - In the first and last slice, one-bit and two-bit tag errors in a
       dirty line to be cleaned and in a clean line of the same set, met by
       a range clean of the line (line op), and in the first slice also by
       a clean of all (set op), which walks every set.
       The op of the set replays once, a corrected dirty line is written
       back and a dropped one is not, and the log equals the model's.
   * - state_row_changes_follow_the_model
     - In the first and last slice, ``valid`` cleared on a dirty line (a
       miss from memory, and the occupancy is not given back), ``dirty``
       cleared and set before an eviction (no write-back, one write-back),
       the cost of one way of a full set changed before a miss, on builds
       with more than one partition the partition of a line changed from 0
       to 1 before its eviction (the eviction takes the occupancy of
       partition 1), and ``pending`` set on a valid line (it still hits and
       a miss per way of its set takes another way). The scoreboard checks
       every outcome, and the occupancy is compared with the model's.
   * - stuck_tag_bit_under_the_model
     - The case of ``stuck_tag_bit_does_not_hold_its_set`` with three rounds
       of reads and the scoreboard on. Every commit record, read value and
       log register is checked against the model, and each correction is
       followed by one drop.

The module ``top_ecc_log`` runs on the default, min, mid and max builds. It changes
the same RAM rows with the scoreboard off and reads the error log.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - tag_errors_counted_once
     - One-bit tag errors in two slices (two sets on one slice) read together
       count 2 in ``TAG_CORR_COUNT``. Two-bit errors on two dirty lines count
       2 in ``TAG_UNCORR_COUNT``, set ``TAG_VALID`` and ``TAG_OVERFLOW`` and
       IRQ bit 3, log one of them with the dirty bit and its syndrome, and
       leave the occupancy of the two new lines unchanged. Reads after the
       clear report nothing.
   * - data_words_counted_apart
     - A line with two correctable and two uncorrectable words counts 2 and
       2 on every read, logs the lowest uncorrectable word with overflow,
       sets IRQ bit 1 and counts no tag error

Error log clear tests
---------------------

The module ``top_log_clear`` runs on the default, min and odd builds with the
scoreboard on. Each test feeds one of the four logs. In every round a first
error sets the valid bit, and a second error of the same kind is then aimed
at an APB write that clears the valid bit alone. Its report falls in the
cycle before the write's setup phase, in the setup phase, in the access
phase or in the cycle after, one offset per round. The test measures the
cycles from a submit to the setup phase and from the start of an error to
its report, aims by them, and stops when the report or the setup phase
misses its cycle.

After each round the capture, the valid and overflow bits, the count and the
interrupt bit are compared with the rule of the register guide and with the
reference model. The report before the setup phase must be counted as an
overflow, with the valid bit clear and the first capture kept, and every
later report must be captured with no overflow. The log is cleared before
the next round.

.. list-table::
   :header-rows: 1

   * - Test
     - Error
     - Report cycle
   * - data_log_clear_meets_a_report
     - A read of a resident line in the last slice with a two-bit error in
       one word, alternating between two such lines
     - Fourth cycle after the read's commit
   * - tag_log_clear_meets_a_report
     - A read of a new resident clean line in the last slice with a two-bit
       tag error, which drops the way
     - First cycle after the read's replay
   * - write_back_log_clear_meets_a_report
     - The write-back of a dirty line of slice 0 answered with SLVERR, whose
       B the memory holds and then sends eight cycles after the release
     - First cycle after the B
   * - stray_log_clear_meets_a_report
     - An R beat for a free miss entry of slice 0, sent by the responder of
       ``top_stray``
     - First cycle after the handshake

Specification edge tests
------------------------

The module ``top_spec_edges`` runs on the default, min and odd builds with the
scoreboard on. Each test aims at a cycle or a case of the interface
specification or the register guide that no other test pins. A transfer aimed
at cycle ``s`` has its setup phase in ``s``, and the scoreboard compares every
read with the reference model beside the test's own check. A power-good change
aimed at cycle ``c`` is driven on the pin in cycle ``c - 2``, as in section
`Supply faults`_.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
     - What it checks
   * - rises_while_on_draining_or_waking_are_ignored
     - Read traffic and one dirty line per slice in the leaving way, then three
       rounds: a fall of a way that is on, a fall of a draining way whose drain
       waits for a held B, and a fall in ``P + 2`` of a joining way with
       ``WAY_WAKE`` 40. Each fault is read, its bit and ``IRQ_STATUS`` bit 6
       are cleared, and power-good rises again before the drain ends or the
       way is on.
     - ``WAY_FAULT`` reads 0 in the cycle before each rise and in the second
       and fifth cycles after it, ``IRQ_STATUS`` bit 6 stays clear, the way
       is still draining with its drain open, or still waking, and the model
       sorts each rise as ignored
   * - slice_status_shows_a_load_from_the_cycle_after_its_effect
     - ``THRESH_INIT`` writes of 300 and 500, then twice a period of 16
       high-cost misses in slice 0 followed by a ``THRESH_SCOPE`` write of 0
     - ``SLICE_STATUS`` set up in ``e - 1`` or in the effect cycle ``e``
       shows the old threshold, and set up in ``e + 1`` or ``e + 2`` the new
       one, for the load in the last slice and for the restart in slice 0
   * - period_end_inside_the_band_stores_the_live_threshold
     - ``BAND`` 0 to 16 and ``PERIOD`` 4, then ``THRESH_INIT`` 100 with limits
       300 to 1024 and ``THRESH_INIT`` 2000 with limits 16 to 1024, each
       followed by 16 high-cost misses in slice 0 and wider limits
     - Wider limits show ``T`` unchanged (100, 2000) before the period end.
       After it, slice 0 shows the live threshold it stored (300, 1024) and
       the other slices still show 100 and 2000

The first cycle of a ``WAY_FAULT`` bit, ``c + 2``, is pinned by
``top_wayfault``, whose reads in ``c + 2`` show the fault of cycle ``c`` and
not the one of ``c + 1``. In that module the rises of power-good while a way is
on come while other fault bits or ``IRQ_STATUS`` bit 6 are set, and they are
read only after a clear, so only the model's sorting checks them there.

On the RTL of commit ``4053f5f``, ``make test TESTS=dv/tests/test_top.py
BW_TB_BUILDS=<build> BW_TB_MODULES=top_spec_edges JOBS=1`` passed the three
tests on each of the min, odd and default builds. The command took 2.1, 3.1
and 8.0 minutes of wall time when it built the simulation model, and 7, 10 and
52 seconds with the model already built. Each test ran in under 2 seconds on
min and odd and in 10 to 29 seconds on default. ``make four-state FOUR_STATE_PLAN=min:top_spec_edges`` with
the three tests in ``FOUR_STATE_TESTS`` passed all three, in 3 to 4 seconds
each. The mid and max builds were not run.

Slice testbench
---------------

``dv/unit/tag_pipe`` drives ``bw_slice`` through its request and answer
channels with a Python memory model. Its own reference applies every write in
commit order and checks read data, write-back data and strobes, error bits,
one answer per request, one MSHR per line, victims inside the mask and
among the ways on in the cycle before the miss commits, and the commit order
per line. It also checks the stash flag of every commit record,
the cost that the fill of a stash's MSHR writes into the state row and one
stash allocation event per stash miss. ``dv/unit/mshr`` checks the MSHR file,
stash fields included, against a Python model for 20,000 random cycles at 16,
24, 48 and 64 entries.

The maintenance tests (``slice_maint_tests.py``) drive the maintenance port
as the engine does and send an op again when its report has ``again`` set. The
reference predicts each maintenance op from the lines, dirty state and
partitions it tracks, and checks the way and write-back of the commit record,
``done``, ``again``, ``done_line``, the occupancy event and that no hit or
miss is counted. A set walk that commits while the reference holds a pending
way in its set, and a line op that commits while its line has a live MSHR,
are errors. A line that an invalidate drops reads afterwards as its newest
copy on the way to memory.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - main_path, random_traffic, random_hot_lines
     - Every outcome, with backpressure and reordered memory answers
   * - same_line_back_to_back, merge_before_fill, four_targets_then_write,
       fifth_target_wakeup, mshrs_busy_one_way
     - Design review: the D-stage recheck, merges just before a fill, the MSHR
       freed at the fill, replays under full admission and the line-order
       wake-up
   * - self_fill_pending, self_fill_keeps_row
     - Design review: the pending self-fill way and the self-fill that keeps
       cost and partition
   * - merge_around_self_fill
     - Partial writes merged into a self-filled line in the cycle before, in
       and after its line write in stage O, and the line that the fill op
       writes back
   * - line_ops, set_ops
     - Maintenance: each operation by line, and by set with every filter, on
       dirty, clean and absent lines, then a read-back. The LFSR steps only at
       misses.
   * - set_op_again
     - Maintenance: one op per write-back and per partition group, with
       ``again`` on every op but the last and the next start way in
       ``done_line``
   * - replay_live_mshr
     - Maintenance: a line op replays on a live miss, a live self-fill and
       line order, a set walk on a way pending for a miss or a self-fill, and
       both on a correctable tag error. A read of a set whose set walk waits
       replays until the walk commits. The later write-back carries the
       merged bytes.
   * - poisoned_writeback
     - Maintenance: a clean writes an uncorrectable word back with its strobes
       low, and the write-back error is reported
   * - occupancy_events
     - Maintenance: ``occ_dec_count`` and ``occ_dec_part`` of set and line
       invalidations
   * - miss_behind_clean_invalidate
     - Maintenance: a read 1 to 5 cycles behind a clean-invalidate misses and
       takes the line from the write-back entry. It hits after a clean and
       reads memory after an invalidate.
   * - maint_under_traffic
     - Maintenance phases among random traffic from every port, on the small
       and odd builds. Every set-walk replay after the first of its op must
       follow a fill of its own set. In one run of ``make test`` on the
       small build, set walks replayed 367 times for 317 that committed.
       line_ops, set_ops and miss_behind_clean_invalidate also run on the odd
       or default build.
   * - set_walk_wakes_at_fills_of_its_set
     - Maintenance: a set walk waits for one 300-cycle miss in its set while
       more than ten fills of other sets commit. It replays exactly once.
   * - idle_rate_and_wb_busy
     - Maintenance: one op taken per cycle when idle, and ``wb_busy`` set
       during write-backs and clear after the last B
   * - cost_saturated
     - All eligible ways at cost 3 while a hit raises one
   * - streaming_misses, read_hit_rate
     - 85% of the memory R peak, one read hit per cycle, seven cycles A to O
   * - tag_errors, tag_error_ops_in_flight, tag_errors_in_four_sets_at_once, tag_errors_in_two_ways
     - Errors injected into the tag RAM model. A one-bit error is corrected
       with one replay, one tag write and one report. A two-bit error drops
       the way with one report, its dirty flag and one occupancy drop. Reads
       of the set sent 0 to 2 cycles apart report the error once. Reads of
       four sets with one-bit errors, sent together or a cycle apart, each
       report their own error at their first pass and replay once, while the
       other corrections wait. A set with a one-bit and a two-bit error
       takes one replay for each.
   * - stuck_tag_bit
     - One tag bit held at the wrong value after every write of its row. The
       first read of the line replays for the correction, replays again for
       the drop and misses. Reads of more lines of the set than it has ways
       all finish, with one drop reported for every correction and tag write.
       On the design without the drop rule the read never finishes.
   * - data_errors, data_corrected_on_every_path
     - Errors injected into the data RAM model. One-bit errors are corrected
       and reported on a read hit, a self-fill, a read merged into it, a
       dirty victim and a miss served from its write-back entry, and the
       self-fill rewrites the word it touched. Two-bit errors give SLVERR,
       survive a partial write and are written back with their strobes low
       (the design review's case).
   * - line_order_wait, reset_mid_traffic
     - Line-order replays and reset under traffic
   * - stash_fill_costs
     - Stash misses of a full line and of partial lines fetched from memory
       leave each stash cost 0 to 3 with CS automatic, forced on and forced
       off, and an ordinary write miss leaves 1
   * - stash_from_write_buffer
     - A partial stash to a line in the write-back buffer, sent 0 to 3 cycles
       after the evicting miss, is fetched from there and leaves its cost
   * - stash_hit_is_ordinary, stash_merge_is_ordinary
     - A stash that hits raises the cost by one, whole-word or partial, and a
       stash merged into a core's read miss leaves the read's fill cost. Neither
       counts a stash allocation.
   * - merge_into_stash
     - A core read or write merged into a stash's miss leaves the stash cost
   * - stash_random_traffic
     - Stashes of random cost among reads and partial and full writes, with the
       CS mode changed under traffic, on the small and odd builds
   * - stray_responses_while_idle
     - On the small, odd and mshr16 slices, after writes that leave dirty lines
       and used write-back entries, R beats with every ID from 0 to 63, with
       and without ``rlast`` and with OKAY or SLVERR, and a B with every ID,
       some in the same cycle as an R beat. The miss, fill buffer and
       write-back registers are unchanged, no op commits, each response is
       reported on ``stray`` in the cycle after its handshake with its channel
       and ID, and the lines read back as written.
   * - stray_responses_under_traffic
     - On the same slices, random traffic with random ``arready``,
       ``awready`` and ``wready`` while stray R beats (12% of cycles) and Bs
       (8%) arrive with IDs that wait for nothing, chosen in the cycle that
       drives them. Among them are third beats right after the second beat of
       a read, and Bs for a write whose AW was accepted before its last W
       beat. Read data, write-back data and the reports are checked, and no
       MSHR, write-back entry or fill is left at the end. The checker
       ``bw_writeback_chk`` tracks the same windows on its own and asserts in
       every cycle that taken beats reach the fill buffers, dropped ones do not,
       each drop is reported and a written entry leaves ``ENTRY_WRITING`` only
       at a taken B.
   * - power_up_fill_of_a_way_past_the_last
     - On the mid (10 ways) and odd (12 ways) slices, stage D starts out
       holding a fill of each way number from the way count to 15, as its
       registers without reset may. The following misses, hits and writes in
       every set commit with no replay and no tag error report. On the RTL
       before the way guards it failed on 10 ways, where the reads replayed
       until the cycle limit, and passed on 12 ways.

The way power tests (``slice_power_tests.py``) drive the slice's
``way_power`` input as the controller does, every way on unless a test says
otherwise. With the victim check on, the reference restates the victim rule
at every miss from the row in stage D and the masks and ways on of the cycle
before the commit, and compares the victim and the costs that the miss
writes. A watcher notes every request that reaches the tag or data RAM
wrapper of a way that is shut down or not looked up.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - victims_follow_the_ways_on
     - On the small and odd builds, random traffic of three partitions while
       the ways on change every 1 to 5 cycles and the masks now and then,
       with answers refused 75% of the time so that misses wait in stage D.
       Every miss follows the victim rule with the values of the cycle
       before its commit, and at least one miss waited in D across a change.
   * - woken_way_taken_first
     - Two ways are off from reset. After four sets are full, one way wakes
       with a correct tag of the next line of each set and an uncorrectable
       row in its tag RAM. The next miss of each full set takes the woken way
       without an eviction, and no tag error is reported. In a set with
       invalid ways the misses take every invalid way, the second woken one
       included, before any eviction.
   * - line_in_way_not_looked_up
     - A way that holds lines of two full sets stops being looked up while
       its RAMs stay on. A read and a partial write of its lines miss and
       take other ways, a one-bit and a two-bit error in its tags are never
       reported, a clean set walk writes none of its lines back, and its RAM
       wrappers see no request.
   * - held_tag_of_way_not_looked_up_never_hits
     - A line hits in its way, which then stops being looked up with its
       RAMs on, so its tag RAM still holds that line's tag on its output and
       its state row still marks the line valid. A read of the same line
       misses and takes another way, and the way's RAM wrappers see no
       request.
   * - drain_of_leaving_ways
     - On the small and odd builds, every set holds dirty and clean lines of
       three partitions, four ways leave and a clean-invalidate set walk with
       the way filter covers every set. It waits for a 400-cycle write miss
       into a leaving way and for a self-fill, meets writes to lines of
       leaving ways, and takes one op per further dirty way and partition
       group. Afterwards the leaving ways hold no line, every dirty line of
       them was written back with its data, and the other ways keep their
       lines and dirty state.
   * - power_cycle_under_traffic
     - On the small and odd builds, six transitions in the controller's order
       under random traffic: the ways on drop, the drain runs, the leaving
       ways stop being looked up and shut down after the drain's write-backs,
       and the joining ways are looked up and on 12 cycles after their RAMs
       leave shutdown. No RAM request reaches a way that is shut down or not
       looked up.
   * - access_in_shutdown_is_flagged
     - A way is shut down while it is still looked up, which the controller
       never drives, and a read of its line reaches its tag RAM, or its data
       RAM in stage M. The checker assertion (``a_tag_no_access_in_shutdown``
       in ``bw_tag_pipe_chk``, ``a_no_access_in_shutdown`` in
       ``bw_data_array_chk``) stops the simulator, and the test passes only
       on that failure.

Maintenance engine testbench
----------------------------

``dv/unit/maint`` runs the register block and the maintenance engine
(``tb_maint``) against Python stand-ins for the slices, with the engine's
checker bound. The testbench also drives the stash allocation events of the
slices. A stand-in takes an op when its random ``ready`` is high,
reports it four or more cycles later (replays add 5 to 39 cycles), asks for
up to three re-entries of a set, and holds write-back entries for random
times from reports and from background traffic. The tests run on three
sizes (8 slices and 64 sets, 1 slice and 16 sets, 3 slices and 32 sets).

A second stand-in plays the way power controller. It starts a drain in the
cycle after an accepted ``WAY_ENABLE`` write when the write has leaving ways,
completes a write that changes no way in that same cycle, and otherwise
completes a random number of cycles after the drain is done (at least two)
or after the write when ways only join. A test can hold a transition and
complete it in a chosen cycle. It drives random states and power bits for the
ways above the build's count, which the registers must hide. The stand-in
follows the cycle rules of the interface specification but is not the
controller RTL, so these tests check the register block and the engine
alone.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - range_line_ops, range_size_picks_the_method
     - Ranges of 1 to ``NUM_SETS * NUM_WAYS`` lines go out as line ops, one
       per cycle at most, in line order, each to its home slice. One line
       more is a set walk with the range filter.
   * - set_walk_with_reentries
     - Whole-cache and partition scopes visit every set of every slice once
       in order, plus one op for each re-entry asked for
   * - idle_slices_take_one_op_per_cycle
     - An always-ready slice takes a walk op in every cycle, and re-entries
       add at most eight cycles
   * - done_waits_for_write_backs
     - ``BUSY`` falls one to three cycles after the last report and the fall
       of every write-back busy at it, and entries taken later do not hold it
   * - status_and_interrupt
     - ``BUSY`` in the next transfer, ``DONE``, ``IRQ_STATUS`` bit 2 and
       ``irq`` at done, W1C and the clear by a start
   * - refused_starts
     - Each refusal rule, a start in the transfer right after an accepted
       one, bound writes while busy, reserved command bits
   * - reset_mid_operation
     - Reset in a walk and in a range, then a full operation
   * - stash_enable_and_counters
     - ``STASH_ENABLE`` resets to 1, reads back bit 0 of each write and drives
       the configuration's stash enable. Stash allocation events from every
       slice, several in one cycle, add up in the stash counter of their
       partition, partitions at or above ``NUM_PARTS`` read zero, the hit
       counters do not move, and a write to a stash counter or a read past
       the array answers PSLVERR. Only a read of the low half latches the high
       half, which the test sets through the hierarchy, because a carry into
       it takes 2^32 events. The events come from the testbench, not from
       slices.
   * - drain_walks_leaving_ways
     - A drain is a clean-invalidate set walk with the ways filter and the
       leaving ways, visits every set of every slice, and ends by the done
       rule of a software operation. The engine runs from the second cycle
       after the write to the drain's done cycle, while ``MAINT_STATUS``,
       ``IRQ_STATUS`` bit 2 and the engine's ``done`` stay low. ``WAY_STATUS``
       reads busy in the next transfer and done after completion, with
       ``IRQ_STATUS`` bit 5 and ``irq``. Joining ways run no drain.
   * - drains_under_traffic
     - Shrinking, mixed, growing and unchanged transitions with re-entries,
       replays and write-backs, each followed by a software walk
   * - way_enable_refusals
     - Each ``WAY_ENABLE`` refusal (no way of the build, also by merged
       strobes, a partition without a way on before and after, a transition
       busy in the next transfer and later, a maintenance operation busy, a
       slice or the ways not ready) changes no register and starts nothing.
       A write with no strobes repeats the value.
   * - mask_and_maintenance_during_transition
     - In the transfers right after an accepted write, a mask of a draining
       way alone and a maintenance start are refused and a mask with a way
       that stays on is accepted. A mask of an off way, and of a waking way
       until its transition completes, is refused.
   * - status_follows_the_transition
     - Back-to-back reads of ``WAY_STATUS`` and ``IRQ_STATUS`` show busy from
       the cycle after the write to the completion cycle and done from the
       cycle after it. ``DONE`` stays set when a W1C meets the completion, a
       write leaves ``BUSY`` alone, and an accepted ``WAY_ENABLE`` write
       clears ``DONE``.
   * - registers_read_back
     - Reset values, ``WAY_STATE`` and ``WAY_POWER`` of the build's ways
       only, read-only and unmapped offsets, ``WAY_WAKE`` with strobes and
       its output, ``INIT_STATUS`` bits 0 and 1, and a reset in
       mid-transition followed by a full drain
   * - fault_register
     - A fault pulse of the controller in cycle ``n`` sets the way's
       ``WAY_FAULT`` bit and ``IRQ_STATUS`` bit 6 from ``n + 1``, pulses
       above the build set nothing, the bit stays until a write of 1, which
       acts in the cycle after its access phase, a pulse in that access
       phase keeps the bit and one in its setup phase or the cycle after
       does not, byte strobes clear their lane only, ``irq`` follows bit 6
       and its enable, and reset clears both registers

Way power controller testbench
------------------------------

``dv/unit/way_power`` runs the way power controller (``bw_way_power``) alone,
with its checker ``bw_way_power_chk`` bound, on three sizes (1 slice and 8
ways, 3 slices and 12 ways, 8 slices and 16 ways). Python plays the register
block, the engine and the supply switches. The register block writes
``WAY_ENABLE`` only once the last transition has completed, and the engine
raises ``drain_done`` 1 to 90 cycles after ``drain_start``. Each switch
follows its request after a delay drawn at every change, with a share of late
rises of 70 to 140 cycles where a test asks for them, and a test can hold a
way's power-good at a value.

The expected value of every output in every cycle comes from the cycle rules
of the interface specification, section "Way power-down", applied to the
write cycles, the pins and the drain's done as driven. The expected ``fault``
pulse of cycle ``n`` is the supply fault of cycle ``c = n - 1`` by the rules of
subsection "Supply faults", taken from the expected states of cycle ``c``,
and is zero in the cycle after a reset edge. The synchronized
power-good of cycle ``c`` is taken as the pin value driven in cycle ``c - 2``.
Each test also checks the named cycles (``t + 1``, ``t + 2``, ``X + 1``,
``X + 2``, ``P + 1``, ``P + 1 + WAKE``, ``Q`` and ``W``) directly from the
outputs it sampled.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - reset_wake_with_power_good_high
     - With power-good high through reset, every way leaves shutdown in cycle
       2 and is on from cycle 66 (``W``), ``ready`` rises in ``W``, the
       requests are high from cycle 1, and no ``done`` comes for the wake
   * - reset_wake_with_late_power_good
     - Power-good rises way by way after reset, ``WAY_WAKE`` changes while
       some ways count, and each way is on from ``P + 1 + WAKE`` with the
       value of its own cycle ``P``
   * - leaving_ways
     - Shrinks of one, two and a third of the ways, each grown back, then
       one way at a time down to a single way. A leaving way stops being
       eligible in ``t + 1``, is looked up to ``X``, shut down from ``X + 1``,
       drops its request in ``X + 2`` and is off after its first cycle at or
       after ``X + 1`` with power-good low. ``drain_start`` is one pulse in
       ``t + 1`` with the leaving ways.
   * - joining_ways
     - Growth from one way in two writes, with rise delays up to 30 cycles.
       A joining way is waking from ``t + 1``, requests from ``t + 2``, leaves
       shutdown in ``P + 1`` and is on, looked up and eligible from
       ``P + 1 + WAKE``.
   * - set_and_clear_at_once
     - Writes that swap ways that are on for ways that are off. Both halves
       run at once and ``Q`` is the later of their ends.
   * - wake_of_zero_and_reset_value
     - ``WAY_WAKE`` of 0, 64, 1, 2 and 300, changed after ``P``. With 0 the
       way is on in the cycle its RAMs leave shutdown.
   * - late_power_good
     - Joining ways that wait more than 64 cycles for power-good stay waking
       and shut down until ``P``
   * - reset_in_mid_transition
     - Resets of 1 to 3 cycles while leaving ways drain, with ways off and
       their supply down, while joining ways count and in the cycle after a
       write. Every way is waking with its request high and its RAMs shut
       down from the cycle after each reset edge, the abandoned write never
       completes, and a way off before the reset leaves shutdown only after
       its power-good is seen again.
   * - done_timing
     - A write that changes no way completes in ``t + 1`` without a drain,
       bits above the build change nothing, a leaving way whose power-good
       is low before the drain's done is off from ``X + 2``, and a joining
       way whose power-good is already high has ``P`` at ``t + 1``
   * - random_transitions
     - 40 random writes with random settle times, supply delays with late
       rises, drain lengths and resets of 1 to 3 cycles in mid-transition,
       every one with ``done`` in ``Q`` only
   * - fault_fall_while_on
     - A fall of one way and then of two ways in one cycle, each pulsed on
       ``fault`` in ``c + 1`` only, the way still on and looked up, and no
       pulse for the rise that follows while the way is on
   * - fault_fall_while_draining
     - Falls at ``X - 12`` and at ``X``, each pulsed in ``c + 1``, with the
       way off from ``X + 2``. The expected fall at ``X + 1`` gives no pulse.
   * - fault_fall_while_waking
     - Falls at ``P + 1`` and ``P + 6``, each pulsed in ``c + 1``, with the
       way still on from ``P + 1 + WAKE``. The expected rise at ``P`` and a
       fall at ``t + 1``, before the RAMs leave shutdown, give no pulse.
   * - fault_rise_while_off
     - A rise while off is pulsed in ``c + 1`` and the way stays off, and a
       later join has ``P`` at ``t + 1``. A rise at ``X + 2``, the first
       cycle the way is off, is a fault. A fall at ``X`` (a fault), a rise at
       ``X + 1`` with the RAMs shut down and the expected fall at ``X + 3``
       give one pulse only, and the way is off from ``X + 4``.
   * - fault_reset
     - Falls of every way while on, pulsed in ``c + 1``, then a reset. No
       pulse from the reset edges through the wake with late power-good. A
       fall at ``P + 2`` of the wake after a second reset is pulsed in
       ``P + 3``.
   * - faults_at_random
     - 30 random writes while random ways' power-good is flipped for 1 to 11
       cycles every 3 to 40 cycles, with ``fault`` checked in every cycle

RAM wrapper tests
-----------------

``dv/unit/common/test_ram.py`` runs each RAM wrapper alone, once with its
behavioural array and once with ``BW_ASAP7_MACROS`` defined, against a
Python model of its words. Both builds must pass the model and return the
same read data in every cycle, counting only the write groups that hold
written data. ``test_ram_1rw`` and ``test_ram_1r1w`` drive 4,000 cycles of
random reads and writes with random write masks, on five one-port and six
two-port shapes. The shutdown tests of ``bw_ram_1rw`` are listed below. They
run with the bound checker ``bw_ram_1rw_chk`` compiled in, whose
``a_read_zero_in_shutdown`` also fails on read data other than zero while
shutdown is high, in every simulation that binds it.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
     - What it checks
   * - test_ram_1rw_shutdown
     - 4,000 cycles of traffic on a data RAM of one way of the layout slice
       (256 x 576, 8 groups) and of the default slice (2,048 x 576, 8
       groups) and on a tag RAM of the layout slice (256 x 41), with
       shutdown windows of 1 to 40 cycles opened at random and no request
       inside a window
     - read data zero in every cycle of a window, more than ten windows per
       run, and after a window a word compared only once it has been written
       again, because the behavioural array loses its contents and the macro
       models keep them
   * - test_ram_1rw_request_in_shutdown_caught
     - a write and then a read request to a shut-down 256 x 576 RAM, on the
       behavioural and the mapped build
     - the chip enable of the wrapper, and in the mapped build the tiling's
       request and the first macro's chip enable, low during the request,
       and ``a_no_request_in_shutdown`` stopping the simulator. The test
       passes only on that failure.

Coverage
--------

``make test`` builds every simulation model with Verilator's line and
user coverage counters, and each run writes its own data file into
``build/coverage/data``. ``make coverage-report`` judges the data that the
last ``make test`` left there, so CI runs ``make test coverage-report`` and
the suite runs once. ``make coverage`` runs the suite and then the report.
The report refuses data of a run that was narrowed by ``TESTS``,
``BW_TB_BUILDS`` or ``BW_TB_MODULES`` or that did not finish, and it fails
when the data folder is missing. It merges the
data of every build of every testbench, top level and units alike, and counts
the points of files under ``rtl/`` only. Line coverage counts Verilator's
line points (one per statement block, ``if`` and ``case`` arm) and branch
coverage counts its branch points (an ``if`` without ``else`` and each side of
a conditional operator). Both must reach 90%. A point may be left out only by
a line of ``dv/coverage/exclusions.txt``, which gives its reason, and the
report lists every point so excluded. An exclusion that matches no point fails
the report, as do missing data and a cover point that is missed or not
listed. A point counts as hit when any instance in any build hits it. The
missed points include functions that run only during elaboration (in
``bw_asap7_pkg``, ``bw_secded_pkg`` and ``bw_pkg``), which stay in the count.
The report goes to ``build/coverage/report.txt``, with annotated sources in
``build/coverage/annotated/``, and ``dv/coverage/exclusions.txt`` is empty.

The cover points are cover properties bound into the design by
``dv/checkers/bw_tag_pipe_cover.sv``, ``dv/checkers/bw_cost_cover.sv``,
``dv/checkers/bw_writeback_cover.sv``,
``dv/checkers/bw_way_power_chk.sv``, ``dv/checkers/bw_regs_chk.sv`` and
``dv/checkers/bw_maint_chk.sv``, and cover properties of the testbench in
``dv/tb/bw_llc_tb.sv``. ``dv/coverage/cover_points.txt`` lists them with the test that must reach
each one. Each is reported as hit or missed over the whole run, and again in
the run of its own test on every build that test runs on. A miss in either
fails the report, also where the run is a listed known issue. A line may end
with a fifth field that lists builds, and the point is then judged in the
runs of its own test on those builds only, because its case needs a build
parameter that the others lack.

The cost unit's cover module also has points of the threshold
controllers. Others span several controllers and the register block, so the
testbench finds them. ``dv/tb/bw_llc_tb.sv`` holds a
cover property on each bit of ``tb_thresh_mark``, and ``top_thresh`` sets a
bit for one cycle when the model's trace of fills and restarts shows the
case. The trace is built from the ports, the register writes and the commit
records, so these points are only as right as the model, which the
scoreboard holds to the design in the same run.

The point on ``tb_hazard_mark`` is set by
``top_hazards.drained_write_back_entry_frees_while_idle`` for one cycle after
its read hit is answered, when the memory port still holds 15 writes of the
slice without their B. It marks the state in which only the write-back entry
that has had its B can be free.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
     - Test
   * - c_all_ways_at_cost_three_while_hit_raises_one
     - a miss allocates while every eligible way of its set is valid at cost 3,
       and the op one stage ahead is a hit on the same set that writes the row
     - top_review.all_ways_at_cost_three_while_hit_raises_one
   * - c_read_of_line_in_write_back_buffer
     - a read miss is fetched from the write-back buffer
     - top_review.read_of_line_in_write_back_buffer
   * - c_hit_outside_way_mask
     - a read or write hits a way outside its partition's current mask
     - top_partition.shrunk_mask_keeps_lines_resident
   * - c_miss_beside_lines_outside_way_mask
     - a miss allocates in a set that holds valid lines outside the
       requester's mask
     - top_partition.shrunk_mask_keeps_lines_resident
   * - c_issued_count_wraps_during_miss
     - a trained fill commits with an issued count below its snapshot
     - top_cost.issued_count_wraps_during_long_miss
   * - c_period_end_with_high_cost_fill
     - a period ends in the cycle a high-cost fill is counted, which starts
       the new period's high-cost count
     - top_cost.period_boundary_under_streaming_fills
   * - c_stash_full_line_miss
     - a stash allocates the miss entry of a full-line write
     - top_stash.full_line_stash_miss_at_every_cost
   * - c_stash_miss_from_memory
     - a partial stash allocates a miss entry that fetches from memory
     - top_stash.partial_stash_miss_from_memory
   * - c_stash_miss_from_write_back_buffer
     - a partial stash allocates a miss entry that takes its line from the
       write-back buffer
     - top_stash.partial_stash_miss_from_write_back_buffer
   * - c_stash_hit
     - a stash hits with whole words
     - top_stash.stash_hit_on_core_line
   * - c_stash_self_fill
     - a stash hits with a partial word and starts a self-fill
     - top_stash.stash_hit_on_core_line
   * - c_stash_merge
     - a stash merges into a live miss entry that a core's read allocated
     - top_stash.stash_merged_into_core_read_miss
   * - c_way_on_to_draining, c_way_draining_to_off
     - a way that is on becomes draining, and a draining way becomes off
     - top_waypower.dirty_lines_written_back_before_power_down
   * - c_way_off_to_waking, c_way_waking_to_on
     - a way that is off becomes waking, and a waking way becomes on
     - top_waypower.drop_to_one_way_and_back
   * - c_way_drain_with_dirty_line
     - an op of a drain writes back a dirty line of a leaving way
     - top_waypower.dirty_lines_written_back_before_power_down
   * - c_way_late_power_good
     - a joining way waits more than 64 cycles for its power-good
     - top_waypower.late_power_good_and_wake_times
   * - c_way_enable_refused_busy, c_way_enable_refused_maint,
       c_way_enable_refused_init, c_way_enable_refused_no_way,
       c_way_enable_refused_partition
     - a ``WAY_ENABLE`` write is refused for each of its five causes
     - top_waypower.every_refused_write
   * - c_way_mask_refused_not_on
     - a ``WAY_MASK`` write is refused because it holds no way that is on
       and not draining
     - top_waypower.every_refused_write
   * - c_maint_refused_transition
     - a ``MAINT_CMD`` write is refused while a transition is busy
     - top_waypower.every_refused_write
   * - c_thresh_partition_controller
     - a controller other than 0 trains in partition scope (default, odd and
       mid builds)
     - top_thresh.scope_write_lands_on_a_period_end
   * - c_thresh_adjacent_period_ends
     - a period end takes effect while the last miss of another
       controller's period commits (default, odd and mid builds)
     - top_thresh.period_ends_of_two_controllers_in_adjacent_cycles
   * - c_thresh_restart_with_fill, c_thresh_restart_drops_step,
       c_thresh_restart_drops_average
     - a trained fill commits in the cycle a scope write restarts the
       controllers, and a restart meets a period end whose last miss
       committed two cycles or one cycle before
     - top_thresh.scope_write_lands_on_a_period_end
   * - c_tb_thresh_fill_in_slice_scope
     - a counted fill commits in slice scope
     - top_thresh.config_write_while_fill_waits
   * - c_tb_thresh_fill_in_partition_scope
     - a counted fill of a partition other than 0 commits in partition scope
       (of partition 0 on the min build)
     - top_thresh.scope_write_lands_on_a_period_end
   * - c_tb_thresh_restart_end_in_e_minus_2, c_tb_thresh_restart_end_in_e_minus_1
     - a ``THRESH_SCOPE`` restart in cycle ``e`` drops a period end whose
       last miss committed in ``e - 2``, or in ``e - 1``
     - top_thresh.scope_write_lands_on_a_period_end
   * - c_tb_thresh_restart_end_in_e
     - the miss that would end a period commits in the restart cycle ``e``
       and starts the new period
     - top_thresh.scope_write_lands_on_a_period_end
   * - c_tb_thresh_restart_no_end_nearby
     - a restart in cycle ``e`` with no counted fill of the slice in
       ``e - 2`` to ``e``
     - top_thresh.scope_write_lands_on_a_period_end
   * - c_tb_thresh_adjacent_period_ends
     - the last misses of period ends of two controllers of one slice commit
       in adjacent cycles (default, odd and mid builds)
     - top_thresh.period_ends_of_two_controllers_in_adjacent_cycles
   * - c_tb_thresh_select_refused
     - a ``THRESH_SELECT`` write at or above ``NUM_PARTS`` is refused (min,
       odd and mid builds)
     - top_thresh.thresh_select_readback_and_refusal
   * - c_qdepth_ar_with_aw, c_qdepth_ar_with_last_r, c_qdepth_ar_with_b
     - a miss's memory AR handshake meets an AW handshake, a taken second R
       beat or a taken B of its port in the same cycle
     - top_qdepth.same_cycle_handshakes_at_a_miss_ar
   * - c_qdepth_write_in_depth
     - a miss's memory AR handshake while a write is in flight
     - top_qdepth.write_back_in_flight_counts_in_depth
   * - c_qdepth_largest_depth
     - a miss's memory AR handshake with every other MSHR and every
       write-back entry in flight
     - top_qdepth.largest_depth_at_weight_255
   * - c_qdepth_weight_before_last_r, c_qdepth_weight_at_last_r, c_qdepth_weight_after_last_r
     - the weight that the slice sees changes in the cycle before, in or
       after a last R beat
     - top_qdepth.weight_written_around_a_last_r_beat
   * - c_qdepth_discount_above_delta
     - a trained fill commits with a discount larger than its delta
     - top_qdepth.raw_above_and_weighted_below_the_threshold
   * - c_drained_free_while_idle
     - a drained write-back entry is freed while stages C and D hold no
       valid op
     - top_hazards.drained_write_backs_take_a_full_burst,
       top_hazards.drained_write_back_entry_frees_while_idle
   * - c_bypass_behind_leave
     - a read line bypasses the reorder RAM in the cycle after its same-ID
       predecessor left, while its wait flag is still set
     - top_same_id.in_order_same_id_single_beat_stream
   * - c_select_behind_leave
     - a waiting reorder entry is selected in the cycle after its same-ID
       predecessor left, while its wait flag is still set
     - top_same_id.same_id_chain_drains_from_the_reorder_ram
   * - c_tb_qdepth_ar_with_aw
     - a probe miss's memory AR handshake meets an AW handshake of its slice
       in the same cycle, which its depth leaves out
     - top_qdepth.same_cycle_handshakes_at_a_miss_ar
   * - c_tb_qdepth_ar_with_last_r
     - a probe miss's memory AR handshake meets a taken last R beat of its
       slice in the same cycle, which its depth still counts
     - top_qdepth.same_cycle_handshakes_at_a_miss_ar
   * - c_tb_qdepth_ar_with_b
     - a probe miss's memory AR handshake meets a taken B of its slice in
       the same cycle, which its depth still counts
     - top_qdepth.same_cycle_handshakes_at_a_miss_ar
   * - c_tb_qdepth_ar_with_other_slice_ar
     - a probe miss's memory AR handshake meets an AR handshake of another
       slice (default, odd and max builds)
     - top_qdepth.same_cycle_handshakes_at_a_miss_ar
   * - c_tb_qdepth_discount_above_delta
     - a trained fill's discount is larger than its issued delta
     - top_qdepth.raw_above_and_weighted_below_the_threshold
   * - c_tb_qdepth_largest_depth
     - a miss's memory AR handshake meets every other MSHR and every
       write-back entry in flight
     - top_qdepth.largest_depth_at_weight_255
   * - c_tb_qdepth_weight_before_last_r
     - a ``QDEPTH_WEIGHT`` write takes effect in the cycle before a probe
       fill's last R beat
     - top_qdepth.weight_written_around_a_last_r_beat
   * - c_tb_qdepth_weight_on_last_r
     - a ``QDEPTH_WEIGHT`` write takes effect in the cycle of a probe fill's
       last R beat
     - top_qdepth.weight_written_around_a_last_r_beat
   * - c_tb_qdepth_weight_after_last_r
     - a ``QDEPTH_WEIGHT`` write takes effect in the cycle after a probe
       fill's last R beat
     - top_qdepth.weight_written_around_a_last_r_beat
   * - c_tb_qdepth_read_after_fill_hits
     - at weight zero a read commits in the cycle after its line's fill and
       hits
     - top_qdepth.weight_zero_read_after_fill_hits
   * - c_tb_qdepth_write_back_in_depth
     - a probe miss's depth counts a write-back that waits for its W beats
       or its B
     - top_qdepth.write_back_in_flight_counts_in_depth
   * - c_tb_qdepth_dropped_response_then_miss
     - a probe miss follows a dropped R beat or B
     - top_qdepth.dropped_responses_keep_the_depth
   * - c_tb_hit_while_fifteen_write_backs_wait
     - a read hit is answered while every other write-back entry of its
       slice has its write at memory and waits for its B
     - top_hazards.drained_write_back_entry_frees_while_idle
   * - c_way_miss_takes_leaving_way_last_cycle
     - an allocation takes a way that the tag pipeline's view of the ways
       that are on drops in the next cycle (a miss of ``t + 1``)
     - top_waypower_cycles.miss_commits_in_t_plus_one_and_t_plus_two
   * - c_way_miss_after_leaving_way_left
     - an allocation in the first cycle after a way of its mask left that
       view (a miss of ``t + 2``)
     - top_waypower_cycles.miss_commits_in_t_plus_one_and_t_plus_two
   * - c_way_miss_before_joining_way_on
     - an allocation in the last cycle before a way of its mask joins that
       view (a miss of ``P + 1 + WAKE``)
     - top_waypower_cycles.miss_commits_in_last_wake_cycle_and_after
   * - c_way_miss_takes_joining_way_first_cycle
     - an allocation takes a way in the first cycle it is in that view (a
       miss of ``P + 2 + WAKE``)
     - top_waypower_cycles.miss_commits_in_last_wake_cycle_and_after
   * - c_way_enable_refused_at_completion, c_way_enable_accepted_after_completion
     - a ``WAY_ENABLE`` write set up in the cycle in which the controller
       reports completion is refused, and one set up in the cycle after it
       is accepted
     - top_waypower_cycles.way_enable_written_around_completion
   * - c_way_enable_refused_before_maint_done
     - a ``WAY_ENABLE`` write set up in the last cycle in which the register
       block holds ``MAINT_STATUS.BUSY`` is refused
     - top_waypower_cycles.way_enable_written_around_maintenance_done
   * - c_irq_way_done_every_cause_enabled, c_irq_way_done_with_maint_enabled,
       c_irq_way_done_nothing_enabled
     - ``IRQ_STATUS`` bit 5 rises with ``IRQ_ENABLE`` at every cause, at bits
       5 and 2, and at none
     - top_waypower_cycles.irq_follows_every_enable_value_in_transitions
   * - c_irq_maint_done_with_way_enabled
     - ``IRQ_STATUS`` bit 2 rises with ``IRQ_ENABLE`` at bits 5 and 2
     - top_waypower_cycles.irq_follows_every_enable_value_in_maintenance
   * - c_drain_done_after_last_report, c_drain_done_after_quiet_reports
     - the engine ends a drain in the cycle after the last report of its
       ops, and three or more cycles after it, held by a write-back
     - top_waypower_cycles.drain_done_from_the_ports
   * - c_fault_fall_on, c_fault_fall_draining, c_fault_fall_waking,
       c_fault_rise_off
     - power-good falls while its way is on, drains with its RAMs running or
       wakes with its RAMs out of shutdown, or rises while its way is off
     - the four fault tests of top_wayfault, one point each (see `Supply
       faults`_)
   * - c_supply_fall_at_drain_shutdown
     - power-good falls in ``X + 1``, which is no fault
     - top_wayfault.fall_while_draining_around_drain_done
   * - c_way_off_right_after_shutdown
     - a way whose power-good fell in its drain is off in ``X + 2``
     - top_wayfault.recovery_after_fall_while_on
   * - c_way_joins_with_power_good_high
     - a joining way finds its power-good high in ``t + 1``
     - top_wayfault.rise_while_off_and_join_with_power_good_high
   * - c_supply_fault_meets_irq_clear
     - a fault sets ``IRQ_STATUS`` bit 6 in the cycle its clear acts
     - top_wayfault.fall_while_on_sets_its_bit_and_clears
   * - c_supply_fault_irq_at_reset
     - a reset while ``IRQ_STATUS`` bit 6 is set
     - top_wayfault.reset_clears_faults_and_reports_nothing

Running the checks
------------------

CI runs ``.ci/run``. It installs the system and Python packages into a fresh
environment, checks that every tool that the CI targets call is installed
(``make tools-check``), and then runs ``make -k -j$(nproc) --output-sync=target
JOBS=$(nproc) ci``. Every job count follows the number of cores, so the same
command serves a machine with 2 cores and one with 8.

CI schedule
~~~~~~~~~~~

``make ci`` runs each target of the table below under ``.ci/timed``, which
prints its start and end time, and ends with a table of every target's time
and result. It fails when a target failed or left no result. Only the coverage
report and the check of the mutant kills read what the tests leave behind, so
every other target starts with the tests. The targets are listed slowest first,
because a make with fewer slots than targets (two on a 2-core machine) starts
them in that order.

.. list-table:: Targets of ``make ci``
   :header-rows: 1

   * - Target
     - Starts
     - Runs
   * - ``test``
     - at once
     - unit, model and top-level tests, and writes the test record
   * - ``mutant-rows``
     - at once
     - every row of the mutant table (section "Mutants")
   * - ``lint``
     - at once
     - lint of every build, of the testbench list and of the register header
   * - ``formal``
     - at once
     - the proofs of the formal proof guide
   * - ``four-state``
     - at once
     - the CI subset of the four-state run (section "Four-state run")
   * - ``elab``
     - at once
     - the elaboration check of every build
   * - ``coverage-report``
     - after ``test``
     - the coverage report of the test data (section "Coverage")
   * - ``mutant-check``
     - after ``test`` and ``mutant-rows``
     - the check of every kill against the unmutated test

Under a parallel make, the sub-makes of lint, elaboration and the proofs, the
test workers, the simulation compiles, the mutant rows, the proofs of the
mutants and the four-state tests take their slots from make's job server, so
``-j`` bounds the jobs of all targets together. Without ``-j``, each target
runs ``JOBS`` jobs of its own (``nproc`` by default), and ``make mutants``
runs half as many rows at a time.

``make test`` starts the five top-level builds when the session starts,
slowest first (default, max, odd, mid, min), and runs the unit and model tests
while they compile, then the top-level tests from the quickest build to the
slowest. A build that still waits for a slot when the session ends is given
up, because its tests have built it by then. Without this, on 2 cores, the
session would hold its slot idle until another target ended. The test workers
take queued tests from each other (pytest-xdist's ``worksteal``), so a worker
that waits for a slot holds back only its current and next test. Compiles go
through ccache when it is installed, with the cache in ``build/ccache``, and
the mutant copies share it.

Half an hour on 8 cores is 240 processor minutes. The same work on 2 cores
takes at least 120 minutes, so a run that keeps 8 cores busy for more than 30
minutes cannot land on 2 cores either. The table gives the processor time of
the targets that were measured one at a time.

.. list-table:: Processor time of CI targets, each run alone
   :header-rows: 1

   * - Target
     - Processor time
     - Measured by
   * - ``mutant-rows`` with ``mutant-check``
     - 33 minutes, of which the 15 unmutated runs that the test record saves
       in CI are a part
     - ``dv/mutants/run.py --all --jobs 4`` on ``c7e9dbb`` (section "Mutants")
   * - ``four-state``
     - 2.3 minutes (2.1 minutes of wall time)
     - ``make four-state JOBS=2`` on ``f402c82``
   * - ``formal``
     - 5.2 minutes
     - the sum of the processor times in the formal proof guide

``make test``, ``lint`` and ``elab`` were not measured this way.

``.ci/run`` passed on a clean clone of commit ``d1ca4cc`` with an empty HOME
in 21.5 minutes on 8 cores with nothing else running. The table gives each
target's wall time in that run. The installs took 10 s, because the system
packages were already present. A clean run of commit ``fcc64bb`` on the same
machine took 43.8 minutes, and the cause of the difference is not known.
On commit ``10509ff``, which adds the one-ID throughput tests and the
reorder and cost changes, ``.ci/run`` passed on a clean clone with an empty
HOME in 27.6 minutes, alone on 8 cores. In that run ``test`` took 27.2
minutes (1,256 passed, 5 skipped), ``mutant-rows`` 15.6, ``formal`` 6.3 (18
proofs), ``four-state`` 6.7 (34 of 34), ``lint`` 3.9 and ``elab`` 0.2.

.. list-table:: Targets of ``.ci/run`` on commit ``d1ca4cc``, 8 cores
   :header-rows: 1

   * - Target
     - Start (min)
     - Wall time (min)
     - Result
   * - ``test``
     - 0.0
     - 21.2
     - 1,254 passed, 5 skipped
   * - ``mutant-rows``
     - 0.0
     - 12.5
     - every row done
   * - ``lint``
     - 0.0
     - 3.0
     - passed
   * - ``formal``
     - 0.0
     - 4.3
     - 18 proofs passed
   * - ``four-state``
     - 0.0
     - 6.1
     - 34 of 34 as expected
   * - ``elab``
     - 0.0
     - 0.2
     - passed
   * - ``coverage-report``
     - 21.2
     - 0.2
     - line 97.3%, branch 96.0%, 84 of 84 cover points
   * - ``mutant-check``
     - 21.2
     - 0.0
     - 63 killed, 18 proved equal, 2 waived

No random test was shortened beyond the eight default-build runs and the
queue depth random test that run at part of their length in CI (section
"Suites per build"), and no directed test left CI.

Test record
~~~~~~~~~~~

When the tree is a commit without changes, ``make test`` records in
``build/test/record.json`` which tests passed, together with the commit and
the Python and Verilator versions. ``make mutant-check`` and ``make mutants``
read it to learn whether a killing test passes without its mutant. The record
is used only while the tree is still that commit with no change and the
versions match. A test that it does not show as passed is run again, so a
missing, partial or stale record costs time but never passes a test.

Mutants
~~~~~~~

The mutant table ``dv/tests/cases/mutants/mutants.tsv`` holds one-line faults
drawn by ``dv/mutants/draw.py``. They are deliberate test bugs, applied to a
copy of the tree under ``build/mutants/``, never to the design. Each row
gives the line's old and new text, the row's own test list (column
``test``), and the test that kills it as a pytest node id (column ``kill``)
with its simulation build (column ``build``, a top-level build or
``unit:FOLDER`` for a unit testbench). ``dv/tests/cases/mutants/units.txt``
gives each unit's full test command.

A kill is a failed check in a simulation that built: an assertion of a bound
checker, a scoreboard mismatch, a protocol check of the testbench or the
testbench's cycle watchdog. A build error, a wall-clock time-out (1,800 s for
one command), a pytest error without a failed test and a Python fault of the
testbench itself (``NameError``, ``AttributeError``, ``TypeError`` and the like)
are not kills. A kill counts only where the same test passes without the
mutant.

.. list-table:: How each kind of row is run
   :header-rows: 1

   * - Row
     - Run
     - Passes when
   * - killed, with a test in ``kill``
     - that test alone, stopping at its failure
     - the test fails
   * - the recorded test no longer kills it
     - the unit's full command next
     - never, see below
   * - no test in ``kill`` (a new row)
     - the unit's full command
     - never, see below
   * - proved equal (``equivalent.txt``)
     - its proofs again, at every parameter set listed
     - every proof passes
   * - waived (``waivers.txt``, at most two)
     - its whole ``test`` command
     - every test passes

A row whose result differs from the table fails the target, also when the
unit's full command kills it. The target prints each such row on a line that
begins ``CHANGED``, with the test that the table gives and the one that killed
it. ``dv/mutants/run.py --all --record`` (or ``--ids`` with the rows) writes
the new killing tests into the table, which you then commit. New rows, such as
those drawn for a new feature, join the same way: draw them, run them with
``--record`` and commit the table. A survivor fails the target until it gets
a test, a proof or one of the two waivers.

``make mutant-rows`` runs the rows and keeps their results in
``build/mutants/rows.json``, and ``make mutant-check`` checks every killing
test against the test record and runs the ones that the record lacks without
the mutant, in ``build/mutants/baseline``. ``make mutants`` does both.
The proofs start first, in the order of ``equivalent.txt``, which puts M057
(805 s in the ``make ci`` of commit ``bb7a4ec``) first, then the waived rows,
then the rows whose killing test needs the slowest build, and last the rows
without a test. The results are written to ``build/mutants/results.tsv``.

On commit ``c7e9dbb``, ``dv/mutants/run.py --all --jobs 4``, which does the
work of ``make mutants`` without a test record, gave the results below. Every
killed row was killed by the test that the table gives, each kill was a failed
check in a simulation that built, and each of the 15 killing tests passed
without its mutant. The run took 31 minutes of wall time and 33 minutes of
processor time (user and system) on a machine shared with other runs at a load
average near 30, so the row times below are wall times about three times
those of an idle machine.

.. list-table:: Mutant rows on ``c7e9dbb`` (``dv/mutants/run.py --all --jobs 4``)
   :header-rows: 1

   * - Result
     - Rows
     - Build of the killing test
     - Wall time of the rows
   * - killed
     - 56
     - 17 on ``unit:maint``, 13 on ``unit:tag_pipe``, 7 on
       ``unit:way_power``, 2 on ``unit:common``, 15 on min and 2 on odd
     - 2,774 s, from 4 s to 211 s a row, median 43 s
   * - proved equal
     - 13
     -
     - 1,573 s, the longest M053 (632 s), M065 (315 s) and M057 (212 s)
   * - waived
     - 2
     -
     - M002 1,305 s and M028 1,357 s

Twelve rows for cost weighted by queue depth, M075 to M086, were drawn by
``dv/mutants/draw.py --since 5f78730 --files 'rtl/*/*.sv' --seed qdepth
--count 12`` from the RTL lines that cost weighting by queue depth adds or
changes, six of them in control logic. The slice, cost and register units
run ``top_qdepth`` on the min build ahead of their other tests. The rows were
run with ``dv/mutants/run.py --ids ... --record``, and every killing test
passed without its mutant. The results below are those of a run of all
twelve rows on commit ``fb64eac`` with ``--jobs 1``, which took 12 minutes.
``weight_reads_back`` was added to ``top_qdepth`` for M085.

.. list-table:: Queue depth mutant rows
   :header-rows: 1

   * - Row
     - Line
     - Mutant
     - Result
     - Killing test or proof (min build)
   * - M075
     - ``bw_writeback.sv`` 550
     - the depth is recorded in every cycle without an AR handshake instead
       of in the cycle of one
     - killed
     - ``top_qdepth.same_cycle_handshakes_at_a_miss_ar``, by ``a_fill_depth``
   * - M076
     - ``bw_tag_pipe_weigh.sv`` 27
     - the depth in stage T is always 0
     - killed
     - ``top_qdepth.same_cycle_handshakes_at_a_miss_ar``, by
       ``a_weighted_delta``
   * - M077
     - ``bw_cost.sv`` 156
     - a weighted delta is below the threshold only if it is also below the
       lower limit
     - killed
     - ``top_qdepth.same_cycle_handshakes_at_a_miss_ar``, by
       ``a_class_against_live``
   * - M078
     - ``bw_regs_cost.sv`` 130
     - ``QDEPTH_WEIGHT`` resets to 255
     - killed
     - ``top_partition.victims_stay_inside_masks``, on a victim way
   * - M079
     - ``bw_tag_pipe_weigh.sv`` 37
     - the discount and the raw delta are taken while the pipeline holds
     - killed
     - ``top_qdepth.same_cycle_handshakes_at_a_miss_ar``, by
       ``a_weighted_delta``
   * - M080
     - ``bw_tag_pipe_weigh.sv`` 50
     - the weighted delta is taken while the pipeline holds
     - killed
     - ``top_qdepth.same_cycle_handshakes_at_a_miss_ar``, by
       ``a_weighted_delta``
   * - M081
     - ``bw_tag_pipe_admit.sv`` 126
     - the lint sink of the fill's depth and weight is tied to 1
     - equal
     - ``reset`` proof of ``bw_tag_pipe_admit``
   * - M082
     - ``bw_fill_buf.sv`` 135
     - a self-fill event carries a depth of all ones
     - equal
     - ``reset`` proof of ``dv/mutants/bw_fill_buf_seen.sv``
   * - M083
     - ``bw_fill_buf.sv`` 137
     - a self-fill event carries an error
     - equal
     - ``reset`` proof of ``dv/mutants/bw_fill_buf_seen.sv``
   * - M084
     - ``bw_fill_buf.sv`` 136
     - a self-fill event carries a weight of 255
     - equal
     - ``reset`` proof of ``dv/mutants/bw_fill_buf_seen.sv``
   * - M085
     - ``bw_regs_cost.sv`` 71
     - ``QDEPTH_WEIGHT`` reads as all ones
     - killed
     - ``top_qdepth.weight_reads_back``, on the register read
   * - M086
     - ``bw_writeback.sv`` 669
     - a line copied from the write-back buffer carries a depth of all ones
     - equal
     - ``netlist`` proof of ``dv/mutants/bw_writeback_seen.sv``

The proofs are described in the formal proof guide, section "Mutants proved
equal".

M083 and M086 survive every test. No logic reads the error bit of a fill
event after stage A copies it into the fill op, and the line that M086
changes always carries a weight of 0, so its depth never reaches a discount.
Both are proved equal to the design, so their results in the table come
from a run of ``dv/mutants/run.py --ids M082 M083 M084 M086 --jobs 2`` on commit
``ee85cd9``, which reports all four equivalent in 81 seconds, and not from
the run of all twelve rows.

Four-state run
--------------

``make four-state`` runs top-level tests on a four-state simulator, in which
every register and RAM word starts unknown, with every bound checker and cover
property compiled in. CI runs a fixed subset that reaches every top-level test
module, and a release also runs the full set with ``make four-state-full``.
Both refuse a plan that leaves out a module of ``SUITES`` in
``dv/tests/test_top.py``, so a new module must join the subset. You can run
another set with ``FOUR_STATE_PLAN``, whose groups ``BUILDS:ENTRIES`` are
separated by ``;`` and whose entries are modules, ``module.test`` names or
``all`` for the build's suite (for example ``min,odd:all;default:top_basic``).
A run fails on a failed test, on a failed assertion, and on a listed known
issue that passes. Known issues of this run are listed in
``dv/known_issues.txt`` under the prefix ``four-state::``.

.. list-table:: Sets of the four-state run
   :header-rows: 1

   * - Target
     - Build
     - Tests
   * - ``four-state`` (CI)
     - min
     - one test of every module of the min suite:
       ``top_basic.smoke_every_port_and_slice``,
       ``top_bursts.unsupported_bursts_answer_slverr``,
       ``top_order.reads_on_one_port_accepted_back_to_back``,
       ``top_regs.reset_values_and_write_back``, ``top_reset.reset_alone``,
       ``top_partition.shrunk_mask_keeps_lines_resident``,
       ``top_cost.io_misses_do_not_count``,
       ``top_thresh.thresh_init_in_partition_scope``,
       ``top_cost_cores.stalling_and_covering_cores_period_256``,
       ``top_review.four_targets_then_partial_write``,
       ``top_errors.read_error_answers_by_covered_words``,
       ``top_maint.done_after_a_failed_write_back``,
       ``top_ecc.errors_in_two_slices_in_one_cycle``,
       ``top_ecc_log.tag_errors_counted_once``,
       ``top_hazards.fifth_read_replayed_twice_keeps_its_place``,
       ``top_soak.random_mix_seed_2_write_after_fifth_read``,
       ``top_stash.core_read_merged_into_stash_miss``,
       ``top_stray.stray_responses_one_by_one``,
       ``top_waypower.dirty_lines_written_back_before_power_down``,
       ``top_wayfault.reset_clears_faults_and_reports_nothing``,
       ``top_waypower_cycles.way_enable_written_around_completion``,
       ``top_qdepth.raw_above_and_weighted_below_the_threshold``,
       ``top_log_clear.write_back_log_clear_meets_a_report``,
       ``top_reorder.stalled_b_accepts_70_writes``,
       ``top_spec_edges.slice_status_shows_a_load_from_the_cycle_after_its_effect``,
       ``top_wb_idle.full_line_write_hit_after_one_drained_entry`` and
       ``top_same_id.same_id_write_responses_in_order``
   * -
     - odd, mid, max
     - ``top_basic.smoke_every_port_and_slice`` and ``top_reset.reset_alone``
   * -
     - default
     - ``top_perf.idle_read_hit_latency``, the only build of ``top_perf``
   * - ``four-state-full`` (release)
     - min
     - the whole suite
   * -
     - odd, mid, max
     - every test of ``top_basic`` and ``top_reset``
   * -
     - default
     - every test of ``top_perf``

Each module's test in the subset is its shortest on the four-state simulator
in a run of the full set, among its directed tests where it has any.

.. list-table:: Four-state runs on ``f402c82`` (``JOBS=2``)
   :header-rows: 1

   * - Target
     - Runs
     - Result
     - Wall time
     - Processor time
   * - ``make four-state``
     - 28
     - 28 of 28 as expected
     - 2.1 minutes
     - 2.3 minutes
   * - ``make four-state-full``
     - 162
     - 162 of 162 as expected
     - 13.0 minutes
     - 15.5 minutes

The run checks what the two-state runs cannot. An unknown value that reaches
an outcome, a handshake or a response fails it, because the testbench refuses
an unknown bit in a handshake signal, in read data and in the commit record's
kind, outcome, source and line. The checkers compare payloads with ``===``,
so that a field that an entry's kind leaves unknown passes through a queue
unchanged. The victim checker checks only rows that hold known values, because
stage D offers its row to the victim unit in every cycle, also when it holds
no miss. Each unit's reset is a registered copy that changes at the clock
edge, and a simulator may evaluate ``disable iff`` on its new value, so every
checker stays silent until its unit has been out of reset for one edge. The
rules of the slave port and APB masters are judged two cycles late, because
the master sees ``rst_n`` two cycles before the unit does and may drop or
change a transfer in its own reset.

Register header
---------------

``dv/sw/test_regs_header.py`` reads ``sw/bw_llc_regs.h``, the register map and
field tables of the register guide and the ``REG_`` offsets of the RTL package,
which the top-level register tests use. Each register of the guide must have
the same offset in the header and in the package, and each numeric reset value
must match a ``_RESET`` macro of the header. ``BUILD``, ``WAY_MASK``,
``WAY_ENABLE``, ``WAY_STATE`` and ``WAY_POWER`` are skipped in the reset
check, because their reset depends on the build or on the power-good pins.
The reset of ``WAY_STATE`` is checked as the word "waking" instead, with the
four state codes against the header. Every field of the guide's tables must
match a mask or bit macro of the header, and
so must the fields that the register map gives in its descriptions, which the
test lists together with the words of the guide that place them. A change of
those words fails the test, so that the list is updated with the guide.

``make lint`` also compiles the header with ``cc -std=c99 -Wall -Wextra
-pedantic -Werror -fsyntax-only``, from a file that expands each of its macros
once, so that an error in a macro body fails as well as one in the header's
own lines.

Layout report
-------------

``dv/tests/test_layout_report.py`` runs ``syn/layout/report.py`` on sign-off
reports, DRC reports, constraints and settings that the test writes into a
temporary folder. A set of passing files must pass, also with the corners and
constraints of ``syn/layout/config.mk`` and with an applied false path that
the constraints give with its reason. Each failing case changes one thing and
must end with exit 1, the expected ``FAILED`` line and no traceback. The cases
cover every failure that the layout guide (Layout and netlist checks, section
"Sign-off checks") lists, among them a slack of ``0.000`` with the verdict
VIOLATED, a worst slack of ``-0.000``, a worst path that differs from the
corner's worst slack, a repeated line, a corner outside ``CORNERS``, a DRC
report in an unknown format, an ideal clock and a set of clock groups without
a reason. The test needs no simulator and runs with ``make test``.

Soak run
--------

``make soak`` runs the random top-level tests with many seeds and with longer
traffic than ``make test``. It is not part of CI. Each run is one test on one
build with one seed N, which seeds both the test's own stimulus
(``BW_TB_SEED``) and the simulator's random initial state, while CI uses seed
1 for both. Every run has the scoreboard and every bound checker on. A run
fails on a failed test, a crash of the simulator or of Python, a run that
takes longer than the wall-clock limit, and a missing results file, and the
target then exits 1. Runs are started seed by seed, so that a soak stopped
by ``SOAK_HOURS`` or by an interrupt has run every build and test of each
seed before the last one it reached. An interrupt lets the runs in progress
finish and still prints the summary.
``build/soak/summary.txt`` gives the runs, failures and transactions per build
and test, and ``build/soak/results.jsonl`` one line per run.

.. list-table:: Arguments of ``make soak``
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SOAK_SEEDS``
     - ``1-20``
     - a count (``50``), a range (``100-199``) or a list (``3,17,40``)
   * - ``SOAK_SCALE``
     - 4
     - factor on the transaction or round count of each random test
       (``BW_TB_SCALE``)
   * - ``SOAK_BUILDS``
     - every build
     - builds to run, each with every test of the list
   * - ``SOAK_TESTS``
     - every test of the soak list
     - tests of the list to run, as ``module.test`` separated by commas
   * - ``SOAK_TIMEOUT``
     - 1800
     - wall-clock seconds that one run may take
   * - ``SOAK_HOURS``
     - 0 (no limit)
     - hours after which no new run is started
   * - ``JOBS``
     - all cores
     - runs at a time

The tests below are run on every build, whatever the build's suite in
``make test`` holds. They are listed one ``module.test`` a line in
``dv/tests/cases/soak.txt``, and a line that names no test stops the run
before anything is built. The random mix, partition, maintenance, error and
stash tests confine their addresses to two or three sets per slice with more
lines than ways, so that lines are evicted and requests meet pending ways and
replays. The scaled counts of the table are those of ``make test`` and of
``SOAK_SCALE`` 1, except on the default build, where CI runs some of these
tests shorter (section "Suites per build"). The core
cost tests take their core models' choices from the seed, so each seed gives
other traffic, but their length is fixed by the period count and
``SOAK_SCALE`` does not change it.

.. list-table:: Tests of the soak run
   :header-rows: 1

   * - Test
     - Traffic
     - Scaled count
   * - top_basic.smoke_every_port_and_slice
     - one line per port and slice, from random initial state
     - none
   * - top_basic.random_mix_with_backpressure
     - random shapes, memory latency and stalls, R and B backpressure
     - 1,200 requests
   * - top_reset.reset_in_mid_traffic
     - reset with up to 160 requests in flight
     - 4 rounds
   * - top_order.same_id_over_slices_keeps_order
     - one ID per port over every slice, memory latency up to 160 cycles
     - 3 rounds
   * - top_bursts.supported_shapes_read_and_write
     - one random offset for each supported (length, size, burst) class
     - none
   * - top_bursts.unsupported_bursts_answer_slverr
     - 60 random unsupported shapes between same-ID supported requests
     - none
   * - top_partition.victims_stay_inside_masks
     - misses from every partition
     - 600 requests
   * - top_partition.masks_change_under_random_traffic
     - way masks and requester map rewritten under traffic, backpressure
     - 800 requests
   * - top_maint.operations_under_random_traffic
     - clean and clean-invalidate of the whole cache and of a partition
       under traffic, backpressure
     - 3 operations with 500 requests each
   * - top_errors.random_traffic_with_memory_errors
     - read and write-back errors at the memory ports, backpressure
     - 800 requests
   * - top_stray.stray_responses_under_traffic
     - R beats and Bs that no request waits for at every memory port,
       backpressure
     - 600 requests
   * - top_ecc.random_traffic_with_ram_errors
     - single and double errors in tag and data rows between rounds of
       traffic, read errors at the memory ports
     - 12 rounds
   * - top_ecc.error_log_read_under_traffic
     - error log registers read while the erroneous lines are read
     - 8 rounds
   * - top_ecc_log (both tests)
     - directed tag and data errors and their counters, memory timing
       from the seed
     - none
   * - top_hazards (three tests)
     - directed replay and write-back cases, random data
     - none
   * - top_stash.random_traffic_with_stashes
     - reads, partial and full writes and stashes at random costs, random
       ``POLICY_MODE`` and ``STASH_ENABLE`` writes, memory latency and
       backpressure
     - 800 requests
   * - top_cost.period_boundary_under_streaming_fills
     - core rates, stalls and requesters drawn from the seed over many
       period ends
     - none
   * - top_cost_cores (both tests)
     - six core models in three phases of two periods, periods of 256 and
       512 misses
     - none
   * - top_waypower.shrink_and_grow_under_random_traffic
     - ways powered down and up under traffic, random power-good delays,
       way masks and ``WAY_WAKE`` rewritten between transitions
     - 4 transitions
   * - top_thresh.random_traffic_over_every_partition
     - reads and writes from requesters spread over every partition in
       partition scope, core rates from the seed, random writes of the
       threshold settings, the requester map, ``THRESH_SELECT`` and
       ``THRESH_SCOPE``, R backpressure
     - 12 rounds
   * - top_qdepth.random_traffic_with_weights
     - random shapes from all 64 requesters, random core rates and stalls,
       memory backpressure, random ``QDEPTH_WEIGHT`` writes and in-flight
       field reads under traffic
     - 1,500 requests
   * - top_hazards.random_traffic_with_late_write_responses
     - write-heavy random traffic with Bs late, held and released in
       random order, idle gaps with read hits that must meet the idle
       latency
     - 24 rounds
   * - top_same_id.random_same_id_mix
     - one or two IDs per port, single-beat, 64-byte and unsupported
       bursts, hits and misses, memory latency, R and B backpressure
     - 480 requests

The last two tests joined the list last and have run only in the soak of
commit ``f0f5b98`` below, and in one on earlier RTL (commit ``d1ca4cc``, 42
runs, none failed).

Results
~~~~~~~

``make soak JOBS=2 SOAK_SEEDS=1-4 SOAK_SCALE=2
SOAK_BUILDS=min,odd,mid,max,default SOAK_TIMEOUT=2400`` ran every test of the
list, the random threshold test among them, on every build on commit
``ebdc1bc``, whose RTL is that of release 1.3 but for one removed comment. All
480 runs passed, with 628,787 transactions in 67.7 minutes. On the RTL with
cost weighted by queue depth (commit ``1275d07``, the RTL of ``6699ca5``), the
same settings with ``JOBS=6`` and ``SOAK_TESTS`` naming
``top_qdepth.random_traffic_with_weights``,
``top_basic.random_mix_with_backpressure`` and
``top_thresh.random_traffic_over_every_partition`` ran 60 runs, 146,400
transactions in 11.0 minutes, and all passed. On the current RTL (commit
``f0f5b98``), ``make soak JOBS=6 SOAK_SEEDS=1-2
SOAK_SCALE=2 SOAK_BUILDS=min,odd,default SOAK_TIMEOUT=2400`` with
``SOAK_TESTS`` naming ``top_basic.random_mix_with_backpressure``,
``top_order.same_id_over_slices_keeps_order``,
``top_bursts.supported_shapes_read_and_write``,
``top_errors.random_traffic_with_memory_errors``,
``top_same_id.random_same_id_mix``,
``top_hazards.random_traffic_with_late_write_responses`` and
``top_reset.reset_in_mid_traffic`` ran 42 runs, 71,494 transactions in 13.0
minutes, and all passed. The other tests of the list, and the mid and max
builds, have not run in a soak on this RTL. The runs below are older.

The mid and max builds had never run the maintenance, RAM error, error log,
hazard, unexpected response, stash, cost, core cost, burst and way power
tests of the list, nor max the partition tests, because the soak used to
follow the suites of ``make test``. On the RTL of commit ``abb9be2`` (the
same RTL, testbench and tests as release commit ``7f80297``), ``make soak
SOAK_SEEDS=1-4 SOAK_SCALE=4 SOAK_BUILDS=mid,max SOAK_TIMEOUT=1800 JOBS=2``
with ``SOAK_TESTS`` set to the 18 tests of the list outside ``top_basic``,
``top_order``, ``top_reset`` and ``top_errors`` ran those tests on both
builds. All 144 runs passed. The partition tests on mid had run before and
are counted with the rest.

.. list-table:: Soak run of the new build and test pairs at scale 4 on ``abb9be2`` (``make soak``)
   :header-rows: 1

   * - Build
     - Tests
     - Runs
     - Failed runs
     - Transactions
     - Simulation time (min, summed over runs)
   * - mid
     - 18
     - 72
     - 0
     - 148,813
     - 45.4
   * - max
     - 18
     - 72
     - 0
     - 152,530
     - 80.2
   * - all
     - 18
     - 144
     - 0
     - 301,343
     - 125.6

The run took 70.2 minutes of wall time, two runs at a time, on a machine
whose load average read between 20 and 58 while it ran, and that includes
compiling both builds. The longest run (``top_ecc.error_log_read_under_traffic``
on max, seed 4) took 235 seconds. No run crashed, timed out or left no
result, and every run logged a transaction count above zero. Only seeds 1 to
4 were run, not the 20 seeds of the default, and the other tests of the list
were not run again on mid and max.

On the RTL of commit ``ded7cbd``, which has way power-down and a data RAM
per way, ``make soak JOBS=3 SOAK_SEEDS=1-4 SOAK_SCALE=2
SOAK_BUILDS=min,odd,mid,max,default SOAK_TIMEOUT=2400`` ran seeds 1 to 4 of
every test in the list on every build whose suite holds it, the random
stash test, the two core cost tests and the random way power test among
them. All 264 runs passed. They ran three at a time on a shared machine,
whose load average read 15 and 19 on the two occasions it was looked at
during the run.

.. list-table:: Soak run at scale 2 on ``ded7cbd`` (``make soak``)
   :header-rows: 1

   * - Build
     - Tests
     - Runs
     - Failed runs
     - Transactions
     - Simulation time (min, summed over runs)
   * - min
     - 18
     - 72
     - 0
     - 106,736
     - 9.7
   * - odd
     - 18
     - 72
     - 0
     - 112,862
     - 12.6
   * - mid
     - 7
     - 28
     - 0
     - 30,941
     - 4.9
   * - max
     - 5
     - 20
     - 0
     - 20,304
     - 9.3
   * - default
     - 18
     - 72
     - 0
     - 116,143
     - 39.5
   * - all
     - 18
     - 264
     - 0
     - 386,986
     - 76.0

The run took 33.6 minutes of wall time, of which the five builds took 7.6
minutes to compile. The longest run (``top_waypower`` on the default build,
seed 4) took 113 seconds, far below the limit of 2,400 seconds. No run
crashed, timed out or left no result, and every run logged a transaction
count above zero. The twelve runs of
``top_waypower.shrink_and_grow_under_random_traffic`` made 96 random
``WAY_ENABLE`` writes (34 that only shrink, 14 that only grow and 48 that
do both), of which 7 left a partition without a stable way and were refused,
as the test predicted. The other 89 transitions completed under the
scoreboard. The mid and max builds ran only the tests of their suites, which
the list below gives.

On the RTL of commit ``6c0c6fa``, which has stash writes, the registered
reset and the dropping of unexpected memory responses, ``make soak
SOAK_SEEDS=1-4 SOAK_SCALE=2 SOAK_BUILDS=min,odd,default SOAK_HOURS=0.3
SOAK_TIMEOUT=600 JOBS=6`` ran 168 runs (seeds 1 to 4 of every test then in
the list on the three builds) with 175,934 transactions in 9.8 minutes, and none failed.
That run left out the mid and max builds, and the list did not yet hold the
random stash test, the two core cost tests or the random way power test.
The runs described below came before those tests were added.

The soak run below was run with ``make soak JOBS=3 SOAK_SEEDS=1-500
SOAK_SCALE=3 SOAK_HOURS=1.3 SOAK_TIMEOUT=1200`` on a shared machine whose
load stayed between 40 and 60, so it reached only the first seeds. A shorter
run of the same tests on the min, odd and mid builds (seeds 2001 and 2002)
ran beside it while the other builds compiled.

.. list-table:: Soak run at scale 3 (``make soak``)
   :header-rows: 1

   * - Build
     - Runs
     - Seeds
     - Failed runs
     - Transactions
     - Simulation time (min, summed over runs)
   * - min
     - 130
     - 1 to 10
     - 1
     - 183,806
     - 26.2
   * - odd
     - 123
     - 1 to 10
     - 0
     - 184,731
     - 30.4
   * - mid
     - 63
     - 1 to 9
     - 0
     - 101,586
     - 17.2
   * - max
     - 45
     - 1 to 9
     - 0
     - 65,495
     - 28.6
   * - default
     - 117
     - 1 to 9
     - 0
     - 186,401
     - 76.8
   * - all
     - 478
     - 1 to 10
     - 1
     - 722,019
     - 179.2

The run took 78.3 minutes of wall time, of which the five builds took about
18 minutes to compile. Seed 10 was reached on min and odd only. The longest
run took 109 seconds, so no run came near the limit of 1,200 seconds, and no
run crashed or left no result. The shorter run beside it took 9.0 minutes for
42 runs (seeds 2001 and 2002 on min, seed 2001 on odd and mid) with 68,132
transactions and no failure. The only failed run is the second fault below.

Two faults were found. Neither changes data or a response, and neither
hangs.

.. list-table:: Faults found by the soak run
   :header-rows: 1

   * - Case
     - Where
     - Expected
     - Seen
     - Now
   * - With a simulator seed other than 1, a bound checker fails at time 0
       or in the first cycle on 7 of 16 seeds of
       ``top_basic.smoke_every_port_and_slice`` on the min build
     - testbench
     - no checker judges state that no reset has touched
     - ``a_no_starving``, ``a_req_tag``, ``a_r_quiet_in_reset`` and
       ``a_reset_quiet`` fail at 0 or 1 ns, because the simulator starts
       ``clk`` and ``rst_n`` at random values and may take an edge at time
       0 before cocotb drives them
     - fixed in the testbench. The wrapper holds the block in reset until
       an edge has sampled ``rst_n`` low, and the two reset-quiet checks
       wait for a second edge. Then 40 seeds of
       ``smoke_every_port_and_slice`` passed on min. That the time-0 edge
       is not a real one rests on reasoning, because the outputs were low
       after the first edge that cocotb drives in every run of the soak
   * - Seed 2 of ``top_basic.random_mix_with_backpressure`` on the min
       build, scale 3. A read misses line 0x60001, three reads merge and a
       fifth replays. A fill of another line wakes the fifth read, its own
       fill commits in cycle 8552 and the read hits in 8554. A write of 19
       single bytes into the line, accepted in 8488, is first decided in
       8556
     - design
     - the write self-fills in 8556, because the read committed two cycles
       before and no other replay cause holds
     - the write replays in 8556 and self-fills in 8560, and the
       scoreboard stops with "replay without a cause". Without the other
       fill the directed test sees the read hit five cycles after its fill
       and a write decided two cycles after that hit self-fill, as the
       specification says
     - fixed in stage D: a line-order match lapses when its entry left
       while the op waited. ``top_soak.random_mix_seed_2_write_after_fifth_read``
       (min) and ``top_hazards.write_after_fifth_read_hits_behind_its_fill``
       (default, min, odd) pass and are no longer listed in
       ``dv/known_issues.txt``

Not covered
~~~~~~~~~~~

The soak run leaves these out:

* Tag and data RAM errors injected while traffic is in flight. The RAM error
  tests of the soak list inject between rounds while every slice is idle.
  The stuck tag bit, write-back log, state row and maintenance tag error
  tests of ``top_ecc`` and the bounds tests of ``top_maint`` are not in its
  list.
* Reset during a maintenance operation or with RAM errors pending. Only
  ``top_reset`` resets in mid-traffic.
* Memory errors together with maintenance or RAM errors in one test.
* Exclusive bursts, the test of every burst offset, the cost and threshold
  tests other than ``period_boundary_under_streaming_fills``, the register
  tests, the review cases, the directed tests of the way power, stash,
  maintenance and RAM error modules, and the cocotbext-axi masters.
* The four-state simulator, which runs only the fixed seeds of ``make
  four-state``.

The transaction counts of the summary come from the line that each test
logs at its end, so ``top_reset`` counts only its last round and the tests
that do not reach ``env.end()`` count none.

Undone design fixes
-------------------

``make undone-fixes`` undoes each design fix of
``dv/tests/cases/undone/undone_fixes.txt`` in a copy of the tree under
``build/undone_fixes/`` and runs the tests that target it on the builds that
its row names. The copies are deliberate test bugs, never a switch in the
design. A row undoes its fix by applying the RTL change of a commit in
reverse, or by a patch beside the table where no single commit holds the fix
or its commit no longer reverts cleanly. Rows that undo a fix the same way
share one copy, which takes every file from the tree again before each run
and keeps its simulation builds. ``UNDONE_IDS`` selects rows (for example
``UNDONE_IDS="U3 U7"``) and ``JOBS`` sets the number of runs at a time. A row
whose last field holds ``FOUR_STATE=1`` runs its test through ``make
four-state`` in the four-state simulator.

Each run is judged from the JUnit file that cocotb writes, the simulation log
and, in four states, the list of failed assertions that the run leaves beside
them. The exit status of the run must agree, but never decides alone.

.. list-table:: Outcomes of an undone-fix run
   :header-rows: 1

   * - Outcome
     - Taken when
   * - Caught
     - The first failed test failed in a simulation that ran, on an
       assertion that the simulator reports in its log or list, or on a
       check of the testbench raised after time zero (``ScoreboardError``,
       ``ModelError``, ``PowerError``, ``AssertionError``, ``TestbenchError``
       or the cycle watchdog's ``WatchdogError``). Where cocotb reports an
       exception group, its first member of these kinds counts, because the
       other members are most often tasks that the failure cancelled.
   * - Not caught
     - Every test passed and the run exited 0.
   * - Row error
     - Any other end: a build error, a missing JUnit file or one that does not
       hold exactly the row's test, a check raised at time zero (such as a
       commit record of the wrong width), any other exception (for example
       ``InjectionError``, an injection that the model cannot judge), a
       simulation that stopped with no failed assertion, a wall-clock
       time-out (3,600 s by default, after which the whole run is stopped),
       or an exit status that disagrees with the results.

The target fails when a run is not caught or ends in a row error, and its
summary lists the two apart. The output of every run is kept in
``build/undone_fixes/logs/``. The results of the rows are given with the
tests of the fixes, in the sections on maintenance and on way power-down,
and those of rows U12 and U13 below. The results of rows U1 to U41 come from
``make undone-fixes JOBS=2``, or from the script that it calls with
``--ids``, on the RTL and checkers of commit ``e739a5a``. Of these 81 runs, 62
were caught and 19 not, and none ended in a row error, so the target fails
on the rows that are not caught.

``replay_to_tail.diff`` (rows U12 and U13) undoes the fix of the design review
that a replayed op keeps its place in line order: an op that replays again
goes behind every waiting op of the replay queue.

.. list-table:: Results of ``make undone-fixes`` for the second replay
   :header-rows: 1

   * - Row
     - Test
     - min
     - odd
     - default
   * - U12
     - ``top_hazards.write_replayed_twice_keeps_its_place``
     - passes
     - passes
     - passes
   * - U13
     - ``top_hazards.fifth_read_replayed_twice_keeps_its_place``
     - fails, ``ScoreboardError`` in cycle 221, missing replay
     - fails, the same in cycle 361
     - fails, the same in cycle 2146

``write_replayed_twice_keeps_its_place`` passes because the younger write also
replays after each replay of the older one, so it goes behind it again and
the two still commit in order.

``drained_release_by_line.diff`` (rows U54 and U55) undoes the release of
drained write-back entries of the interface specification, section "Cache
behaviour". The patched unit marks entries by the line in stage C whether or
not an op holds it, and keeps the mark until that line changes, so an entry
of the last line in C stays busy while the slice is idle. U55 also leaves the
memory master checker ``bw_writeback_chk`` out of the copy. Both rows ran
with ``make undone-fixes UNDONE_IDS="U54 U55" JOBS=2`` on the RTL and
checkers of commit ``689141e``.

.. list-table:: Results of ``make undone-fixes`` for the drained write-back entry
   :header-rows: 1

   * - Row
     - Test
     - min
   * - U54
     - ``top_hazards.drained_write_back_entry_frees_while_idle``
     - fails in ``a_drained_free`` of ``bw_writeback_chk`` for entry 14 of
       slice 0, three cycles after the B of that entry
   * - U55
     - ``top_hazards.drained_write_back_entry_frees_while_idle``
     - fails, the read of line H gets no R beat and the cycle watchdog stops
       the test after 400 cycles without progress (``WatchdogError`` in
       cycle 1005)

Top-level maintenance tests
---------------------------

The maintenance model (``dv/model/model_maint.py``) decides every maintenance
op from the model's own state at its commit, as the interface specification's
tables say: the way of a line op, the lead way at or above the start way of a
set op and its partition group, the lowest dirty way of a clean-invalidate,
the write-back with its data and poisoned words, the occupancy change and the
replay causes (live miss entry, line order, pending way in the set). A set op
that waits fences its set, and the model replays later reads, writes and line
ops of that set for line order until it commits. The scoreboard compares
``src``, ``line``, ``evict`` and ``way`` of every record, predicts whether the
engine must send another op for the same set and with which start way (0 for
the first op of a set, one above the lead way of the op before for the next),
and checks that each slice receives its lines or sets in ascending order, that
every line or set in scope commits with outcome maintenance and that nothing
else does. Write-backs made by maintenance are then checked on the memory port
like dirty victims. The specification gives the ascending order for sending,
and the scoreboard checks it at the commit point on the first record of each
line or set. That check assumes that a slice decides its ops in the order they
enter stage A, which no document states.

Done is checked when the testbench sees ``irq`` rise with only
``IRQ_ENABLE`` bit 2 set, or a ``MAINT_STATUS`` read with ``BUSY`` clear.
Every op must have committed before that cycle, and every write-back entry
evicted up to the last op's commit must have had its B on the memory port
before it. Because ``irq`` may follow ``IRQ_STATUS`` by one register, done
in the cycle of such a B is not told apart from done one cycle later.
``MAINT_STATUS`` reads are predicted while ``BUSY`` is sure to be set and
after done was seen, and are not compared in between. A start whose
acceptance cannot be predicted takes the PSLVERR seen. Maintenance register
accesses go through ``Maint.access`` in ``top_maint``, which calls the
scoreboard in the cycle after the access phase, before any op of the
operation can commit.

.. list-table::
   :header-rows: 1

   * - Test (``top_maint``)
     - Builds
     - What it drives
     - What it checks
   * - every_operation_in_every_scope
     - default, min, odd
     - clean, invalidate and clean-invalidate over a range of at most
       ``NUM_SETS * NUM_WAYS`` lines (line ops), a larger range (set walk),
       a partition and the whole cache, on dirty and clean lines in and out
       of scope, with several lines of two partitions in one set; a
       whole-cache clean-invalidate between cases
     - memory holds every dirty line in scope at done, memory matches the
       model after the write-backs, a following read hits out of scope and
       after clean and misses otherwise (commit record), occupancy,
       ``MAINT_STATUS``, ``IRQ_STATUS`` bit 2 and ``irq``
   * - operations_under_random_traffic
     - default, min, odd
     - whole-cache clean-invalidate, partition clean and clean-invalidate
       again, each started and run under random reads and writes on all
       four ports, random memory latency, AR, AW and W backpressure on
       memory, random R and B ready
     - every read value (flat memory and scoreboard), memory against the
       model at the end
   * - operations_under_random_traffic_seed_5
     - default, min, odd
     - the same with the testbench seed 5 instead of 1
     - as above. On the min build it found a miss that stage O held in D
       and that then took its line from a write-back entry two cycles after
       the entry's B.
   * - partition_while_its_mask_shrinks
     - default, min, odd
     - every way of three sets per slice filled by one partition, its mask
       shrunk to two ways and then one around the start of its
       clean-invalidate, writes of the partition missing into those sets
       during the walk
     - no line of the partition that was resident before the start hits
       afterwards
   * - read_of_line_in_write_back_buffer
     - default, min, odd
     - clean-invalidate of one dirty line per slice while memory refuses
       writes for 500 cycles, a read of the line right after its op
     - the read takes the line from the write-back buffer, done comes after
       the stall
   * - read_of_line_a_clean_left_in_write_back_buffer
     - default, min, odd
     - per slice, a clean of one dirty line while memory refuses writes for
       600 cycles, a read right after its op, then a miss through the line's
       way (one-way mask) that evicts the now clean line, and a second read
     - the first read hits, the second takes the line from the write-back
       buffer, done comes after the stall
   * - partial_write_meets_clean_invalidate
     - default, min, odd
     - a 4-byte write to a dirty line sent 0 to 11 cycles after the start of
       a clean-invalidate of that line
     - the op replays behind the self-fill at least once over the sweep, and
       no written byte is lost (read back, memory against the model)
   * - set_walk_waits_for_pending_ways
     - default, min, odd
     - a whole-cache clean-invalidate while each slice has a 600-cycle miss
       in one set beside a dirty line and a self-fill in another set
     - the set op of the missing set replays in every slice, both dirty
       lines reach memory, the lines filled during the walk are dropped
   * - clean_writes_back_poisoned_words
     - default, min, odd
     - per slice, a line whose first memory beat failed, made dirty by a
       one-byte write to the good half, then cleaned as a one-line range
     - the write-back drives WSTRB low for the four poisoned words, the line
       stays valid (a read hits and answers SLVERR), memory keeps its own
       words
   * - done_waits_for_b_of_evicted_line
     - default, min, odd
     - a dirty line in the last set evicted by a miss (one-way mask) while a
       whole-cache clean runs, every B of slice 0 held back until well after
       the last op
     - done comes after that B, and the B comes after the last op
   * - start_refused_while_busy_and_during_initialization
     - default, min, odd
     - a second start while busy, a bounds write while busy, a reset in the
       middle of a walk, a start and a read in the first cycle after reset,
       a start and a write right after initialization
     - PSLVERR and unchanged ``MAINT_CMD`` while busy, PSLVERR before
       initialization, no acceptance before initialization, zero
       ``MAINT_STATUS``, ``MAINT_CMD`` and ``IRQ_STATUS`` after reset, the
       first start after initialization runs to done
   * - clean_of_all_under_a_hot_writer
     - default, min, odd
     - a clean of all while an aligned 8-byte write hits the lower of two
       dirty lines of one set every 1 to 3 cycles, from two ports
     - done within the walk budget, the other dirty line in memory at done,
       the set entered at most ``NUM_WAYS`` times
   * - clean_of_all_beside_a_stream_of_misses
     - default, min, odd
     - a clean of all beside a dirty line while reads of new lines of the
       same set miss with 300-cycle memory latency, about one new miss per
       way and round trip
     - done within the walk budget plus four round trips, the dirty line in
       memory at done, the set op replayed at least once. Before maintenance
       ops kept a replay slot, the walk of the streamed slice stalled here
       while the reads waited for ways.
   * - start_uses_the_bounds_it_checked
     - default, min, odd
     - a ``MAINT_ADDR_LO`` write followed back to back by a ``MAINT_CMD``
       write of a range clean, for a valid range made smaller, a valid range
       made empty and an empty range made valid
     - PSLVERR as the new start line decides, and exactly the lines between
       the new start line and the end line reach memory
   * - bounds_written_around_the_start
     - default, min, odd
     - a ``MAINT_ADDR_LO`` write 2 to 5 cycles before a range clean's
       ``MAINT_CMD`` write (a valid range made empty, an empty range made
       valid) and 2 to 5 cycles after it (a valid range)
     - PSLVERR as the written start line decides, and exactly the lines of
       accepted ranges reach memory
   * - done_after_a_failed_write_back
     - default, min, odd
     - a range clean of one dirty line whose write-back memory answers with
       SLVERR
     - done after that B, ``ERR_STATUS`` write-back bits and address,
       ``IRQ_STATUS`` bit 0 and ``irq`` once the bit is enabled
   * - bounds_written_while_busy
     - default, min, odd
     - the four bound registers written in the four transfers right after
       a range clean's ``MAINT_CMD`` write, the range narrowed or moved up,
       for a line walk and for a set walk
     - exactly the dirty lines of the range that the start checked reach
       memory
   * - bounds_written_just_before_the_start
     - default, min, odd
     - each bound register alone written in the transfer just before a
       range clean's ``MAINT_CMD`` write: the end line lowered and raised,
       the start line raised and lowered, and the end and start line moved
       by the high registers into the next 4 GiB, which makes a set walk
     - exactly the dirty lines of the range that the check saw reach memory

The cycle budgets are the testbench's cycle watchdogs: no progress for the
test's stated number of cycles while a request or a maintenance operation is
outstanding, and done within ``8 * NUM_SETS + 64 * NUM_WAYS + 4000`` cycles
of the wait (plus the length of a deliberate memory stall). The
specification sets no duration for an operation, so no tighter bound is
checked.

Three fixes of the review of maintenance were undone in copies of the tree by
``make undone-fixes`` (rows U1 to U6 and U8 to U11), and the tests that
target them were run there on the min and odd builds. The bounds fix is
undone by applying its change in reverse. The start way, the fence and the
kept replay slots no longer revert cleanly, so ``set_walk_unbounded.diff``
undoes all three in the current RTL: a set walk acts on every way of its set
and reports no next start way, a waiting set walk fences no op of its set in
the replay queue or in the recheck of stage D, and maintenance ops may take
every replay-queue slot. Its failures cannot be given to one fix alone. A run
with ``BW_TB_SCOREBOARD_CONTINUE=1`` lets the scoreboard note its errors and
go on, so that the done budget or a checker decides.

.. list-table:: Results of ``make undone-fixes`` for maintenance
   :header-rows: 1

   * - Rows
     - Fix undone
     - Test
     - min
     - odd
   * - U1
     - The engine takes the bounds that the refusal check read
     - ``start_uses_the_bounds_it_checked``
     - passes
     - passes
   * - U2
     - The engine takes the bounds that the refusal check read
     - ``bounds_written_around_the_start``
     - passes
     - passes
   * - U8
     - The engine takes the bounds that the refusal check read
     - ``bounds_written_while_busy``
     - passes
     - passes
   * - U9
     - The engine takes the bounds that the refusal check read
     - ``bounds_written_just_before_the_start``
     - passes
     - passes
   * - U3
     - Start way, fence and replay slots
     - ``clean_of_all_under_a_hot_writer``
     - fails, ``ScoreboardError`` in cycle 212, set op with the wrong start
       way
     - fails, the same in cycle 352
   * - U4
     - Start way, fence and replay slots
     - ``clean_of_all_beside_a_stream_of_misses``
     - fails, ``a_maint_keep`` of ``bw_tag_pipe_chk``
     - fails, the same
   * - U5
     - Start way, fence and replay slots, scoreboard going on
     - ``clean_of_all_under_a_hot_writer``
     - fails, ``WatchdogError``, maintenance not done 4,640 cycles after
       its start in cycle 186
     - fails, the same, 5,280 cycles after cycle 326
   * - U6
     - Start way, fence and replay slots, scoreboard going on
     - ``clean_of_all_beside_a_stream_of_misses``
     - fails, ``a_maint_keep`` of ``bw_tag_pipe_chk``
     - fails, the same

``a_maint_keep`` states the replay-slot rule itself (a maintenance op is
taken only while maintenance ops hold fewer than four slots), so rows U4 and
U6 show the checker and not what the miss stream sees at the ports. The same
copy was also built as the default build (rows U10 and U11), where
``clean_of_all_under_a_hot_writer`` fails with a ``ScoreboardError`` in cycle
2137, a set op with the wrong start way, and
``clean_of_all_beside_a_stream_of_misses`` on ``a_maint_keep``, so the default
build's copy cannot tell the three fixes apart either.

No top-level test is known to catch the bounds fault. All four bounds
tests pass with the fix undone, although between them they write every
bound register in the transfer just before the start and in the four
transfers after it. The check reads the bounds in the setup phase of the
``MAINT_CMD`` write, and a bound write shows in the register from the cycle
after its own access phase. For a bound write to land between the check and
the start, its access phase would have to fall in the setup or access phase
of the ``MAINT_CMD`` write, which one APB master cannot do. The fault may
therefore not be visible at the ports at all. Catching it needs a checker
inside the register block or a proof.

The queue of tag corrections in stage D is undone by
``tag_fix_one_at_a_time.diff`` (row U7). While any correction waits, an op
that finds a correctable tag error then neither reports nor queues it and
waits for that correction to be written, as it did with the single
correction register before the queue. On the odd build
``top_ecc.random_traffic_with_ram_errors`` fails there with a
``ScoreboardError`` in cycle 3174, a replay without a cause. The slice test
``tag_errors_in_four_sets_at_once`` was also run by hand in that copy
(``test_tag_pipe.py`` with ``-k tag_errors_in_four_sets_at_once``) and fails
with two and three replays of the ops behind the first correction.

The fix of the threshold review (design review, section "Review of
per-partition threshold controllers") is undone by a patch that makes the
cost unit keep the limits, the policy mode and the scope of the cycle in
which stage A picks a fill, and classify and cost the fill with them at its
commit. Two more patches keep only the mode or only the scope, because the
test stops at its first failure and the limits cases come first. Rows U44,
U47 and U48 also leave the cost unit checker ``bw_cost_chk`` out of the copy,
to show what the tests themselves see at the ports. U44 runs
``config_write_while_fill_waits``, and U47 and U48 run
``controller_state_after_the_waiting_fill``, which reads the state that the
mode and the scope part change. The other rows run
``config_write_while_fill_waits``. Row U43 runs
``random_traffic_over_every_partition`` on the first patch, which passes on
min and odd with ``bw_cost_chk`` in place, so its random register writes
never met a waiting fill in a way that changed its class or cost. The
results below come from ``make undone-fixes UNDONE_IDS="U42 U43 U44 U45 U46
U47 U48 U49 U50" JOBS=2`` on commit ``ff31e36``, where only a failed check
in a simulation that ran counts as a catch. Every row
but U43 was caught that way.

.. list-table:: Undone threshold fix, ``top_thresh``
   :header-rows: 1

   * - Row
     - min
     - odd
   * - U42, limits, mode and scope taken at the pick
     - fails at the limits write aimed at offset -2, ``a_class_against_live``
       of ``bw_cost_chk``
     - fails at the limits write aimed at offset -2, ``a_class_against_live``
       of ``bw_cost_chk``
   * - U44, as U42 without ``bw_cost_chk``
     - fails at the limits write aimed at offset -2, ``HCF_LO`` of partition
       0 read as 0x4c where the model counts 0x4d
     - fails at the limits write aimed at offset -2, ``HCF_LO`` of partition
       3 read as 2 where the model counts 3
   * - U45, mode alone
     - fails in the first mode case, ``a_slice_scope_readback`` of
       ``bw_cost_chk``
     - fails in the first mode case, ``a_slice_scope_readback`` of
       ``bw_cost_chk``, in slice 2
   * - U46, scope alone
     - not run, one partition
     - fails at the scope write aimed at offset -2, ``a_fill_controller`` of
       ``bw_cost_chk``
   * - U47, as U45 without ``bw_cost_chk``,
       ``controller_state_after_the_waiting_fill``
     - fails after the mode write aimed at offset -2, commit mismatch on
       the way of the next miss into the fill's set
     - fails after the mode write aimed at offset -2, commit mismatch on
       the way of the next miss into the fill's set
   * - U48, as U46 without ``bw_cost_chk``,
       ``controller_state_after_the_waiting_fill``
     - not run, one partition
     - fails after the scope write aimed at offset -2, ``SLICE_STATUS[0]``
       read through ``THRESH_SELECT`` 0 as 0x20034 (threshold 52, CS off)
       where the model gives 0x3003c, because controller 0 ended the
       period that the fill's controller should have ended

The limits write aimed at offset -3 passes on every build, because it takes
effect in the cycle in which stage A picks the fill, which the patches also
sample. ``a_slice_scope_readback`` compares the CS state of the fill path with
the readback in every cycle of slice scope, so with the mode patch it also
fires in a slice with no fill waiting, and U45 shows the checker rather than
the aimed window. The mode fault changes only the cost that the fill
writes. When row U47 ran ``config_write_while_fill_waits``, that cost
decided no later victim on odd, and the test passed there.
``controller_state_after_the_waiting_fill`` therefore trains the fill's
history counter to 3 and gives the other ways of its set costs 2 and 3, so
that cost 1 and cost 3 evict different ways at the next miss. The scope
fault changes only which controller counts the fill, so that test follows
the fill with ``PERIOD - 1`` misses of its partition and of partition 0 and
reads both controllers. With the checker left out, both parts now fail at
the ports on odd, and the mode part also on min.

.. list-table:: Model tests of maintenance (``dv/model/test_model_maint.py``)
   :header-rows: 1

   * - test
     - checks
   * - ``test_set_op_groups_by_partition_and_writes_back_the_lowest_dirty_way``
     - A clean-invalidate set op drops the clean ways of the lead way's
       partition and writes back its lowest dirty way, repeats for the rest,
       and empties the partitions' occupancy
   * - ``test_clean_acts_on_the_lead_way_only_and_keeps_it_valid``
     - A clean set op cleans only the lead way, so a record that cleans it
       twice is caught
   * - ``test_invalidate_drops_dirty_data_without_a_write_back``
     - Invalidate drops the group and writes nothing
   * - ``test_line_op_replays_on_a_live_miss_and_holds_line_order``
     - A line op of a line with a live miss replays, a second start while
       busy is refused, and a missing replay is caught
   * - ``test_done_before_the_b_of_an_evicted_line_is_caught``
     - ``MAINT_STATUS`` reads busy while a write-back waits for its B, and a
       done before that B is caught
   * - ``test_waiting_set_op_fences_its_set``
     - A read of a resident line in a set whose set op waits behind a miss
       must replay
   * - ``test_start_is_refused_before_initialization_and_for_bad_commands``
     - Refused starts: during initialization, ``OP`` 0, ``SCOPE`` 3, a
       partition beyond ``NUM_PARTS`` and an end line below the start line
   * - ``test_re_entry_starts_above_the_lead_way_and_skips_ways_dirtied_below``
     - A re-entry carries the start way one above the lead way before it and
       leaves a way below it that was dirtied again
   * - ``test_re_entry_with_the_wrong_start_way_is_caught``
     - A re-entry that repeats start way 0 is caught
   * - ``test_waiting_set_op_fences_reads_of_its_set``
     - A read of a set whose set op waits replays for line order
   * - ``test_fence_does_not_reach_other_sets``
     - A read of another set is not held by the fence
   * - ``test_write_back_of_a_line_with_a_bad_word_counts_it_and_poisons_it``
     - A clean-invalidate write-back reads the line, counts its corrected
       and uncorrectable words and sends the uncorrectable word poisoned
   * - ``test_set_op_handles_a_tag_error_of_its_set_before_it_acts``
     - A set op replays once for each bad tag of its set, drops a dirty way
       with a two-bit error without writing it back, corrects a one-bit
       error, and a further replay without a tag error is caught

.. list-table:: Model tests of way power-down (``dv/model/test_model_power.py``)
   :header-rows: 1

   * - test
     - checks
   * - ``test_reset_wakes_every_way_and_sets_init_bit_one_after_w``
     - Every way waking from cycle 1 and on from cycle 66 with power-good
       high through the reset, ``INIT_STATUS`` bit 1 from W + 1, and the reset
       values of the way power registers
   * - ``test_late_power_good_at_reset_delays_the_first_accept``
     - A way whose power-good is late at reset moves W, and an accept before
       W + 2 is caught
   * - ``test_leaving_way_timeline_follows_the_drain_and_power_good``
     - A leaving way drains from t + 1, leaves eligibility for ops that
       commit from t + 2, leaves the lookup at X + 1, is off the cycle after
       power-good is seen low, and the transition's busy, done, interrupt,
       ``WAY_STATE`` and ``WAY_POWER`` follow
   * - ``test_request_that_falls_before_the_drain_is_done_is_an_error``
     - A request that falls in X + 1 instead of X + 2 is caught
   * - ``test_drain_waits_for_the_b_of_every_write_back_after_its_last_op``
     - The drain writes back the dirty leaving way and drops the clean one,
       keeps a dirty way that stays, is done the cycle after the B of its
       write-back, and a memory that lost the line is caught
   * - ``test_drain_set_op_waits_for_a_pending_leaving_way``
     - A drain op of a set with a pending leaving way must replay
   * - ``test_transition_without_leaving_way_runs_no_drain``
     - A write that sets and clears no way starts no drain and completes in
       cycle t + 1
   * - ``test_refusals_use_the_register_values_of_the_setup_phase``
     - A partition that would keep no way, a value without a way of the
       build, and in the transfers right after an accepted write a way mask
       without a stable way, a maintenance start and another ``WAY_ENABLE``
       write are refused
   * - ``test_way_enable_is_refused_during_maintenance_and_initialization``
     - Refusals during the reset walk and while a maintenance operation runs
   * - ``test_write_that_cannot_be_predicted_follows_the_pslverr_seen``
     - A write that the model cannot decide follows the PSLVERR seen, and
       without it the scoreboard reports it
   * - ``test_a_miss_committing_in_t_plus_one_may_still_take_a_leaving_way``
     - A miss that commits in t + 1 still takes the leaving way at the LFSR
       start, and one in t + 2 does not
   * - ``test_ageing_takes_the_smallest_cost_of_the_eligible_ways_only``
     - The decrement and the victim search ignore a leaving way with a lower
       cost
   * - ``test_joining_way_is_eligible_from_p_plus_two_plus_wake``
     - A joining way is on from P + 1 + WAKE with the ``WAY_WAKE`` value of
       cycle P, a later ``WAY_WAKE`` write leaves it alone, and the first miss
       that takes it commits in P + 2 + WAKE
   * - ``test_zero_wake_and_a_write_that_sets_and_clears_at_once``
     - A wake of zero, and both halves of one write running in parallel
   * - ``test_done_and_irq_bit_five_clear_by_write_and_stay_set_when_they_meet``
     - ``DONE`` and ``IRQ_STATUS`` bit 5 cleared by writes, kept when a clear
       meets the completion, and the ``irq`` pin followed
   * - ``test_irq_pin_that_rises_early_is_an_error``
     - An ``irq`` that rises before Q + 1 is caught
   * - ``test_an_accepted_way_enable_write_clears_done``
     - An accepted write clears ``DONE``
   * - ``test_reset_in_mid_transition_waits_for_power_good_again``
     - A reset abandons the transition, and a way whose supply was off wakes
       once power-good is seen again
   * - ``test_way_enable_after_maintenance_uses_the_done_cycle_of_the_model``
     - A ``WAY_ENABLE`` write is refused up to the setup phase before the
       maintenance done cycle, left to the PSLVERR seen in that cycle, and
       accepted after it
   * - ``test_ram_error_in_a_way_that_is_not_on_is_refused``
     - An error injected into a way that is not on is refused, because its
       outcome is not specified

``dv/tests/test_power_switches.py`` runs the supply switches against a stand-in
for the design: a zero delay, the delay ranges, a cancelled fall, late delays
and settings per way, power-good kept through a reset, W from a held
power-good, and a hold refused while the supply is off.

Stash writes
------------

The module ``top_stash`` runs on the default, min and odd builds. Its
requests come from core 3 and from I/O requester 6, issued counts are frozen,
so that every core read miss is high cost and leaves cost 2, and memory
answers reads after 40 cycles unless a test says otherwise. The scoreboard
decides each stash from ``AWUSER`` and the ``STASH_ENABLE`` value that the
model holds for the cycle of the AW handshake, and it compares the ``stash``
field of every write, fill, read and maintenance record with that decision.
The flag of the record is never an input to the model, so an ingress that
ignores ``AWUSER[5]`` or the enable fails the tests that send such a write.

A fill's cost is not visible at the ports, so the tests read it back through
the victim choice. Each case fills one set of one slice with background lines
and one probe line. When the probe's cost is below every background cost, the
next read miss into the set must take the probe's way. When it is above, the
probe must outlive ``NUM_WAYS - 1`` read misses into the set and then hit.
These checks follow from the replacement rule alone, and the test makes them
itself, on top of the scoreboard's check of every victim.

.. list-table::
   :header-rows: 1

   * - Test (``top_stash``)
     - What it drives
     - What it checks
   * - full_line_stash_miss_at_every_cost
     - a full-line stash at each cost 0 to 3 into a set of background stashes
       one cost higher (cost 2 for the probe at 3)
     - source full-line, record flag, the probe is the next victim at cost 0
       to 2 and outlives the background at cost 3
   * - partial_stash_miss_from_memory
     - the same with a write of three bytes inside one word
     - source memory, victim order as above
   * - partial_stash_miss_from_write_back_buffer
     - a set of dirty core lines, a read miss that evicts one while memory
       takes no writes, then a partial stash of the evicted line at cost 3
       and at cost 0
     - source write-back buffer, record flag, the line stashed at 3 outlives
       the ``NUM_WAYS - 2`` other core lines
   * - core_read_merged_into_stash_miss
     - a partial stash at cost 0 and at cost 3 with a 300-cycle fetch, and a
       core read of the line that merges into its miss entry
     - merge with flag 0, the read's data, victim order as for the stash cost
       alone
   * - stash_hit_on_core_line
     - a core read miss (cost 2), then a stash at cost 0 that hits it with
       whole words, and in another set one that self-fills
     - outcome hit or self-fill with flag 1, the core line outlives the
       background core writes at cost 1
   * - stash_merged_into_core_read_miss
     - a core read miss with a 300-cycle fetch, then a partial and in
       another set a full-line stash at cost 0 that merge into it
     - merge with flag 1, the fill keeps the learned cost 2, so the line
       outlives the background at cost 1
   * - stash_while_cs_forced_off, stash_while_cs_forced_on
     - ``POLICY_MODE`` forced, stashes at cost 0, 2 and 3 over background
       core writes at cost 1
     - the probe at cost 0 is the next victim, the probes at 2 and 3 outlive
       the background
   * - stash_bit_from_core_is_ignored
     - a full-line and a partial write from a core with ``AWUSER[6]`` set and
       cost 3 over background stashes at cost 2
     - flag 0, the write is the next victim (cost 1), ``STASH[0]`` counts only
       the background stashes
   * - stashing_disabled
     - ``STASH_ENABLE`` read after reset, written 0 (with the other bits set)
       and 1 again, with a stash at cost 3 over background stashes at cost 2
       in each state
     - reset value 1, read back, flag 0 and next victim while disabled, flag 1
       and survival after enabling, ``STASH[0]`` counts only the enabled
       stashes
   * - enable_written_under_traffic
     - 32-byte write hits on resident lines, one AW per cycle on every port,
       80% of them I/O stashes, while ``STASH_ENABLE`` is toggled 24 times
     - the flag of every record against the enable that the AW handshake saw
       (scoreboard), both flag values seen, and at least one toggle with a
       stash handshake in the cycle it took effect and in the cycle before
   * - stash_counters_of_every_partition
     - I/O requester ``p`` mapped to partition ``p``, which allocates
       ``p % 3 + 2`` lines by stash over every slice, with a stash that hits
       or merges beside each
     - ``STASH_LO`` and ``STASH_HI`` of all 16 partitions before and after,
       absent partitions read zero, writes answer PSLVERR, the header names
       both offsets
   * - random_traffic_with_stashes
     - 800 reads, partial and full writes and stashes at random costs, some
       with the stash bit from a core and some as unsupported bursts that
       leave their line, into three sets per slice with more
       lines than ways, random memory latency and backpressure, random
       ``POLICY_MODE`` and ``STASH_ENABLE`` writes under traffic
     - every outcome, victim and read value against the model, SLVERR for
       the unsupported bursts, stash records of full-line and memory misses
       and fills seen

Not covered
~~~~~~~~~~~

* A probe whose cost equals its background's has no check of its own,
  because the victim then depends on the LFSR. The scoreboard still checks
  it.
* The enable is toggled at random points of the traffic, and nothing aims an
  AW handshake at the cycle in which a write takes effect or the cycle
  before. The test logs how many toggles met a stash handshake in both
  cycles and fails when none did.
* The stash counters are read far below 2^32, so their high half, its
  latch and the wrap are not exercised.
* The specification gives the ``stash`` field as the write's flag whatever
  its outcome, and as zero for self-fills. The model reads the second rule
  as the fill record of a self-fill, so the write record of a stash that
  self-fills carries 1 and its fill record 0. The RTL agrees, but the text
  allows the other reading.
* The max and mid builds do not run ``top_stash``. The synthetic stream of
  the scoreboard tests turns 30% of its writes into stash requests (a core's
  among them) and writes ``STASH_ENABLE`` under traffic, but its outcomes
  come from the same model, so it checks the scoreboard's bookkeeping and
  not the stash rules.

Threshold controllers
---------------------

The module ``top_thresh`` tests the threshold controller of each partition.
It runs on the default, odd, mid and min builds, which have 16, four, seven
and one partition. Each test maps ``AxUSER`` value ``u`` to partition
``(u mod 32) mod NUM_PARTS``, so core ``p`` is the first requester of
partition ``p``, and writes ``THRESH_SCOPE`` 1 unless it says otherwise. The
period is 16 counted misses and the band 1 to 4, except where a test gives
others. Issued counts are frozen, so that every core read miss is high cost,
and a test that needs low-cost misses runs a core at 20 instructions per
cycle. Memory answers reads after 100 cycles.

The reference model keeps a controller per partition in every slice and
takes the partition of a miss entry from the ``PART_MAP`` value that it holds
for the cycle of the allocating request's handshake. The scoreboard compares
every commit record, read value and memory write with the model, and every
``SLICE_STATUS`` read with the threshold and CS state of the selected
controller in the cycle before the setup phase. A test's own checks come on
top of these.

Aimed register writes
~~~~~~~~~~~~~~~~~~~~~

Several cases need a register write to take effect in a given cycle relative
to the commit of a fill. Such a test first measures, on an idle slice, the
cycles from a miss's memory AR handshake to the commit record of its fill.
For each aimed miss it then takes the AR handshake from the memory port,
predicts the fill's commit cycle ``c``, and starts the APB transfer so that
its access phase falls in ``c + k - 2`` and the write takes effect in
``c + k``. After the fill, the commit record gives the offset that was
achieved. A case that misses its offset is tried again up to six times, and
the test fails when it is never reached, so a passing test has hit every
offset that it lists.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test (``top_thresh``)
     - What it drives
     - What it checks
   * - stalling_and_covering_partitions_diverge
     - period 256, band 8 to 16, tolerance 64, 40-cycle memory, three
       stalling core models (rate 1, window 0) in partition 1 and three
       covering ones (rate 8, no window, depth 8) in partition 2, all into
       slice 0, until each controller has ended two periods
     - each ``SLICE_STATUS`` read through ``THRESH_SELECT`` after a period
       end, the stalling partition below 128 and the covering one above it,
       CS on for the stalling and off for the covering partition after the
       first period, no other controller counted
   * - scope_write_lands_on_a_period_end
     - ``THRESH_INIT`` 200, writes of random shapes to every slice from
       every partition in the background, and a ``THRESH_SCOPE`` write of 1
       aimed at offsets 0 to 3 from the fill that ends a period of
       partition 1. Then a restart with no fill near it, a period in slice
       scope and a return to partition scope.
     - every offset reached, the readback of every controller after each
       restart
   * - thresh_init_in_partition_scope
     - a period that steps partition 1 down and one that steps partition 2
       up, then ``THRESH_INIT`` 300, then ``THRESH_INIT`` writes aimed at
       offsets 0 to 3 from a period end of partition 1
     - every controller reads 300, every offset reached, the step taken from
       the loaded value at offset 0 and replaced at offsets 1 and 2
   * - period_ends_of_two_controllers_in_adjacent_cycles
     - interleaved memory beats, partitions 1 and 2 one miss short of a
       period end, then both last misses at once, repeated until their
       ends commit in adjacent cycles
     - adjacent ends reached, both controllers read back
   * - period_boundary_while_another_controller_trains
     - band 6 to 10, interleaved memory beats, bursts of 49 to 63 misses
       from partitions 0, 1 and 2, three in ten from a fast core
     - at least one period end with a high-cost fill of its own controller
       in the two cycles after it and a fill of another controller beside it
   * - issued_count_wraps_in_partition_scope
     - 400-cycle memory, 16 misses of the last partition whose snapshot is
       0xFFF0 and whose fill sees 0x0010
     - that controller steps to 120, controller 0 stays at 128
   * - requester_moved_while_miss_in_flight
     - 300-cycle memory, the last miss of a period of partition 1, and a
       ``PART_MAP`` write that moves its requester to partition 2 while the
       miss is in flight
     - the period of partition 1 ends, later misses count toward partition 2
   * - forced_modes_in_partition_scope
     - one period with a steady average in partition 1 and one with a jump
       in partition 2, then each forced mode with misses of both
     - CS on and off in automatic mode, both forced values read back for
       both partitions, the automatic states again after the return
   * - config_write_while_fill_waits
     - slice scope, ``THRESH_INIT`` 60 and two periods that take controller
       0 to 44, then a miss of the last partition with an issued delta of
       exactly 50, and a write of the lower limit to 100, of forced-off mode
       or of ``THRESH_SCOPE`` 1, aimed at offsets -3 to 1 from its fill, and
       at -2 while the slave R channel of its port is held low with 48 reads
       queued behind it. Afterwards ``NUM_WAYS + 2`` misses into the fill's
       set.
     - every offset reached, ``HCF`` of the partition against the model,
       and the victims of the set, which depend on the cost that the fill
       wrote
   * - controller_state_after_the_waiting_fill
     - slice scope, ``THRESH_INIT`` 60, and a miss of the last partition
       with an issued delta of exactly 50, met by a write of forced-off mode
       or of ``THRESH_SCOPE`` 1 aimed at offsets -2, -1 and 0 from its
       fill. For the mode, the fill's set holds one line at cost 2 and the
       rest at cost 3, and a line of the same history index trains the
       fill's counter to 3 first. For the scope, ``PERIOD - 1`` misses of
       the fill's partition and then of partition 0 follow the fill.
     - every offset reached. Mode: the fill's cost 1 in the model, the next
       miss of the set evicting the fill's way (cost 3 would evict the way
       at cost 2), a read of the fill's line missing, and ``HIT_LO``,
       ``MISS_LO`` and ``HCF_LO`` of both partitions against the model.
       Scope: ``SLICE_STATUS`` of the fill's controller and of controller
       0 through ``THRESH_SELECT``, where only the fill's controller has
       ended its period and stepped down to 52, and the counters of the
       partition
   * - thresh_select_readback_and_refusal
     - partitions 1 and 2 trained apart, ``THRESH_SELECT`` written with
       every partition, with each value from ``NUM_PARTS`` to 15, and a
       select and a scope write each followed at once by two
       ``SLICE_STATUS`` reads
     - readback of ``THRESH_SELECT``, PSLVERR and no change for each refused
       value, the read set up in ``a + 1`` with the old choice and the one
       set up in ``a + 3`` with the new one
   * - same_traffic_in_both_scopes_with_one_partition
     - the same reads and 8-byte writes of 24 lines per slice from every
       core after a reset, once in slice scope and once in partition scope,
       every requester in partition 0
     - the same commit records, resident lines and costs, and
       ``SLICE_STATUS[0]`` reads in both scopes
   * - random_traffic_over_every_partition
     - random shapes from all 64 ``AxUSER`` values into 64 lines per slice,
       random R ready on every port, and between requests random writes of
       ``THRESH_SCOPE``, ``THRESH_INIT``, the limits, the mode, ``PERIOD``,
       the band, ``PART_MAP`` and ``THRESH_SELECT``, with status reads of
       every slice. ``BW_TB_SCALE`` multiplies the rounds and requests.
     - the scoreboard alone

On the min build every requester is in partition 0, so the tests that need
two partitions (the first, the adjacent period ends, the moved requester and
the forced modes) drive the same traffic into controller 0 and check only its
own state and readback. Each such test says so in its log. On the default
build every 4-bit ``THRESH_SELECT`` value names a partition, so none is
refused, and the refusal is checked on the other three builds.

Results
~~~~~~~

On the RTL of branch ``costrtl`` merged at commit ``fb835e7``, ``make test
JOBS=2 TESTS=dv/tests/test_top.py BW_TB_BUILDS=min,odd
BW_TB_MODULES=top_thresh`` passed 23 of the 24 runs. The failure was
``same_traffic_in_both_scopes_with_one_partition`` on min, whose second run
found memory holding the data of the first run's write-backs after the reset
had lost the dirty lines. The test now starts memory from its pattern again.
After that fix, ``make test JOBS=2 TESTS=dv/tests/test_top.py
BW_TB_BUILDS=min BW_TB_MODULES=top_regs,top_cost,top_partition,top_stash,top_cost_cores,top_thresh``
passed all 41 runs, the whole module among them, and the same command with
``BW_TB_BUILDS=odd BW_TB_MODULES=top_partition,top_cost_cores,top_stash,top_thresh``
passed all 31. ``dv/coverage/report.py --partial`` on the data of the odd
run found every threshold cover point hit in the run of its own test. With
the later RTL of branch ``costrtl`` merged at commit ``cfb3a84``, ``make test
JOBS=2 TESTS=dv/tests/test_top.py BW_TB_BUILDS=min,odd
BW_TB_MODULES=top_thresh,top_regs`` passed all 27 runs. The default and mid
builds and the performance tests were not run again on that commit. ``make test JOBS=2
TESTS=dv/tests/test_top.py BW_TB_BUILDS=default,mid
BW_TB_MODULES=top_thresh,top_perf`` passed all 12 runs on mid and all 12
threshold runs on default. On default it also measured, in partition scope,
an idle read-hit latency of 10 cycles, a 64-byte read-hit throughput of
100.0% and streaming misses at 87.0% in the worst slice, the same figures as
in slice scope. The two streaming tests first failed on a name clash in the
test module and passed after its fix, in ``make test ... BW_TB_BUILDS=default
BW_TB_MODULES=top_perf`` narrowed to them with ``PYTEST_ADDOPTS="-k
streaming"``. The machine's load average was about 40 on 8 cores in these
runs, and the slowest threshold test, the first one, took 257 seconds on
default.

Every aimed offset was reached at the first attempt on every build, and
every predicted fill commit matched the commit record, also under the
background writes and behind the stalled R channel. The last misses of
partitions 1 and 2 committed in adjacent cycles at the second attempt on
odd and mid. On odd the stalling partition stepped to 120 and 112 in its two
periods, while the covering partition stepped up by 8 in each of its eleven
periods, to 216, with CS off after its first period and on after the later
ones.

On the tests and RTL of commit ``9e90a0e``, ``make test JOBS=2
TESTS=dv/tests/test_top.py BW_TB_BUILDS=min,odd,default,mid
BW_TB_MODULES=top_thresh,top_waypower_cycles``, narrowed with
``PYTEST_ADDOPTS="-k 'controller_state or way_wake_written or
drain_done'"``, passed ``controller_state_after_the_waiting_fill`` on all
four builds, with each of its six writes at its offset in the first
attempt. Its simulation took 8 to 28 seconds per build at a load average of
about 30 on 8 cores. On min every requester is in partition 0, so there the
scope cases cannot tell the scopes apart and only the mode cases can fail.
On the same commit, ``make test JOBS=2 TESTS=dv/tests/test_top.py
BW_TB_BUILDS=min,odd,default,mid
BW_TB_MODULES=top_thresh,top_waypower,top_waypower_cycles,top_wayfault``
passed all 142 runs in 10.1 minutes of wall time.

Not covered
~~~~~~~~~~~

* A fill that waits between stages A and D was not seen. In
  ``config_write_while_fill_waits`` the slave R channel of the fill's port
  is held low with 48 reads queued behind the fill, and the fill still
  committed in the cycle predicted for an idle slice. The review case of a
  write that takes effect after the fill was picked at stage A is therefore
  reached by aiming the write at offsets -3 to -1 from the commit alone.
* The aimed writes land on fills of slice 0 only, and the background
  traffic of ``scope_write_lands_on_a_period_end`` is writes, so that no
  other miss counts toward the aimed controller.
* A ``PART_MAP`` write that takes effect in the cycle of a request's
  handshake is not aimed, and neither is a ``THRESH_SELECT`` write at the
  cycle of a period end.
* No scope write meets a maintenance operation, a way power transition, a
  stash or an I/O read miss on purpose. The random test may meet the last
  two.
* The testbench's cover points come from the model's trace, so a case that
  the model gets wrong in the same way as the design would be counted as
  reached.
* The period of 256 misses is used only by the first test, and the longer
  periods and the reset period of 2^14 misses are not run per partition.

Way power-down
--------------

The module ``top_waypower`` runs on the default, min, odd and mid builds,
which give 16, 8, 12 and 10 ways and 16, one, four and seven partitions. Power-good comes from
the supply switches of the testbench (see `Testbench structure`_), whose
delays and holds each test sets. The reference model follows the way states,
the drain and the way power registers from the pins, and the scoreboard
checks the request pins, the way power registers, ``irq``, every refusal,
every victim and read value and every memory write against it. An unknown
bit on ``way_power_req`` or ``irq`` from cycle 1 after a reset is an error.

In ``top_waypower`` the scoreboard compares ``irq`` in every cycle whose
``IRQ_ENABLE`` holds bit 5 alone. Each test therefore enables that bit first,
so that the pin fixes the completion cycle ``Q + 1`` of every transition, and
with it the cycle in which the last joining way is on or the last leaving way
is off. A test that later enables the maintenance interrupt gives this check
up from then on. The module ``top_waypower_cycles`` (see `Aimed transition
cycles`_) compares ``irq`` under every ``IRQ_ENABLE`` value.

The tests make their own checks beside the scoreboard, from the pins and the
commit record alone:

* A miss that commits in cycle ``t + 2`` or later of an accepted
  ``WAY_ENABLE`` write never takes a way that the write cleared. A joining
  way takes no miss before cycle ``P + 2 + WAKE``, where ``P`` is read off
  the power-good pin as the testbench drove it. In the first cycle of a
  ``WAY_WAKE`` write the smaller of the two values is taken, because the
  register and the slices see the write one cycle apart.
* After every transition, ``WAY_STATUS`` shows ``DONE``, each way is on or
  off as ``WAY_ENABLE`` says, both halves of ``WAY_POWER`` equal
  ``WAY_ENABLE``, and ``IRQ_STATUS`` bit 5 is set. The test clears the bit.
* Every refused write is expected by the test itself, and its register
  keeps its value.
* The flat-memory check of every read, and the model's memory image at the
  end of every test.

.. list-table::
   :header-rows: 1

   * - Test (``top_waypower``)
     - What it drives
     - What it checks
   * - shrink_and_grow_under_random_traffic
     - random reads, writes and partial writes from all 64 requesters into
       three sets per slice, random memory latency and backpressure, four
       ``WAY_ENABLE`` writes that shrink, grow or do both, random power-good
       delays of up to 120 cycles, random way masks (some of which refuse the
       next ``WAY_ENABLE`` write) and ``WAY_WAKE`` of 0 to 30, and a write
       while busy. The first three writes shrink, set and clear at once, and
       grow. A kind that the random masks refused every time is written once
       more with every mask full
     - the checks above, and at least one accepted shrink, grow and write
       that sets and clears at once
   * - drop_to_one_way_and_back
     - traffic into three sets per slice while every way but the last
       leaves, then every way returns
     - every miss from cycle ``t + 2`` takes the last way, a returning way
       takes misses again
   * - dirty_lines_written_back_before_power_down
     - two sets per slice with every way valid, one all dirty and one with
       whole-word writes to half its lines, and the upper half of the ways
       cleared while memory takes no write for 400 cycles
     - the leaving ways read as draining with their request high while
       memory stalls, memory holds every dirty line of a way in the cycle its
       request falls, each dirty line of a leaving way left through a
       write-back of the drain, and afterwards the leaving ways' lines miss
       and the others hit
   * - draining_way_hits_before_its_set_is_walked
     - the last set of every slice full of clean lines, slow misses in the
       first six sets that hold the drain's set ops back, then reads,
       whole-word writes and partial writes of the lines in the leaving
       ways
     - every request hits (or self-fills) its draining way in the commit
       record, at least one of each kind commits before the drain's op of
       its set, every written line leaves through a write-back of the drain
       and memory holds it after the drain. The scoreboard checks the
       self-fill's fill record and that no memory read is issued for it
   * - fill_in_flight_to_draining_way
     - a read miss and a partial write miss in every slice whose victim is
       the leaving way, with a 600-cycle fetch, then the ``WAY_ENABLE``
       write that clears that way
     - no fill before the write, every fill into the draining way during
       the drain, memory holds the written line, both lines miss afterwards
   * - set_and_clear_at_once_with_traffic_to_leaving_way
     - a dirty and a clean line in way 1 of every slice, a write that clears
       way 1 and sets the last way, whose power-good comes 150 to 200 cycles
       later, memory holding its Bs for 300 cycles, and reads, whole-word
       and partial writes of those lines throughout
     - way 1 draining and the last way waking at once in ``WAY_STATE``,
       read hits and write hits in way 1 during the drain, the lines' data
   * - partition_keeps_its_only_stable_way
     - the last partition with a mask of ways 2, 5 and the last way, the last
       way off, then a write that clears way 5 and sets the last way, with
       misses of the partition throughout
     - every miss of the partition between ``t + 2`` and the joining way's
       first miss takes way 2
   * - every_refused_write
     - ``WAY_ENABLE`` written as zero, with ways above the build only, with
       byte strobes that clear every way, with a partition left without a
       stable way, in the transfer right after a write that changes nothing,
       while a joining way waits for its power-good, during maintenance and
       in the first transfer after a reset. ``WAY_MASK`` with only a
       draining way (in the transfer right after the accepted write), an off
       way or a waking way. ``MAINT_CMD`` in the transfer right after an
       accepted write and while busy. ``WAY_STATE`` and ``WAY_POWER``, which
       are read-only
     - PSLVERR on each, the registers unchanged (``WAY_STATUS`` still 0
       after the first refusals), the transfers back to back
   * - transition_and_maintenance_in_turn
     - a clean-invalidate of the whole cache with its Bs held and a
       ``WAY_ENABLE`` write during it, then the same write after its done, and
       a ``MAINT_CMD`` write during the transition and a range clean after
       it, under traffic
     - the refusals, done of both, the cleaned lines in memory
   * - drain_after_a_range_operation
     - a clean-invalidate of a short range (line ops) with its Bs held and a
       ``WAY_ENABLE`` write during it, then dirty lines in every way of the
       first and last set and a transition that clears every odd way
     - the refusal, memory holds the range at done, memory holds every
       drained line once the transition is done, and those lines miss
   * - late_power_good_and_wake_times
     - the last two ways powered off and on again with misses into a set
       whose mask holds them and way 0 (10-cycle memory): power-good of both
       held 150 cycles, the first with ``WAY_WAKE`` 64 and the second after
       ``WAY_WAKE`` was written 0, then the last way off with its power-good
       fall held, and on again with ``WAY_WAKE`` 1500 rewritten to 0 while it
       counts
     - both ways read waking with their requests high while power-good is
       held, each returning way takes a miss, none before ``P + 2 + WAKE``,
       and the leaving way stays draining and the transition busy while its
       fall is held
   * - reset_in_mid_transition
     - a reset while a way drains behind held Bs and a joining way waits for
       a power-good that is held through the reset and given
       ``max(NUM_SETS, HIST_ENTRIES / 32) + 40`` cycles after it, with a
       read and a write on every port and a ``WAY_ENABLE`` write from cycle 0
     - the requests accepted in cycle ``max(max(NUM_SETS, HIST_ENTRIES / 32)
       + 3, W + 2)`` with ``W`` from the power-good pin, the write refused,
       no transition and no interrupt after the reset, every way on

Aimed transition cycles
~~~~~~~~~~~~~~~~~~~~~~~

The module ``top_waypower_cycles`` runs on the default, min and odd builds.
Each of its tests places an event in a cycle that the specification names,
in which a design that is one cycle early or late gives another result, and
checks from the ports that the event landed in that cycle. An aim that
misses fails the test. The tests place their events in three ways:

* An APB transfer is submitted from a cycle hook of the testbench, so that
  its setup phase falls in a planned cycle. The access phase that the
  transfer reports must be the cycle after it.
* A read is sent from a cycle hook so that it commits in a planned cycle.
  The latency from the hook to the commit is measured twice on a line that
  hits, right before each aim, and must not change. The aimed read's commit
  record must show the planned cycle. A test makes up to three attempts in
  new sets and fails when none lands.
* Power-good of a joining way is held low and released in a planned cycle
  ``r``, so ``P`` is ``r + 2``. Power-good of a leaving way is held high
  until its request has fallen and released in a planned cycle ``r``, so the
  way is off from ``r + 3``, which is then ``Q``. The memory of a slice can
  hold its Bs up to a planned cycle, in which the B handshake then falls.

The scoreboard runs with its switch ``exact_done`` set in this module. It
then takes ``MAINT_STATUS.BUSY`` for a ``WAY_ENABLE`` refusal from the done
rule alone, clear from the done cycle ``D`` on, where the other modules
leave the cycle of done to the PSLVERR seen. It also compares ``irq`` in
every cycle under any ``IRQ_ENABLE`` value. ``IRQ_STATUS`` bit 2 is set in
``D`` and cleared from the cycle after the access phase of a write of 1,
and the error causes are taken as low while the model has seen no error,
no unexpected response and no injection. An enabled cause that the model
cannot predict is an error, never a skipped compare.

Beside the scoreboard, the tests work ``D`` and the drain's done cycle
``X`` out from the ports, as ``C + 2`` or, when later, the cycle after the
last B handshake of the memory ports, where ``C`` is the last maintenance
op with outcome maintenance in the commit record. No traffic runs while an
operation or a drain runs, and it starts with idle memory, so every B in
that window belongs to one of its write-backs.

.. list-table::
   :header-rows: 1

   * - Test (``top_waypower_cycles``)
     - What it drives
     - What it pins, and why a shift by one fails
   * - miss_commits_in_t_plus_one_and_t_plus_two
     - way 0 and the last way in the mask of partition 0, way 0 holding the
       only valid line of two target sets, a ``WAY_ENABLE`` write that
       clears the last way, and a read miss aimed at ``t + 1`` in one set
       and at ``t + 2`` in the other (in slices 0 and 1 where there are two)
     - the miss of ``t + 1`` takes the leaving way and the one of ``t + 2``
       takes way 0, as the model's victims. A way dropped one cycle early
       gives way 0 to the first miss, and one dropped a cycle late gives the
       leaving way to the second
   * - miss_commits_in_last_wake_cycle_and_after
     - the last two ways off in one drain, then the last set again with
       ``WAY_WAKE`` 29 and the one below it with 0, each with its power-good
       released in a planned cycle, and way 0 holding the only valid line of
       two target sets of the mask of way 0 and the joining way
     - ``P`` read off the pin as planned, the miss of ``P + 1 + WAKE`` takes
       way 0 and the one of ``P + 2 + WAKE`` takes the joining way. A wake
       one cycle short gives the joining way to the first miss, and one a
       cycle long gives way 0 to the second
   * - way_wake_written_to_land_in_p
     - the last two ways off in one drain, then the last way again with
       ``WAY_WAKE`` 29 rewritten to 3 by a write set up in ``P - 2``, and
       the way below it with 3 rewritten to 29 by a write set up in
       ``P - 1``, each with its power-good released in a planned cycle and
       misses aimed as in the test above
     - the register holding the written value from ``P`` and from ``P + 1``
       as the transfers show, and WAKE 3 in both wakes, so the miss of
       ``P + 4`` takes way 0 and the one of ``P + 5`` the joining way. A
       register that holds the value one cycle late gives the first wake
       WAKE 29, and one that holds it a cycle early gives it to the second
   * - way_enable_written_around_completion
     - a shrink whose power-good fall is held and released in a planned
       cycle, with a ``WAY_ENABLE`` write set up in its ``Q``, then a grow
       whose power-good comes in a planned cycle, with a write set up in its
       ``Q + 1``
     - the first write refused and the second accepted, as the model
       predicts, and the model's ``Q`` equal to the planned one. ``BUSY``
       clear one cycle early accepts the first, one cycle late refuses the
       second
   * - way_enable_written_around_maintenance_done
     - clean range ops of four absent lines (``D`` is ``C + 2``) and
       clean-invalidate range ops of one dirty line whose B memory holds
       for 150 cycles (``D`` is that B's cycle plus one), each with a
       ``WAY_ENABLE`` write set up in ``D`` or in ``D + 1``
     - ``D`` from the ports, the writes of ``D`` refused and those of
       ``D + 1`` accepted, as the model predicts. ``MAINT_STATUS.BUSY`` clear
       one cycle early accepts a write of ``D``, one cycle late refuses a
       write of ``D + 1``
   * - irq_follows_every_enable_value_in_transitions
     - a shrink of two ways with every cause enabled, a grow with bits 5 and
       2 enabled, a grow with none, then bit 5 enabled while it is set
     - ``irq`` in every cycle against the model, its rise in ``Q + 1`` of
       each enabled transition, low through the last one, and its rise in the
       cycle after the access phase of the ``IRQ_ENABLE`` write. The test
       also checks that the scoreboard compared ``irq`` in every cycle
   * - irq_follows_every_enable_value_in_maintenance
     - clean range ops of three dirty lines with bits 5 and 2, with every
       cause and with none enabled, a shrink while bit 2 is set, and the
       grow and an ``IRQ_ENABLE`` write of bits 5 and 2 while both causes
       are set
     - ``irq`` in every cycle against the model, its rise in ``D + 1`` from
       the ports, high while either cause is set and enabled, low throughout
       with none enabled, and its rise in the cycle after the access phase
       of the ``IRQ_ENABLE`` write
   * - drain_done_from_the_ports
     - a drain of the last way holding clean lines of two sets per slice,
       then one holding a dirty line per slice whose B memory holds until
       12 cycles after the drain's last op, each with its power-good fall
       held and released in a planned cycle
     - one drain op per set and slice and no replay, the last op by
       ``t + 6 + NUM_SETS``, ``X`` from the ports equal to the model's,
       ``C + 2`` for the clean drain and the B's cycle plus one for the
       dirty one, the request low from ``X + 2``, ``WAY_STATUS`` read busy
       when set up in ``Q`` and done when set up in ``Q + 1``, and ``irq``
       rising in ``Q + 1``. A done one cycle early or late moves the
       request's fall, and a drain one cycle slow misses the bound

Results
~~~~~~~

On the RTL of commit ``ded7cbd`` with the tests as this section describes
them (commit ``8b7ed9c``), ``make test JOBS=2 TESTS=dv/tests/test_top.py
BW_TB_BUILDS=min,odd,default BW_TB_MODULES=top_waypower`` ran the 12 tests on
each of the three builds, 36 runs in 6.7 minutes, and every one passed. The
mid and max builds were not run.

An earlier run of the same command, on the RTL of commit ``50f8738`` with
the first version of the tests, found the failure in the table below.

.. list-table:: Failure found by the way power tests
   :header-rows: 1

   * - Case
     - Expected
     - Seen
     - Now
   * - Min build. A clean-invalidate of lines 0x1e0000 to 0x1e0003, sent as
       line ops, is done in cycle 370. ``WAY_ENABLE`` is written from 0xFF to
       0x55 in cycle 432
     - a clean-invalidate set walk of ways 1, 3, 5 and 7 in every slice
     - the bound checker ``a_drain_settings`` of ``bw_maint_chk`` fails in
       cycle 434, the first cycle of the drain, because the engine still
       holds the line mode of the range operation. The odd and default
       builds fail the same way
     - testbench, fixed. The line mode flag is set in the setup cycle of
       each operation and read only while the engine runs, so the design was
       right and the check was not: it now holds while the engine runs
       (``a_drain_walks_sets``), and the test passes on all three builds

On the RTL of commit ``abb9be2`` with the tests of commit ``fa9115c``,
``make test JOBS=2 TESTS=dv/tests/test_top.py BW_TB_BUILDS=min,odd
BW_TB_MODULES=top_waypower_cycles`` ran the seven tests of
``top_waypower_cycles`` on both builds, 14 runs in 62 seconds with both
builds compiled. Ten passed, and the four runs of
``way_enable_written_around_maintenance_done`` and
``irq_follows_every_enable_value_in_maintenance`` failed, as the next
paragraphs explain. The same command with ``BW_TB_BUILDS=default`` ran the
seven tests in 276 seconds with the build compiled and other jobs on the
machine, five passed and the same two failed. After the specification and
both tests were changed, and ``irq_follows_every_enable_value_in_maintenance``
took new lines for each of its operations, the same command on min and odd
ran the 14 runs on the RTL of commit ``cdb33df`` and all passed. On the default build
the longest test, ``drain_done_from_the_ports``, simulates 6,818 cycles, of
which about 2,100 are the reset walk. Every aimed read and write landed in
its first attempt on all three builds, and each cover point of the module
was hit in its own test on all three. ``make four-state FOUR_STATE_PLAN=min:top_waypower_cycles
JOBS=2`` ran the first version of the seven tests on the four-state
simulator of the min build, and all seven ended as the two-state runs did:
five passed and the two tests below failed in the same cycles.

The first version of two tests expected ``MAINT_STATUS.BUSY`` to read
clear, and ``IRQ_STATUS`` bit 2 and ``irq`` to rise, in the cycle of done
``D`` itself, because the interface specification said that ``BUSY`` falls
"in the cycle of done". The design showed both from ``D + 1`` on the min, odd
and default builds (for example a ``WAY_ENABLE`` write set up in ``D`` = 723
on min was refused, and ``irq`` rose in 269 for ``D`` = 268), as
``WAY_STATUS`` does from ``Q + 1``. The specification now says that the
registers change in the cycle after the cycle of done, the model and both
tests follow it, and the design was not changed.

The done rule of the specification fixes ``X`` from the last op ``C``, and
section "Maintenance" says only that an idle slice takes one op per cycle.
Without a cycle for the first op of a drain or a rate at which the engine
sends ops, a drain whose ops all commit later would meet every rule, with
``X`` still ``C + 2``. The interface specification therefore bounds the last
op of a drain on idle ports, in which every set takes one op, none replays and each
slice has at most one dirty line to write back, at ``t + 6 + NUM_SETS``
(section "Way power-down"). The design meets the bound exactly. In
``drain_done_from_the_ports`` the first op of every slice commits in
``t + 7`` and the last in ``t + 6 + NUM_SETS`` on the min (16 sets), odd (64)
and default (2,048) builds, in the clean drain and in the drain of one dirty
line per slice. A drain with more dirty lines was not timed.

The run of commit ``9e90a0e`` given in section "Threshold controllers"
passed ``way_wake_written_to_land_in_p`` and ``drain_done_from_the_ports`` on
the min, odd and default builds, each wake
with its misses in ``P + 4`` and ``P + 5`` at the first attempt, in 6 to 26
seconds of simulation per test. The whole module passed on those builds in
the 142 runs given there.

Two deliberate test bugs, applied to copies by ``make undone-fixes`` (rows
U49 and U50 of ``dv/tests/cases/undone/undone_fixes.txt``, in the run of
commit ``ff31e36`` given in section "Top-level maintenance tests"), show
that the new checks fail a design that is one cycle off.
``way_wake_late.diff`` makes the way power controller take ``WAY_WAKE`` one
cycle after the register holds it, and ``drain_start_late.diff`` holds every
set walk of the maintenance engine back in the first cycle of its run.

.. list-table:: Deliberate test bugs of the transition cycles
   :header-rows: 1

   * - Row
     - Test
     - min
     - odd
   * - U49, ``WAY_WAKE`` one cycle late
     - ``way_wake_written_to_land_in_p``
     - fails, commit mismatch (way) in cycle 557, the miss of ``P + 5``
       into way 0
     - fails, commit mismatch (way) in cycle 749
   * - U50, drain one cycle slow
     - ``drain_done_from_the_ports``
     - fails, last op in cycle 365 where the bound is 364
     - fails, last op in cycle 556 where the bound is 555

Undone fixes of the review
~~~~~~~~~~~~~~~~~~~~~~~~~~

The three fixes of the design review of way power-down were undone in copies
of the tree by ``make undone-fixes`` (rows U14 to U41 of
``dv/tests/cases/undone/undone_fixes.txt``), and the tests that the review
names for each, with the way power unit tests, were run there on the min and
odd builds. No single commit holds these fixes, so each is undone by a patch
beside the table. The patches are deliberate test bugs applied to copies,
never switches in the design. Two faults are given for each fix:

.. list-table:: Faults of the undone-fix rows
   :header-rows: 1

   * - Patch
     - Fault
   * - ``way_checks_read_states.diff``
     - The ``WAY_MASK`` check takes the ways that are on and not draining one
       cycle late, as the slices use the way states, so the transfer right
       after an accepted ``WAY_ENABLE`` write still sees a leaving way on
   * - ``way_busy_late.diff``
     - The ``WAY_ENABLE`` and ``MAINT_CMD`` checks see the transition busy
       one cycle late, so the transfer right after the write is not refused
   * - ``way_lookup_stops_at_write.diff``
     - A leaving way stops being looked up from ``t + 1`` instead of
       ``X + 1``
   * - ``way_lookup_while_waking.diff``
     - A waking way is looked up, also while its RAMs are shut down
   * - ``way_settle_from_request.diff``
     - The settle count is loaded at the write (or at reset) instead of at
       ``P``, so a way with a late power-good is on at ``P + 1``
   * - ``ram_clamp_removed.diff``
     - The RAM wrapper passes the read data of its array or macros on while
       shut down instead of zero

Rows U38 to U41 build the testbench without ``bw_way_power_chk``
(``checkers_without_way_power.f``), because that checker states the lookup
rule itself and stops the two lookup faults at their first cycle, so that
these rows show what the other checkers and the scoreboard find. A
``unit:NAME`` row runs every test of ``dv/unit/NAME`` on the build. The
slice test ``tag_pipe::line_in_way_not_looked_up`` that the review names was
not run with the lookup faults, because the slice testbench drives the three
vectors itself and does not hold the controller that the patches change.

.. list-table:: Results of ``make undone-fixes`` for way power-down
   :header-rows: 1

   * - Rows
     - Patch
     - Test
     - min
     - odd
   * - U14
     - ``way_checks_read_states``
     - ``every_refused_write``
     - fails, ``WAY_MASK`` write accepted where the model refuses it
     - fails, the same
   * - U15
     - ``way_checks_read_states``
     - ``partition_keeps_its_only_stable_way``
     - passes
     - passes
   * - U16
     - ``way_checks_read_states``
     - ``transition_and_maintenance_in_turn``
     - passes
     - passes
   * - U17
     - ``way_checks_read_states``
     - maintenance unit tests
     - fails, ``a_way_mask_refusal`` of ``bw_regs_chk``
     - fails, the same
   * - U18
     - ``way_busy_late``
     - ``every_refused_write``
     - fails, ``WAY_ENABLE`` write accepted where the model refuses it
     - fails, the same
   * - U19
     - ``way_busy_late``
     - ``partition_keeps_its_only_stable_way``
     - passes
     - passes
   * - U20
     - ``way_busy_late``
     - ``transition_and_maintenance_in_turn``
     - passes
     - passes
   * - U21
     - ``way_busy_late``
     - maintenance unit tests
     - fails, ``a_way_enable_refusal`` of ``bw_regs_chk``
     - fails, the same
   * - U22, U23
     - ``way_lookup_stops_at_write``
     - ``set_and_clear_at_once_with_traffic_to_leaving_way``,
       ``draining_way_hits_before_its_set_is_walked``
     - fails, ``a_lookup_when_on_or_draining`` of ``bw_way_power_chk``
     - fails, the same
   * - U24
     - ``way_lookup_stops_at_write``
     - way power unit tests
     - fails, ``a_lookup_when_on_or_draining``
     - fails, the same
   * - U38, U39
     - ``way_lookup_stops_at_write``, without ``bw_way_power_chk``
     - ``set_and_clear_at_once_with_traffic_to_leaving_way``,
       ``draining_way_hits_before_its_set_is_walked``
     - fails, commit mismatch (outcome, way): a hit in the draining way
       becomes a miss
     - fails, the same
   * - U25 to U27
     - ``way_lookup_while_waking``
     - ``set_and_clear_at_once_with_traffic_to_leaving_way``,
       ``draining_way_hits_before_its_set_is_walked``,
       ``drop_to_one_way_and_back``
     - fails, ``a_lookup_when_on_or_draining``, in the wake after reset
     - fails, the same
   * - U28
     - ``way_lookup_while_waking``
     - way power unit tests
     - fails, ``a_lookup_when_on_or_draining``
     - fails, the same
   * - U40, U41
     - ``way_lookup_while_waking``, without ``bw_way_power_chk``
     - ``set_and_clear_at_once_with_traffic_to_leaving_way``,
       ``drop_to_one_way_and_back``
     - fails, ``a_no_request_in_shutdown`` of ``bw_ram_1rw_chk`` on a tag RAM
     - fails, the same
   * - U29 to U31
     - ``way_settle_from_request``
     - ``late_power_good_and_wake_times``,
       ``shrink_and_grow_under_random_traffic``,
       ``drop_to_one_way_and_back``
     - fails, a miss takes the joining way before ``P + 2 + WAKE`` (the
       test's own victim check)
     - fails, the same
   * - U32
     - ``way_settle_from_request``
     - ``reset_in_mid_transition``
     - fails, AR accepted during initialization
     - fails, the same
   * - U33
     - ``way_settle_from_request``
     - way power unit tests
     - fails, every way on in cycle 70 of the reset wake
     - fails, the same
   * - U34 to U37, four states
     - ``ram_clamp_removed``
     - ``shrink_and_grow_under_random_traffic``,
       ``drop_to_one_way_and_back``, ``late_power_good_and_wake_times``,
       ``reset_in_mid_transition``
     - fails, ``a_read_zero_in_shutdown`` of ``bw_ram_1rw_chk`` at 15 ns on
       the tag RAM of way 0
     - fails, the same

Every fault fails at least one of its tests on both builds. Rows U34 to U37
run in the four-state simulator, in which the behavioural array of
``bw_ram_1rw`` reads unknown data from the first edge of a shutdown until the
first read after the wake, as the outputs of an unpowered macro float. Only
``a_read_zero_in_shutdown`` of ``bw_ram_1rw_chk`` catches the removed clamp.
It states the clamp itself (a shut-down RAM reads zero) and fails at the
first edge that the checker judges, while every way is still shut down in
the reset wake, so each test catches the fault in the same way and none needs
its own traffic. The unknown data reaches no port and no other check: the
four tests passed on min and odd in four states with the clamp removed and
that assertion taken out of a copy of the checker, run by hand with the
script that ``make four-state`` calls. Stage C masks the tag compare and the decoder results
of every way with its looked-up bit, and the data RAMs are read through a
registered one-hot way select, so the unknown data never meets a result. The
assertion also fails in the two-state tests, for example
``drop_to_one_way_and_back`` on min at 17 ns on the tag RAM of way 7, because
without the clamp the wrapper passes on the random word that the two-state
simulator gives for an unknown value.

The lookup rows with the way power checker, and the refusal rows of the
maintenance unit tests, are caught by an assertion that states the fix
itself (``a_lookup_when_on_or_draining``, ``a_way_mask_refusal``,
``a_way_enable_refusal``). Without the way power checker the scoreboard
catches a leaving way that is not looked up, and the RAM checker a waking
way that is. Of the refusal tests, only ``every_refused_write`` aims a write
at the transfer right after an accepted ``WAY_ENABLE`` write, so
``partition_keeps_its_only_stable_way`` and
``transition_and_maintenance_in_turn`` pass with either refusal fault.

Not covered
~~~~~~~~~~~

* The tests of ``top_waypower`` check the cycles of a transition only as
  bounds (no victim too early, busy while a power-good is held), and the
  scoreboard checks the exact cycles of the request pins, of ``WAY_STATE``,
  of done and of ``irq``. ``top_waypower_cycles`` pins ``t + 2``,
  ``P + 2 + WAKE``, the ``P`` of a ``WAY_WAKE`` write, ``Q + 1``, ``D + 1``,
  ``X`` and the drain's last op in directed cases of its own,
  with idle ports and one or two aimed reads, so none of them is pinned
  under traffic.
* In ``top_waypower`` ``irq`` is compared only in cycles whose
  ``IRQ_ENABLE`` holds bit 5 alone. ``every_refused_write``,
  ``transition_and_maintenance_in_turn`` and
  ``drain_after_a_range_operation`` enable the maintenance interrupt before
  their first transition, so their transitions are checked through
  ``IRQ_STATUS`` reads only. The error causes of ``IRQ_STATUS`` are not
  compared through ``irq`` in any way power test.
* The drain's done cycle ``X`` is taken from the cycles in which the
  drain's ops commit in the commit record and from the B handshakes of the
  memory ports, as the specification defines it. The model decides what
  each op does, but not the cycle in which the engine sends it. The
  specification bounds the last op only on idle ports with one op per set,
  no replay and at most one dirty line per slice (``t + 6 + NUM_SETS``),
  which ``drain_done_from_the_ports`` checks. Under traffic, where a set is
  entered again or with more dirty lines, no rate is given, so a drain that
  is slow there passes.
* Outside ``top_waypower_cycles``, when the model cannot tell
  ``MAINT_STATUS.BUSY`` (in the cycle of a maintenance done) or
  ``INIT_STATUS`` bit 0 (before the test has read it set), it follows the
  PSLVERR of a ``WAY_ENABLE`` write. No test aims a write at the cycle in
  which ``INIT_STATUS`` bit 0 is set.
* ``way_wake_written_to_land_in_p`` aims ``WAY_WAKE`` writes at ``P`` and
  ``P + 1`` of a joining way on idle ports. No write is aimed at ``P`` of
  the wake after reset, and the victim check of ``top_waypower`` still
  takes the smaller of the two values in the first cycle of a write.
* The done rule of a drain or an operation counts the write-back entries
  that held a line in ``C + 1``. The model and the tests count those
  evicted by cycle ``C``, and no test evicts a dirty line in ``C + 1``,
  where the two could differ.
* Nothing checks that requests are still in flight at the cycle of each
  ``WAY_ENABLE`` write of ``shrink_and_grow_under_random_traffic``. The
  test sends 60 to 160 requests shortly before each write and more after
  it, under random memory latency.
* A self-fill in flight into a leaving way at cycle ``t + 1`` (a self-fill
  of a line the way held) is not aimed at. Self-fills that start during the
  drain are (``draining_way_hits_before_its_set_is_walked``).
* A RAM request while its way is shut down fails the bound RAM checker
  (``bw_ram_1rw_chk``) in every run. In the ``WAY_WAKE`` cycles after
  shutdown ends, before the way is on, a tag write or a data RAM access of
  the way fails ``a_tag_write_looked_up`` or ``a_data_way_looked_up`` of
  ``bw_tag_pipe_chk``, and a miss that takes the way fails the victim check
  above. A tag read of the way in those cycles is flagged by no checker,
  because ``bw_tag_pipe_chk`` checks tag reads only for ways that are looked
  up.
* The max build does not run ``top_waypower`` in ``make test``. ``make
  soak`` runs the random way power test on every build.
* The performance figures of ``top_perf`` are measured with every way on.
  No figure is taken with ways powered down.

Supply faults
~~~~~~~~~~~~~

The module ``top_wayfault`` tests the supply fault rules of the interface
specification (section "Supply faults") on the default, min and odd builds. A
test forces a way's power-good with ``env.power.fault(way, value, cycle)``
and ends the fault with ``env.power.restore(way, cycle)``, which drive the
``way_power_ack`` pin from the given cycle on, whatever the way's request
and supply. A change aimed at the synchronized power-good of cycle ``c`` is
therefore driven in cycle ``c - 2``. The supply switch goes on following its
request during a fault, so after a restore the pin takes the switch's value.
Without a fault the switches behave as `Testbench structure`_ describes.

The testbench RAM models keep their contents when power-good falls without
a shutdown, because power-good reaches the RAMs only through the shutdown
that the controller drives. A way whose power-good fell therefore still
returns the data last written, so the reference model predicts every read
value, victim and write-back exactly, also for the drain of a way whose
supply failed. The recovery test relies on this, and every value it read and
drained matched the model. The loss of
contents in a real supply failure, and the tag and data errors it would
cause, are not modelled.

The reference model sorts every change of the synchronized power-good by
the state of its way in the cycle of the change, with ``X`` and ``P`` of the
way's transition, and predicts ``WAY_FAULT``, ``IRQ_STATUS`` bit 6 and
``irq`` from the faults and the clearing writes. The scoreboard compares
every read of ``WAY_FAULT`` and bits 5 and 6 of every ``IRQ_STATUS`` read,
and ``irq`` in every cycle whose ``IRQ_ENABLE`` holds no bit but bits 5 and
6. Each test enables both bits and clears bit 6 after its faults, so that
``irq`` still fixes the completion cycle ``Q + 1`` of a transition.

The tests make their own checks beside the scoreboard. A read aimed at cycle
``s`` has its setup phase in cycle ``s`` and returns the contents of that
cycle. Each fault case is read in the first cycle in which its bit must be
set and in the cycle before, usually by two faults one cycle apart and one
read that must show the first bit only. After each test the faults that the
model found must be exactly the ones the test aimed at, so a fault that
missed its cycle fails the test.

.. list-table::
   :header-rows: 1

   * - Test (``top_wayfault``)
     - What it drives
     - What it checks
     - Cover points
   * - fall_while_on_sets_its_bit_and_clears
     - random traffic, falls of two ways that are on in cycles ``c`` and
       ``c + 1``, a write of 1 to one bit, a write of 1 to ``IRQ_STATUS``
       bit 6, a fault in the cycle before the access phase of a write that
       clears its bit, the same for ``IRQ_STATUS`` bit 6, a write of ones
       with every byte strobe low, then the supply restored
     - ``WAY_FAULT`` in cycle ``c + 2`` holds the first bit only, each
       write of 1 clears its bit from the next transfer, both bits that met
       a clear stay set, the write without strobes clears nothing, the ways
       stay on, and the rises while on report nothing
     - ``c_fault_fall_on``, ``c_supply_fault_meets_irq_clear``
   * - fall_while_draining_around_drain_done
     - one dirty line per slice in a leaving way, read traffic, three ways
       cleared from ``WAY_ENABLE`` with every B held, the Bs given in one
       chosen cycle once the drain's last op has committed, which puts
       ``X`` in the next cycle, and falls of the three ways in ``X - 1``,
       ``X`` and ``X + 1``
     - ``WAY_FAULT`` in ``X + 1`` holds the first way alone, in ``X + 3``
       the first two, and never the third. The model's ``X`` is the one aimed
       at, every leaving way is off in ``X + 2``, and memory holds the dirty
       lines
     - ``c_fault_fall_draining``, ``c_supply_fall_at_drain_shutdown``
   * - fall_while_waking_during_wake_count
     - two ways off, then joining with ``WAY_WAKE`` 40 and power-good held
       low up to a chosen ``P``, falls in ``P + 1`` and ``P + 2``, random
       traffic
     - ``WAY_FAULT`` in ``P + 3`` holds the first way alone, the rise in
       ``P`` reports nothing, and both ways are on from ``P + 1 + WAKE``
     - ``c_fault_fall_waking``
   * - rise_while_off_and_join_with_power_good_high
     - two ways off, rises in ``c`` and ``c + 1`` and falls while off, then
       a ``WAY_ENABLE`` write with its access phase in ``t`` that makes
       both join, with rises in ``t`` and ``t + 1``, random traffic
     - ``WAY_FAULT`` in ``c + 2`` holds the first way alone, the states
       stay off, the falls while off report nothing, the rise in ``t`` is a
       fault seen from ``t + 2``, the rise in ``t + 1`` is none, and ``P`` of
       both ways is ``t + 1``
     - ``c_fault_rise_off``, ``c_way_joins_with_power_good_high``
   * - recovery_after_fall_while_on
     - dirty and clean lines in one way, random traffic, a fall while on,
       then the recovery of the specification: ``WAY_ENABLE`` without the
       way, a clear of its bit once it is off, the supply restored and
       ``WAY_ENABLE`` with the way
     - ``WAY_FAULT`` in ``c + 1`` and ``c + 3``, clean lines still hit after
       the fault, the way is off in ``X + 2``, its dirty lines were written
       back by the drain and memory holds them, its lines miss after the
       wake and new misses take it, memory against the model
     - ``c_way_off_right_after_shutdown``
   * - reset_clears_faults_and_reports_nothing
     - a fall while on, then a reset of 8 cycles while one way's power-good
       stays low until cycle 40 after it and another's is low during the
       reset only, then a fall while on
     - ``WAY_FAULT`` and ``IRQ_STATUS`` read 0 after the reset, ``irq``
       stays low, ``P`` of the late way is cycle 40 and no fault is found,
       and the fault after the reset is seen in ``c + 2``
     - ``c_supply_fault_irq_at_reset``

The model's own tests in ``dv/model/test_model_power.py`` cover each kind of
change, the boundaries ``X`` and ``X + 1``, ``P`` and ``P + 1``, ``t`` and
``t + 1``, a fall while waking before ``P``, a clear that meets a fault,
byte strobes, the ``irq`` pin, a reset, and the rises while on, draining or
waking that are ignored. ``dv/tests/test_power_switches.py``
tests the fault and restore of the supply switches.

On the RTL of commit ``69ecf41``, ``make test TESTS=dv/tests/test_top.py
BW_TB_BUILDS=min,odd BW_TB_MODULES=top_wayfault JOBS=2`` ran the six tests on
both builds, and all 12 runs passed, in about 10 seconds each. The same
command with ``BW_TB_BUILDS=default`` passed all six on the default build, in
36 to 56 seconds each. In the data of that run, every cover point of the
table above was hit by its own test, and the same holds for the min build in
a later run of ``top_wayfault`` with ``top_waypower``, ``top_regs``,
``top_reset`` and ``top_errors``, whose 32 runs all passed. ``make four-state
FOUR_STATE_PLAN=min:top_wayfault JOBS=2`` ran the six tests from unknown state
on the min build, and all passed, in 12 to 18 seconds each. The write without
strobes was added after these runs, and the first command with
``BW_TB_BUILDS=min,odd,default`` then passed all 18 runs. A run of
``top_wayfault`` alone on the odd build after that hit every cover point of
the table in its own test as well. The mid and max builds were not run.

On the RTL of commit ``198b1ca``, which has no ``WAY_FAULT``, every test
failed on the min build at its first fault, with ``irq`` low in cycle
``c + 2`` or PSLVERR on the read of ``WAY_FAULT``.

Not covered by the supply fault tests:

* Cycle ``X`` is aimed at through the B of the drain's only write-back in
  each slice, and the test fails when the model's ``X`` differs. A drain that
  ends with ``C + 2`` is not aimed at.
* A fault whose bit would be set in a cycle that a reset edge ends, and a
  fault in the two cycles after ``rst_n`` falls, are not aimed at. The reset
  test only checks that nothing is left after the reset.
* Two faults of one way close together, faults of several ways in one cycle,
  and a fall while draining in a slice with several write-backs are not aimed
  at.
* No cover point marks a fault that meets a clear of its ``WAY_FAULT`` bit,
  nor a reset with a ``WAY_FAULT`` bit set, because no checker binds the
  register block's ``WAY_FAULT`` register or the fault pulse it takes. The
  points of ``IRQ_STATUS`` bit 6 stand in for them, and the tests read
  ``WAY_FAULT`` itself.
* The mid and max builds do not run ``top_wayfault``.

Cost weighted by queue depth
----------------------------

The module ``top_qdepth`` tests the classification of trained core read
misses by their weighted issued delta. It runs whole on the default, min and
odd builds, and on max with the four tests that the largest depth, the
same-cycle relations, the fill timing at weight zero and the dropped
responses need. Every core's issued count is frozen unless a test says
otherwise, the threshold stays at its reset value of 128 and the period at
``2^14``, so that no period ends inside a test.

The reference model counts the requests in flight on each memory port from
the pins. A read counts from the cycle after its AR handshake up to the
cycle of its second taken R beat, and a write from the cycle after its AW
handshake up to the cycle of its taken B, with R beats and Bs taken by the
waiting windows of the specification, so a dropped response changes no count.
A miss's depth is the count in the cycle of its AR handshake, and the weight
is the ``QDEPTH_WEIGHT`` value in force in the cycle of its last R beat. The
scoreboard checks every commit record, read value and memory write, every
``HCF`` and ``HIT`` read after traffic has stopped, and every
``SLICE_STATUS`` read with the in-flight count of the cycle two before the
access phase.

Probe misses
~~~~~~~~~~~~

The tests also follow the memory ports themselves, with a second count
written from the same windows in the testbench. A probe is a full-line read
of a new line from a core that no other outstanding request uses. When its
memory AR handshake is seen, the test takes the depth ``d`` from its own
count and loads the core's issued count, a few cycles later and long before
the last R beat, so that the raw delta is chosen against the threshold
``T`` and the weight ``w``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Raw delta
     - Class with depth ``d``
     - A design depth that is caught
   * - at
     - ``T + d * w``
     - low (weighted delta equal to ``T``)
     - ``d + 1`` or more
   * - under
     - ``T + (d - 1) * w``, or ``T - 1`` when ``d`` or ``w`` is 0
     - high
     - ``d - 1`` or less
   * - saturate
     - below ``d * w``
     - high (weighted delta 0)
     - none, the case is the saturation

Background traffic is made of 8-byte write misses, which fetch their lines
and later write them back but never classify, so the ``HCF`` count of
partition 0 must grow by exactly the number of probes that the test expects
high. A test reads it after a quiet spell and compares it with its own sum,
and the scoreboard compares it with the model.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test (``top_qdepth``)
     - What it drives
     - What it checks
   * - same_cycle_handshakes_at_a_miss_ar
     - in the first and last slice at once, two sets of dirty lines, then
       rounds of four to eight write misses and three probes in alternate
       modes, with a weight of 1, 3, 16, 64 or 255, random memory latency
       and jitter, interleaved beats, AR, AW and W backpressure and B delays
       of 2 to 30 cycles, until probes of both modes have met each relation,
       at most 80 rounds
     - ``HCF`` after every round, and probes of both modes whose AR
       handshake met an AW handshake, a taken last R beat and a taken B of
       their slice and an AR of the other slice in the same cycle (the
       last on builds with more than one slice)
   * - raw_above_and_weighted_below_the_threshold
     - weight 50, three write misses held in flight by a 300-cycle memory,
       then one probe of each mode and one with a raw delta of ``T + 400``
     - ``HCF`` after each probe: raw delta above ``T`` and weighted below it
       high, weighted delta equal to ``T`` low, a discount larger than the
       delta high, the raw-above probe low
   * - largest_depth_at_weight_255
     - weight 255, dirty sets for 16 evictions, memory AR and B held, then
       ``NUM_MSHRS - 16`` clean read misses followed by 16 misses that
       evict, from 31 cores, and once every write-back has its AW the ARs
       released one per cycle. Each core's count is then set from its
       deepest miss, alternately in mode at and under, with a 400-cycle
       memory.
     - the deepest AR meets ``NUM_MSHRS - 1 + 16`` requests in flight (79
       on max), the in-flight field reads ``NUM_MSHRS + 16``, ``HCF``
       against the test's sum over every miss
   * - write_back_in_flight_counts_in_depth
     - weight 40, a dirty eviction whose write waits for its W beats (W
       ready low), then one whose write waits for its B, each with a probe
       of each mode
     - depth 1 from the write-back alone, ``HCF`` after each probe
   * - dropped_responses_keep_the_depth
     - weight 30, an R beat with the ARID of a miss whose AR memory has not
       taken, a third R beat with ``rlast`` high right after the last beat of
       a read, and a B for a write-back whose W
       beats memory holds back, each followed by probes of both modes while
       the requests are in flight
     - ``HCF`` after each case, the write-back counted after the dropped B
   * - weight_written_around_a_last_r_beat
     - a write of ``QDEPTH_WEIGHT`` from 0 to 90 aimed at one cycle before,
       at and one cycle after the last R beat of a probe in mode under
       behind one write miss in flight, each offset tried up to six times
     - every offset reached, the probe high at the first two offsets and
       low at the third, ``HCF`` after each attempt
   * - issued_count_wraps_with_a_discount
     - weight 25, 400-cycle memory, four probes whose snapshot is 0xFFF0,
       so that the count wraps before the last R beat, each behind two write
       misses in flight
     - ``HCF`` after each probe, every probe met a depth of at least one
   * - reset_in_mid_traffic_then_miss_in_first_cycle
     - weight 255, four reads and four write misses in flight with a
       300-cycle memory, a reset of 8 cycles, and a probe in mode at offered
       from cycle 0 with a ``QDEPTH_WEIGHT`` write of 255 set up in cycle 0
     - the in-flight field before the reset shows the reads, the probe
       accepted in the first cycle the ports accept has depth 0 and is low
       cost, ``HCF`` 1 lower than it would be with any request left counted
   * - partition_scope_thresholds_diverge
     - partition scope, period 16, band 1 to 4, weight 100, cores 1 and 2
       at 4 instructions per cycle in partitions 1 and 2, 16 misses of core
       1 in bursts of eight and 16 of core 2 one at a time
     - ``SLICE_STATUS`` through ``THRESH_SELECT``: the deep partition below
       128 and the shallow one above it (both in controller 0 on min)
   * - in_flight_field_read_under_traffic
     - weight 8, rounds of write misses and reads in every slice with
       random memory latency, and 40 ``SLICE_STATUS`` reads per round of
       random slices
     - every read against the model, at least one value of 4 or more
   * - weight_zero_read_after_fill_hits
     - weight 0, a miss of a new line and a second read of the line aimed at
       one cycle before, at, and one and two cycles after the miss's last R
       beat, each offset tried up to six times, then ``NUM_WAYS + 2``
       misses into the set
     - every fill commits 4 cycles after its last R beat, as in release 1.3,
       a second read that commits after the fill hits, one commits in the
       cycle after the fill, ``HIT`` against the hits, the victims that
       follow the raised cost
   * - random_traffic_with_weights
     - random shapes from all 64 ``AxUSER`` values into two sets per slice,
       random core rates, some cores that stall on their misses, memory
       backpressure, and every 50 requests a random weight write and an
       in-flight field read, 1,500 requests (750 in CI, ``make soak`` at
       full length)
     - the scoreboard alone

``weight_zero_read_after_fill_hits`` is the test of review case 23 and
``dropped_responses_keep_the_depth`` that of review case 24 (design review
guide, section "Cost weighted by downstream queue depth").

Cover points
~~~~~~~~~~~~

The cases that need the pins of several cycles are found by the testbench.
``dv/tb/bw_llc_tb.sv`` holds a cover property on each bit of
``tb_qdepth_mark``, and ``top_qdepth`` sets a bit for one cycle when its own
count of the memory port shows the case. They are listed in section
"Coverage" with the others.

Results
~~~~~~~

At commit ``690e866``, ``make test JOBS=3 TESTS=dv/tests/test_top.py
BW_TB_BUILDS=default,min,odd,max BW_TB_MODULES=top_qdepth,top_perf`` passed
all 50 runs: the 12 tests of ``top_qdepth`` on default, min and odd, its
four tests on max, and the nine tests of ``top_perf`` on default. The
machine was shared, and the run took 23 minutes, most of it in the four
builds. The slowest ``top_qdepth`` test on default took about 3.5 minutes.

.. list-table:: Queue depth results on each build (``make test``, commit ``690e866``)
   :header-rows: 1

   * - Build
     - Deepest memory AR
     - In-flight field then
     - Same-cycle relations met by both probe modes after
     - Thresholds of the deep and shallow partition
   * - default
     - 63
     - 64
     - 5 rounds
     - 120 and 136
   * - min
     - 31
     - 32
     - 7 rounds
     - 128 (one controller)
   * - odd
     - 47
     - 48
     - 3 rounds
     - 120 and 136
   * - max
     - 79
     - 80
     - 5 rounds
     - not run

On every build the aimed weight write reached offsets -1, 0 and +1 from the
last R beat at its first attempt, the probe took the new weight at -1 and 0
and the old one at +1, every fill at weight zero committed 4 cycles after
its last R beat, and a second read of the line accepted in the cycle of that
beat or later hit. ``dv/coverage/report.py --partial`` on the data of the
run found every queue depth cover point of the table in section "Coverage"
hit in the run of its own test on every build that it is judged on.

.. list-table:: Performance with a queue depth weight of 16 (``make test``, ``top_perf``, default build, commit ``690e866``)
   :header-rows: 1

   * - Target
     - Weight 0
     - Weight 16
     - Target value
   * - Idle read-hit latency, worst port and slice
     - 10 cycles
     - 10 cycles
     - at most 12
   * - Read-hit throughput, 64-byte reads
     - 100.0%
     - 100.0%
     - at least 90%
   * - Streaming misses, worst slice
     - 87.0%
     - 87.0%
     - at least 85%

The first run at commit ``8b57029`` stopped every test with a nonzero depth
and weight at the cost unit's bound checker, which still compared the raw
delta with the threshold. Commit ``690e866`` compares the weighted delta.
The reference model now predicts the in-flight field of every
``SLICE_STATUS`` read, also at weight zero, so the modules that read that
register or depend on the classification were run again at the same commit.
``make test JOBS=3 TESTS=dv/tests/test_top.py BW_TB_BUILDS=default
BW_TB_MODULES=top_thresh,top_cost_cores,top_stray,top_reset,top_regs,top_cost,top_partition``
passed all 32 runs, the same command with ``BW_TB_BUILDS=min,odd``
passed all 54, and with ``BW_TB_BUILDS=mid,max`` all 28 runs of those
modules that the two suites hold. The model's own tests (``pytest
dv/model``) passed all 277. The other modules were not run again, and
``make soak`` was not run with ``random_traffic_with_weights``.

Not covered
~~~~~~~~~~~

* The depth that a test expects comes from the testbench's own count of the
  memory pins, written from the same rules as the model's. A probe checks
  its depth in one direction only (mode at catches a count that is too high,
  mode under one that is too low), and the two directions are checked on
  different misses.
* Classes are checked through ``HCF`` after a quiet spell, so a test that
  judges several probes together would pass if two of them were wrong in
  opposite directions. The scoreboard's victim checks would catch such a pair
  only once the costs that they wrote decide a victim.
* A miss that waits at admission behind the write-back entries of the
  largest-depth case is not tested, because every miss of that test is
  admitted before the last write-back entry is taken.
* A weight write in the cycle of a reset edge, and a reset in the cycle of a
  last R beat, are not aimed at.
* The mid build does not run ``top_qdepth``.
