# Reference model and scoreboard test plan rows

The reference model in `dv/model` computes every outcome, victim, eviction, fetch and read value from the commit order, and the scoreboard checks the commit order against what is seen at the ports. The rows below are proposed for the test plan. Every test runs with `python3 -m pytest dv/model` in about five seconds and needs no simulator.

## Model tests

| test | checks |
|---|---|
| `test_model_defs.py::test_home_slice_cases` | Home slice of hand-worked lines for 1, 3, 5, 7 and 8 slices, including the two-bit top piece of fold8 |
| `test_model_defs.py::test_home_slice_spread` | Home slice equals `(fold8(line) * slices) >> 8` for 8,000 random lines at every slice count from 1 to 8, and no slice gets less than 80% of its share |
| `test_model_defs.py::test_history_index_*` | History index for 12 to 16 index bits, with a zero-extended last piece |
| `test_model_defs.py::test_lfsr_*` | First LFSR steps from 16'hACE1, a period of 65,535, and the start way `(lfsr[7:0] * ways) >> 8` for 8 to 16 ways |
| `test_model_defs.py::test_burst_shapes` | Supported and unsupported INCR, WRAP and FIXED bursts with their byte lanes |
| `test_model_defs.py::test_commit_pack_round_trip` | Field order of the packed commit record |
| `test_model_replacement.py::test_invalid_ways_first_from_the_lfsr_start` | Invalid ways are taken first, from the LFSR start way, and the LFSR advances once per allocation |
| `test_model_replacement.py::test_all_at_cost_three_while_a_hit_raises_one` | Requirements corner case: every eligible way at cost 3 while a hit raises one, then a miss decrements all by 3 and takes the start way |
| `test_model_replacement.py::test_decrement_by_the_eligible_minimum` | Ageing by the eligible minimum when no way is at cost 0 |
| `test_model_replacement.py::test_shrunk_mask_keeps_lines_resident` | Requirements corner case: lines outside a shrunk mask stay resident and hit, and a miss picks and ages only ways inside the mask |
| `test_model_replacement.py::test_no_eligible_way_replays_without_advancing` | A mask whose ways are all pending replays and leaves the LFSR alone |
| `test_model_replacement.py::test_lfsr_moves_only_on_allocation` | Hits, whole-word write hits and self-fills leave the LFSR alone, a full-line write miss advances it |
| `test_model_mshr.py::test_four_read_targets_then_replay` | Four read targets per miss entry counting the allocating read, a fifth read replays, writes still merge before it, a later write waits behind it by line order |
| `test_model_mshr.py::test_write_target_count_leaves_four_reads` | A write that allocates takes no read target, so four reads merge |
| `test_model_mshr.py::test_read_targets_see_every_merge_before_the_fill` | Every read target returns the line as the fill leaves it, with writes merged after the read, and no write after the fill |
| `test_model_mshr.py::test_read_target_error_uses_the_filled_line` | A merged write that covers a poisoned word clears SLVERR for a read target of that word |
| `test_model_mshr.py::test_empty_strobe_write_*` | A write with all strobes low allocates and fetches on a miss, merges, and on a hit raises the cost and marks the line dirty, with no byte changed |
| `test_model_mshr.py::test_full_line_write_ignores_a_matching_write_back` | A full-line write miss never fetches, even with a matching write-back entry |
| `test_model_mshr.py::test_counters_take_self_fills_as_hits_and_merges_as_misses` | Partition counters count a self-fill as a hit and a merge as a miss, and skip replays |
| `test_model_mshr.py::test_partial_word_write_hit_self_fills` | A self-fill keeps cost and partition, raises the cost once, and takes later merges |
| `test_model_mshr.py::test_write_back_window` | Requirements corner case: a miss to a line in the write-back buffer reads the buffer from one cycle after the eviction until one cycle after the B |
| `test_model_mshr.py::test_memory_error_poisons_its_beat` | A memory read error poisons four words, a covering write clears one, and the poison follows the line into a write-back |
| `test_model_cost.py::test_history_counter_steps_and_saturates` | LACS steps D, E1, E2 and F (Section IV), counter saturation at 0 and 3 |
| `test_model_cost.py::test_threshold_is_strict_and_count_wraps` | A count equal to the threshold is low cost, and the issued count wraps modulo 2^16 |
| `test_model_cost.py::test_period_end_steps_up_two_cycles_later` | Requirements corner case: a period ends on a fill, the fill in the next cycle uses the old threshold and counts toward the new period |
| `test_model_cost.py::test_step_is_clamped_to_the_limits` | The threshold step is clamped at both limits and does not wrap below zero |
| `test_model_cost.py::test_cs_turns_off_on_a_jump_and_back_on` | LACS optimization 2: CS turns off on a jump of the period average, fills take cost 1, learning continues |
| `test_model_cost.py::test_io_misses_use_the_register_class` | I/O misses move the counter by the register class and are not counted |
| `test_model_registers.py::*` | Reset values, the BUILD word, refused writes (PSLVERR), unmapped and unaligned offsets, byte strobes, the two-cycle effect delay, the partition lookup at acceptance, SLICE_STATUS two cycles after a limit write, and partition counters read after traffic has stopped |

