"""Maintenance ops in the model and the scoreboard."""

import pytest

from model_defs import OP_MAINT, OP_READ, OUT_MAINT, OUT_MISS, OUT_REPLAY, SRC_MEM
from model_maint import (
    OP_CLEAN,
    OP_CLEAN_INVALIDATE,
    OP_INVALIDATE,
    REG_MAINT_ADDR_LO,
    REG_MAINT_CMD,
    REG_MAINT_END_LO,
    REG_MAINT_STATUS,
    SCOPE_ALL,
    SCOPE_PART,
    SCOPE_RANGE,
    command,
)
from model_testkit import commit_fields, install
from scoreboard import Scoreboard, ScoreboardError

START = 300
SETS = 16


def board(parts=4):
    scoreboard = Scoreboard({"slices": 1, "ways": 8, "sets": SETS, "mshrs": 16, "parts": parts,
                             "hist_entries": 4096})
    scoreboard.reset(0)
    scoreboard.init_seen = True
    return scoreboard


def line_of(set_index, tag):
    return tag * SETS + set_index


def maint(scoreboard, cycle, key, outcome=OUT_MAINT, src=1, evict=0, way=0):
    scoreboard.commit(cycle, 0, **commit_fields(OP_MAINT, outcome, key, src=src, evict=evict, way=way))


def set_key(set_index, start=0):
    return start << 4 | set_index


def walk(scoreboard, cycle, special=None, sets=range(SETS)):
    """Commit the ops of a set walk: (evict, way, start way) for the sets in ``special``, one empty op elsewhere."""
    special = special or {}
    for set_index in sets:
        for evict, way, start in special.get(set_index, [(0, 0, 0)]):
            maint(scoreboard, cycle, set_index | start << 4, evict=evict, way=way)
            cycle += 1
    return cycle


def write_back(scoreboard, cycle, line, awid):
    scoreboard.mem_aw(cycle, 0, awid, line * 64, 1, 5, 1)
    entry = next(entry for entry in scoreboard.model.evictions[0] if entry.line == line)
    scoreboard.mem_w(cycle + 1, 0, entry.data & ((1 << 256) - 1), 0xFFFFFFFF, 0)
    scoreboard.mem_w(cycle + 2, 0, entry.data >> 256, 0xFFFFFFFF, 1)
    scoreboard.mem_b(cycle + 6, 0, awid, 0)
    return cycle + 7


def test_set_op_groups_by_partition_and_writes_back_the_lowest_dirty_way():
    scoreboard = board()
    model = scoreboard.model
    lines = [line_of(3, tag) for tag in range(1, 6)]
    install(model, 0, 3, 1, lines[0], part=2, dirty=False, data=11)
    install(model, 0, 3, 2, lines[1], part=1, dirty=True, data=22)
    install(model, 0, 3, 4, lines[2], part=2, dirty=True, data=33)
    install(model, 0, 3, 5, lines[3], part=2, dirty=True, data=44)
    install(model, 0, 3, 7, lines[4], part=1, dirty=False, data=55)
    assert scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_ALL)) is False

    # Lead way 1 (partition 2) drops way 1 and writes back way 4, then way 2 leads, then way 5 is left
    cycle = walk(scoreboard, START + 4, {3: [(1, 4, 0), (1, 2, 2), (1, 5, 3)]})
    for awid, line in enumerate((lines[2], lines[1], lines[3])):
        cycle = write_back(scoreboard, cycle, line, awid)
    assert scoreboard.expected_counters()["occupancy"][:3] == [0, 0, 0]
    scoreboard.maint_done(cycle + 1, "irq")
    stats = scoreboard.finish(cycle + 2)
    assert stats["maint_again"] == 2
    assert scoreboard.reg_read(cycle + 10, REG_MAINT_STATUS) == 0x2


def test_clean_acts_on_the_lead_way_only_and_keeps_it_valid():
    scoreboard = board()
    model = scoreboard.model
    install(model, 0, 5, 0, line_of(5, 1), part=0, dirty=True, data=1)
    install(model, 0, 5, 6, line_of(5, 2), part=0, dirty=True, data=2)
    scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_PART, 0))
    with pytest.raises(ScoreboardError, match="maintenance commit mismatch"):
        cycle = walk(scoreboard, START + 4, {5: [(1, 0, 0), (1, 0, 1)]})
        scoreboard.finish(cycle + 2)


def test_invalidate_drops_dirty_data_without_a_write_back():
    scoreboard = board()
    model = scoreboard.model
    install(model, 0, 2, 3, line_of(2, 7), part=1, dirty=True, data=9)
    install(model, 0, 2, 4, line_of(2, 8), part=1, dirty=False, data=9)
    scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_INVALIDATE, SCOPE_PART, 1))
    cycle = walk(scoreboard, START + 4, {2: [(0, 3, 0)]})
    scoreboard.maint_done(cycle + 2, "irq")
    scoreboard.finish(cycle + 3)
    assert not model.slices[0].data and model.evictions[0] == []


