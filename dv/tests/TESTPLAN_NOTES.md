# Proposed test plan rows: top-level tests

Every test runs through `dv/tests/test_top.py` (one simulator run per test, one build per build name, seed 1, random initial state). The expected values come from the flat-memory check of the testbench (every read returns the newest committed write or the memory pattern, with bytes of overlapping writes allowed either value) and from the scoreboard of the reference model, which checks every port and commit record.

| Test (module.test) | Builds | What it drives | What it checks |
|---|---|---|---|
| top_basic.smoke_every_port_and_slice | all | one line per port and slice, written then read from another port | data, responses, commit and port bookkeeping |
| top_basic.random_mix_with_backpressure | all | reads and writes of random supported shapes into two sets per slice, more lines than ways, random memory latency, AR/AW/W backpressure on memory, random R/B ready | data, order per ID, watchdog 4,000 cycles |
| top_basic.cocotbext_masters_on_every_port | all | cocotbext-axi AxiMaster on each slave port, writes and reads inside a line | passive monitors rebuild every request from the pins |
| top_bursts.supported_shapes_read_and_write | default, min | one random offset for each of the 150 (length, size, burst) classes that fit a line, written, read with the same shape and as a full line; writes with all strobes low | data per byte lane |
| top_bursts.every_offset_of_every_shape | default, min | all 5,090 supported (offset, length, size, burst) shapes, alternately written and read, on resident lines | data per byte lane |
| top_bursts.unsupported_bursts_answer_slverr | default, min | 60 shapes drawn from the 1,063 unsupported ones over every AxSIZE, burst type and lengths 1 to 256, as read and write between same-ID supported requests | SLVERR, ARLEN+1 zero-data beats, every W beat taken, order of the ID kept |
| top_bursts.exclusive_access_answered_okay | default, min | AxLOCK set on reads and writes | OKAY |
| top_order.same_id_over_slices_keeps_order | all | one ID per port over lines of every slice, random memory latency with interleaved R | R and B order per ID, data |
| top_order.different_ids_complete_out_of_order | all | a miss followed by hits with other IDs | completes (order free; figure logged) |
| top_order.stalled_port_does_not_block_others | all | R and B ready of port 0 low for 3,000 cycles | every request on ports 1 to 3 completes during the stall |
| top_regs.reset_values_and_write_back | default, min | reads of every configuration register, writes, PSTRB | reset values, BUILD fields, absent slices and partitions read zero |
| top_regs.refused_writes_answer_pslverr | default, min | limits and band inverted, PERIOD 3 and 17, mode 3, partition beyond NUM_PARTS, empty mask, read-only, unmapped and unaligned offsets, maintenance registers | PSLVERR and unchanged value |
| top_regs.threshold_readback_follows_limits | default, min | limit writes, THRESH_INIT | SLICE_STATUS threshold clamped at once in every slice |
| top_reset.reset_in_mid_traffic | all | three resets with about 150 requests in flight, AR and AW held valid during reset, a read, a write and an APB read presented in the first cycle after reset | no handshake in reset, nothing accepted before INIT_STATUS, APB answered at once, data after reset |
| top_partition.victims_stay_inside_masks | default, min, odd, mid | ways split between partitions, requesters spread, misses into few sets | every allocation in the commit record lies inside the mask |
| top_partition.shrunk_mask_keeps_lines_resident | default, min, odd, mid | fill a set, shrink the mask to way 0 | every resident line still hits, new misses take way 0 only |
| top_partition.counters_with_every_slice_hitting_one_partition | default, min, odd, mid | misses then hits on all slices for one partition | HIT, MISS, HCF and OCCUPANCY steps |
| top_cost.threshold_steps_down_to_lower_limit | default, min | period 16, frozen issued counts | threshold -8 per period down to 16, stops there, other slices at 128 |
| top_cost.threshold_steps_up_to_upper_limit | default, min | counts rising 40 per cycle | threshold +8 per period up to 192, stops there |
| top_cost.limit_write_in_mid_period | default, min | lower limit raised and restored in mid-period | live clamp at once, step from the live value |
| top_cost.cs_state_in_auto_and_forced_modes | default, min | averages equal, jumping, equal again; forced modes | CS state per period, forced override, learning continues |
| top_cost.issued_count_wraps_during_long_miss | default, min | snapshot 0xFFF0, count 0x0010 when the fill arrives, 400-cycle memory | misses classified high cost (threshold steps down) |
| top_cost.io_misses_do_not_count | default, min | I/O read misses with IO_COST 1 | no period end from I/O misses |
| top_cost.period_boundary_under_streaming_fills | default, min | back-to-back fills across many period ends, mixed rates, cores that stall on their misses | scoreboard (classification, history, victims), threshold in its limits |
| top_review.same_line_back_to_back | all | miss, read, write and read of one line in one cycle on four ports | data, one MSHR per line (scoreboard) |
| top_review.read_of_line_in_write_back_buffer | all | dirty set, misses into it while memory refuses writes for 600 cycles, reads of the evicted lines | data from the buffer, not stale memory |
| top_review.write_merged_just_before_fill | all | writes to a missing line at 30 offsets around its fill | the write is not lost |
| top_review.four_targets_then_partial_write | all | four merged reads, a fifth, a partial-word write, a read | data, replay of the fifth target |
| top_review.one_way_mask_with_every_mshr_busy | all | one-way mask, twice as many misses as MSHRs | completion within the watchdog, data |
| top_review.all_ways_at_cost_three_while_hit_raises_one | all | a set at cost 3, a miss and a hit on the set in one cycle | scoreboard victim choice |
| top_review.write_back_errors_are_logged | all | a dirty line evicted into a memory error response, then a line with poisoned words evicted (one-way mask forces the victim) | ERR_STATUS, WB_ERR_ADDR, IRQ_STATUS and `irq`, W1C clearing, WSTRB low for poisoned words, clean read back |
| top_review.memory_read_error_poisons_words | all | memory error on the first beat of a fill, then a partial write | SLVERR for reads that cover the poisoned words, OKAY for the clean half |
| top_perf.idle_read_hit_latency | default | one resident line per slice read alone from every port | AR handshake to first R beat at most 12 cycles |
| top_perf.read_hit_throughput_64_byte | default | 2,048 resident lines, 1,500 random 64-byte reads per port | R beats at least 90% of 4 per cycle |
| top_perf.read_hit_throughput_single_beat | default | as above with 32-byte reads | at least 90% |
| top_perf.streaming_misses_every_slice | default | 600 new lines per slice, one slice at a time, 100-cycle memory | memory R beats at least 85% of one per cycle |

Every test also checks, on every cycle, that a valid that met a low ready stays high with the same payload (slave R and B, memory AR, AW and W), that no slave port takes AR or AW during reset, and that the run makes progress: a test fails when no request, response or non-replay commit happens for its stated number of cycles while work is outstanding.

Not covered at the ports yet: maintenance (not built; its registers are checked for PSLVERR), tag and data ECC errors inside the arrays (they need error injection into the RAM models), the uncorrectable-error log, and the design-review cases on maintenance (done while the write channel stalls, start before initialization).