## Scoreboard tests

| test | checks |
|---|---|
| `test_scoreboard_stream.py::test_clean_stream_passes` | A synthetic design stream of 1,000 bursts on every build passes. Its read data comes from a flat image written in commit order (read targets of a miss take the image at the fill commit), so it checks the model's data path independently. Its replays follow the model's own line-order rule, so that rule is not checked independently here |
| `test_scoreboard_stream.py::test_clean_stream_reaches_every_source` | The stream reaches merges, buffer fills, full-line writes, replays and write-backs |
| `test_scoreboard_stream.py::test_hot_lines_reach_every_replay_cause` | Three hot lines and slow memory reach fifth-target replays and line-order replays, among them replays behind an op that committed in the cycle just ahead |
| `test_scoreboard_stream.py::test_stream_with_register_writes` | Random register writes during traffic (period, limits, band, mode, way masks, partition map, threshold, I/O class), with refused writes predicted and several period ends per run |
| `test_scoreboard_stream.py::test_long_stream_is_fast` | 10,000 bursts on the default build |
| `test_scoreboard_stream.py::test_deliberate_stream_bugs_are_caught` | Deliberate test bugs, each applied to a copy of the stream, must be caught (see below) |
| `test_scoreboard_replays.py::*` | Line-order replays by the exact rule: an op that commits in the cycle just ahead still holds the line, one that committed two cycles ahead does not, replayed ops commit in the order of their first replay, and the tolerant mode (`strict_replays=False`) accepts both neighbours of the boundary |
| `test_scoreboard_directed.py::*` | A memory read error answers SLVERR only to reads that cover the failing beat, poisoned words are written back with WSTRB low, and a request accepted during the reset walk is an error |
| `test_order_bug.py::test_deliberate_bug_swapped_same_id_writes_fail` | Deliberate test bug: two same-ID writes to one line commit swapped, and the scoreboard must fail |

The deliberate test bugs live only in the synthetic stream. None of them is a switch in the model or the scoreboard.

| deliberate test bug | expected failure |
|---|---|
| Two same-ID writes to one line commit swapped | same-ID requests to one line committed out of acceptance order |
| One R data byte flipped | R data mismatch |
| Commit record names the wrong victim way | commit mismatch (way) |
| One B dropped | B response missing |
| One write-back data bit flipped | write-back data mismatch |
| B sent in the cycle of its commit | B before the write committed |
| A hit reported as a replay | replay without a cause |
| A miss that must take the write-back buffer reports a memory fetch | commit mismatch (src) |
| Two memory fills commit against the order of their last beats | memory fills committed out of last-beat order |
| A write-back starts before the older write-back of its line got B | write-back issued before an older one of its line got B |
| A merged read answered with the line as it stood when the read merged | R data mismatch |
| An op commits while a replayed op of its line still holds the line | missing replay |

## Not covered by these tests

Maintenance operations, tag and data ECC errors injected in the RAMs, the error log and the interrupt are not modelled, so the scoreboard reports a maintenance commit as an error and reads of the interrupt and error registers are not predicted. Partition counters are predicted only when no slice has committed for 12 cycles, because the cycle in which a slice reports an event is not specified. The synthetic stream injects no memory errors, because its flat image cannot stand for lost poisoned data. Memory errors are covered by the model tests and one directed stream only. Replays for a corrected tag error are not modelled, so with `strict_replays` on such a replay is reported as a replay without a cause. The model answers the read that allocated a miss entry like the reads that merged into it, with the line as the fill leaves it, because the fill answers every read target. For a merge the scoreboard compares only `mshr`, and it does not compare `tag_entry` with the reorder entry, which is not visible at the ports.