def test_line_op_replays_on_a_live_miss_and_holds_line_order():
    scoreboard = board()
    line = line_of(6, 9)
    scoreboard.reg_write(START - 20, REG_MAINT_ADDR_LO, line * 64)
    scoreboard.reg_write(START - 18, REG_MAINT_END_LO, line * 64)
    scoreboard.issued(START, [0] * 32)
    scoreboard.ar_accepted(START, 0, 1, line * 64, 1, 5, 1, 0)
    scoreboard.commit(START + 3, 0, **commit_fields(OP_READ, OUT_MISS, line, src=SRC_MEM, way=7, mshr=0))
    scoreboard.reg_write(START + 4, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_RANGE))
    assert scoreboard.reg_write(START + 5, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL)) is True
    maint(scoreboard, START + 8, line, outcome=OUT_REPLAY, src=0)
    with pytest.raises(ScoreboardError, match="missing maintenance replay"):
        maint(scoreboard, START + 9, line, src=0)
        scoreboard.finish(START + 10)


def test_done_before_the_b_of_an_evicted_line_is_caught():
    scoreboard = board()
    model = scoreboard.model
    install(model, 0, 1, 2, line_of(1, 4), dirty=True, data=5)
    scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL))
    cycle = walk(scoreboard, START + 4, {1: [(1, 2, 0)]})
    scoreboard.mem_aw(cycle + 2, 0, 0, line_of(1, 4) * 64, 1, 5, 1)
    assert scoreboard.reg_read(cycle + 4, REG_MAINT_STATUS) == 0x1
    scoreboard.maint_done(cycle + 5, "irq")
    with pytest.raises(ScoreboardError, match="maintenance done too early"):
        scoreboard.finish(cycle + 6)


def test_start_is_refused_before_initialization_and_for_bad_commands():
    scoreboard = board()
    assert scoreboard.reg_write(1, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL)) is True
    assert scoreboard.reg_write(START, REG_MAINT_CMD, 0) is True
    assert scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, 3)) is True
    assert scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_PART, 4)) is True
    scoreboard.reg_write(START, REG_MAINT_ADDR_LO, 0x1000)
    scoreboard.reg_write(START, REG_MAINT_END_LO, 0x0FC0)
    assert scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_RANGE)) is True
    assert scoreboard.reg_read(START + 2, REG_MAINT_CMD) == 0
    scoreboard.finish(START + 4)


def test_waiting_set_op_fences_its_set():
    scoreboard = board()
    miss_line, resident = line_of(6, 9), line_of(6, 10)
    install(scoreboard.model, 0, 6, 2, resident, data=3)
    scoreboard.issued(START, [0] * 32)
    scoreboard.ar_accepted(START, 0, 1, miss_line * 64, 1, 5, 1, 0)
    scoreboard.commit(START + 3, 0, **commit_fields(OP_READ, OUT_MISS, miss_line, src=SRC_MEM, way=7, mshr=0))
    scoreboard.reg_write(START + 4, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL))
    cycle = START + 8
    for set_index in range(6):
        maint(scoreboard, cycle + set_index, set_index)
    cycle += 6
    maint(scoreboard, cycle, 6, outcome=OUT_REPLAY)
    scoreboard.issued(cycle + 1, [0] * 32)
    scoreboard.ar_accepted(cycle + 1, 1, 2, resident * 64, 1, 5, 1, 0)
    with pytest.raises(ScoreboardError, match="missing replay"):
        scoreboard.commit(cycle + 4, 0, **commit_fields(OP_READ, 0, resident, port=1, way=2))
        scoreboard.finish(cycle + 6)


def test_re_entry_starts_above_the_lead_way_and_skips_ways_dirtied_below():
    scoreboard = board()
    model = scoreboard.model
    install(model, 0, 4, 1, line_of(4, 1), dirty=True, data=1)
    install(model, 0, 4, 3, line_of(4, 2), dirty=True, data=2)
    scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL))
    cycle = walk(scoreboard, START + 4, {4: [(1, 1, 0)]}, sets=range(5))

    # Dirty way 1 again before the re-entry, which must leave it alone
    scoreboard._flush()
    model.slices[0].set_ways(4)[1].dirty = True
    cycle = walk(scoreboard, cycle, {4: [(1, 3, 2)]}, sets=[4])
    cycle = walk(scoreboard, cycle, sets=range(5, SETS))
    assert model.slices[0].set_ways(4)[1].dirty
    cycle = write_back(scoreboard, cycle, line_of(4, 1), 0)
    cycle = write_back(scoreboard, cycle, line_of(4, 2), 1)
    scoreboard.maint_done(cycle + 1, "irq")
    assert scoreboard.finish(cycle + 2)["maint_again"] == 1


def test_re_entry_with_the_wrong_start_way_is_caught():
    scoreboard = board()
    model = scoreboard.model
    install(model, 0, 4, 1, line_of(4, 1), dirty=True, data=1)
    install(model, 0, 4, 3, line_of(4, 2), dirty=True, data=2)
    scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL))
    with pytest.raises(ScoreboardError, match="wrong start way"):
        cycle = walk(scoreboard, START + 4, {4: [(1, 1, 0), (1, 3, 0)]}, sets=range(5))
        scoreboard.finish(cycle + 1)


def fenced_set(scoreboard):
    """Make a way of set 6 pending and let the set op of a clean of all wait on it."""
    line = line_of(6, 9)
    scoreboard.issued(START, [0] * 32)
    scoreboard.ar_accepted(START, 0, 1, line * 64, 1, 5, 1, 0)
    scoreboard.commit(START + 3, 0, **commit_fields(OP_READ, OUT_MISS, line, src=SRC_MEM, way=7, mshr=0))
    scoreboard.reg_write(START + 4, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL))
    cycle = walk(scoreboard, START + 8, sets=range(6))
    maint(scoreboard, cycle, set_key(6), outcome=OUT_REPLAY)
    return cycle + 1


def test_waiting_set_op_fences_reads_of_its_set():
    scoreboard = board()
    cycle = fenced_set(scoreboard)
    other = line_of(6, 10)
    scoreboard.issued(cycle, [0] * 32)
    scoreboard.ar_accepted(cycle, 0, 2, other * 64, 1, 5, 1, 0)
    scoreboard.commit(cycle + 3, 0, **commit_fields(OP_READ, OUT_REPLAY, other, seq=1))
    scoreboard._flush()
    assert scoreboard.stats["replays_line_order"] == 1


def test_fence_does_not_reach_other_sets():
    scoreboard = board()
    cycle = fenced_set(scoreboard)
    other = line_of(7, 10)
    scoreboard.issued(cycle, [0] * 32)
    scoreboard.ar_accepted(cycle, 0, 2, other * 64, 1, 5, 1, 0)
    scoreboard.commit(cycle + 3, 0, **commit_fields(OP_READ, OUT_MISS, other, seq=1, src=SRC_MEM, way=6, mshr=1))
    scoreboard._flush()
    assert scoreboard.stats["replays_line_order"] == 0


def test_write_back_of_a_line_with_a_bad_word_counts_it_and_poisons_it():
    scoreboard = board()
    model = scoreboard.model
    line = line_of(1, 4)
    install(model, 0, 1, 2, line, dirty=True, data=5)
    model.ecc.inject_data(0, 1, 2, 3, 1 << 4 | 1 << 40)
    model.ecc.inject_data(0, 1, 2, 6, 1 << 12)
    scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_ALL))
    walk(scoreboard, START + 4, {1: [(1, 2, 0)]})
    entry = next(entry for entry in model.evictions[0] if entry.line == line)
    assert entry.poison == 1 << 3
    log = scoreboard.expected_error_log()
    assert (log["err_corr_count"], log["err_uncorr_count"]) == (1, 1)
    assert log["err_first_loc"] == 1 | 2 << 16 | 3 << 20


def test_set_op_handles_a_tag_error_of_its_set_before_it_acts():
    scoreboard = board()
    model = scoreboard.model
    dirty, clean = line_of(6, 1), line_of(6, 2)
    install(model, 0, 6, 0, dirty, dirty=True, data=66)
    install(model, 0, 6, 3, clean, data=77)
    model.ecc.inject_tag(0, 6, 3, 1 << 4)
    model.ecc.inject_tag(0, 6, 0, 1 << 1 | 1 << 9)
    assert scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL)) is False

    # The op of set 6 replays once per bad way: the dirty way is dropped, the clean one corrected
    cycle = walk(scoreboard, START + 4, sets=range(6))
    maint(scoreboard, cycle, set_key(6), outcome=OUT_REPLAY)
    maint(scoreboard, cycle + 10, set_key(6), outcome=OUT_REPLAY)
    maint(scoreboard, cycle + 20, set_key(6))
    cycle = walk(scoreboard, cycle + 21, sets=range(7, SETS))
    log = scoreboard.expected_error_log(cycle + 1)
    assert (log["tag_corr_count"], log["tag_uncorr_count"]) == (1, 1)
    assert not model.evictions[0]

    # A further replay of a set op after the errors are handled has no cause
    scoreboard = board()
    install(scoreboard.model, 0, 6, 0, dirty, dirty=True, data=66)
    assert scoreboard.reg_write(START, REG_MAINT_CMD, command(OP_CLEAN, SCOPE_ALL)) is False
    cycle = walk(scoreboard, START + 4, sets=range(6))
    with pytest.raises(ScoreboardError, match="maintenance replay without a cause"):
        maint(scoreboard, cycle, set_key(6), outcome=OUT_REPLAY)
        scoreboard.expected_error_log(cycle + 1)
