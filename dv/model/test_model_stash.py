"""Stash writes: the decision at acceptance, the cost a stash leaves, counters and the commit record flag."""

import pytest

from model_defs import (
    LINE_ALL,
    MODE_FORCE_OFF,
    MODE_FORCE_ON,
    OP_FILL,
    OP_READ,
    OP_WRITE,
    OUT_FILL,
    OUT_HIT,
    OUT_MERGE,
    OUT_MISS,
    OUT_SELF_FILL,
    SRC_FULL,
    SRC_MEM,
    SRC_SELF,
    SRC_WBUF,
    hist_index,
    home_slice,
    stash_request,
)
from model_registers import REG_STASH_CNT_BASE, REG_STASH_ENABLE
from model_testkit import commit, commit_fields, fill, install, one_slice_model, play, read, write
from scoreboard import Scoreboard, ScoreboardError

IO = 0x20
STASH = 0x40
PARTIAL = 0xFF


def stash_user(cost, requester=3):
    return IO | STASH | cost << 7 | requester


def line_in_set(set_index, number, sets=16):
    return number * sets + set_index


def stash_write(line, cost, mask=LINE_ALL, data=0, **fields):
    return write(line, mask, data, io=1, stash=True, stash_cost=cost, **fields)


def way_of(model, line):
    slice_model = model.slices[0]
    return slice_model.set_ways(line)[slice_model.find_way(line)]


def test_stash_decided_from_user_bits_and_enable():
    assert stash_request(stash_user(2), True, 1) == (True, 2)
    assert stash_request(stash_user(0), True, 1) == (True, 0)
    assert stash_request(stash_user(3), True, 1) == (True, 3)

    # A core, a read, stashing disabled or no stash bit make an ordinary write
    assert stash_request(STASH | 3 << 7 | 4, True, 1) == (False, 0)
    assert stash_request(stash_user(3), False, 1) == (False, 0)
    assert stash_request(stash_user(3), True, 0) == (False, 0)
    assert stash_request(IO | 3 << 7, True, 1) == (False, 0)


@pytest.mark.parametrize("mode", [MODE_FORCE_ON, MODE_FORCE_OFF])
@pytest.mark.parametrize("cost", [0, 1, 2, 3])
def test_full_line_stash_miss_writes_stash_cost(cost, mode):
    model = one_slice_model()
    model.set_config({"mode": mode})
    line = 0x345
    decision = commit(model, stash_write(line, cost), 10, mshr_index=2)
    assert decision.outcome == OUT_MISS and decision.src == SRC_FULL
    assert model.slices[0].mshr_by_index[2].stash
    assert fill(model, 0, 2, 14) == (cost, None)
    assert way_of(model, line).cost == cost

    # The counter is read, not trained, and nothing is counted toward the period
    unit = model.slices[0].cost
    assert hist_index(line, 12) not in unit.history
    assert unit.period_count == 0 and unit.issued_sum == 0
    assert model.part_stashes[0] == 1


@pytest.mark.parametrize("cost", [0, 3])
def test_partial_stash_miss_from_memory_writes_stash_cost(cost):
    model = one_slice_model()
    model.set_config({"mode": MODE_FORCE_OFF})
    decision = commit(model, stash_write(0x346, cost, mask=PARTIAL, data=0x55), 10, mshr_index=0)
    assert decision.outcome == OUT_MISS and decision.src == SRC_MEM
    assert fill(model, 0, 0, 30)[0] == cost
    assert way_of(model, 0x346).cost == cost


def test_partial_stash_miss_from_write_back_buffer_writes_stash_cost():
    model = one_slice_model()
    victim = line_in_set(0, 7)
    for way in range(8):
        install(model, 0, 0, way, line_in_set(0, way), cost=0 if way == 7 else 3, dirty=way == 7, data=0xABCD << 64)

    # Evict the dirty line, then stash a partial write to it while its write-back is live
    commit(model, read(line_in_set(0, 9)), 10, mshr_index=0)
    fill(model, 0, 0, 40)
    decision = commit(model, stash_write(victim, 2, mask=PARTIAL, data=0x11), 41, mshr_index=1)
    assert decision.outcome == OUT_MISS and decision.src == SRC_WBUF
    assert fill(model, 0, 1, 44)[0] == 2
    assert way_of(model, victim).cost == 2
    line_data = model.slices[0].data[victim][0]
    assert line_data & 0xFF == 0x11 and line_data >> 64 & 0xFFFF == 0xABCD


def test_ordinary_write_miss_keeps_counter_cost():
    model = one_slice_model()
    commit(model, write(0x347, LINE_ALL, 0, io=1), 10, mshr_index=0)
    assert fill(model, 0, 0, 12)[0] == 1
    model.set_config({"mode": MODE_FORCE_OFF})
    commit(model, write(0x348, LINE_ALL, 0, io=1), 13, mshr_index=1)
    assert fill(model, 0, 1, 15)[0] == 1
    assert model.part_stashes[0] == 0


def test_stash_hit_and_self_fill_are_ordinary_writes():
    model = one_slice_model()
    install(model, 0, 0, 0, line_in_set(0, 0), cost=3)
    install(model, 0, 0, 1, line_in_set(0, 1), cost=1)

    # A whole-word hit raises the cost and never lowers a core's line to the stash cost
    decision = commit(model, stash_write(line_in_set(0, 0), 0, mask=0xFF, data=1), 10)
    assert decision.outcome == OUT_HIT
    assert way_of(model, line_in_set(0, 0)).cost == 3

    # A partial hit self-fills, keeps the raised cost and is not a stash fill
    decision = commit(model, stash_write(line_in_set(0, 1), 0, mask=0x0F, data=1), 11, mshr_index=4)
    assert decision.outcome == OUT_SELF_FILL and decision.src == SRC_SELF
    assert not model.slices[0].mshr_by_index[4].stash
    fill(model, 0, 4, 15)
    assert way_of(model, line_in_set(0, 1)).cost == 2
    assert model.part_stashes[0] == 0


def test_stash_merged_into_core_read_miss_keeps_learned_cost():
    model = one_slice_model()
    line = 0x349
    core_read = read(line, snapshot=1000)
    commit(model, core_read, 10, mshr_index=0)
    decision = commit(model, stash_write(line, 0, mask=0xFF, data=7), 11)
    assert decision.outcome == OUT_MERGE
    assert not model.slices[0].mshr_by_index[0].stash

    # A high-cost core miss trains the counter from 1 to 2 and writes 2, the stash cost 0 is ignored
    cost, high = fill(model, 0, 0, 40, now=1010)
    assert (cost, high) == (2, True)
    assert way_of(model, line).cost == 2
    assert core_read.expect_data & 0xFF == 7
    assert model.part_stashes[0] == 0


def test_stash_merged_into_core_self_fill_keeps_cost():
    model = one_slice_model()
    line = line_in_set(0, 2)
    install(model, 0, 0, 2, line, cost=1)
    commit(model, write(line, 0x0F, 1), 10, mshr_index=3)
    decision = commit(model, stash_write(line, 3, mask=0xF0, data=2), 11)
    assert decision.outcome == OUT_MERGE
    fill(model, 0, 3, 15)
    assert way_of(model, line).cost == 2


def test_read_merged_into_stash_miss_keeps_stash_cost():
    model = one_slice_model()
    line = 0x34A
    commit(model, stash_write(line, 3, mask=PARTIAL, data=0x99), 10, mshr_index=0)
    core_read = read(line, snapshot=1000)
    assert commit(model, core_read, 11).outcome == OUT_MERGE
    assert fill(model, 0, 0, 40, now=5000) == (3, None)
    assert way_of(model, line).cost == 3
    assert core_read.expect_data & 0xFF == 0x99
    assert model.slices[0].cost.period_count == 0


def test_victims_follow_the_stash_cost():
    model = one_slice_model()
    lines = [line_in_set(0, number) for number in range(8)]

    # Stash every way of a set, the one at cost 0 then goes first even when it is not at the start way
    for index, line in enumerate(lines):
        cost = 0 if index == 3 else 3
        commit(model, stash_write(line, cost), 10 + 2 * index, mshr_index=index)
        fill(model, 0, index, 11 + 2 * index)
    zero_way = model.slices[0].find_way(lines[3])
    decision = commit(model, read(line_in_set(0, 9)), 30, mshr_index=0)
    assert decision.outcome == OUT_MISS and decision.way == zero_way
    assert decision.victim_line == lines[3] and decision.evict == 1 and decision.decrement == 0


def test_stash_counter_by_partition():
    model = one_slice_model(parts=4)
    commit(model, stash_write(0x400, 1, part=2), 10, mshr_index=0)
    commit(model, stash_write(0x400, 1, part=3), 11)
    commit(model, stash_write(0x401, 1, mask=PARTIAL, part=3), 12, mshr_index=1)
    assert model.part_stashes[:4] == [0, 0, 1, 1]


def test_enable_register_and_counter_offsets():
    scoreboard = Scoreboard("odd")
    assert scoreboard.reg_read(0, REG_STASH_ENABLE) == 1
    assert scoreboard.reg_write(1, REG_STASH_ENABLE, 0xFFFFFFFE) is False
    assert scoreboard.reg_read(2, REG_STASH_ENABLE) == 0
    assert scoreboard.reg_read_error(3, REG_STASH_ENABLE) is False
    for part in range(16):
        for half in (0, 4):
            addr = REG_STASH_CNT_BASE + 8 * part + half
            assert scoreboard.reg_read_error(4, addr) is False
            assert scoreboard.reg_read(4, addr) == 0
            assert scoreboard.reg_write(4, addr, 1) is True
    assert scoreboard.reg_read_error(5, REG_STASH_CNT_BASE + 0x80) is True


LINE = 0x2C1
BASE = LINE << 6
ZERO_USERS = [0] * 32


def enable_stream(record_flags):
    """Two stashes around a write of STASH_ENABLE to 0 in cycle 100, which takes effect in cycle 102."""
    scoreboard = Scoreboard("min")
    scoreboard.reg_write(100, REG_STASH_ENABLE, 0)
    scoreboard.aw_accepted(101, 0, 0, BASE, 1, 5, 1, stash_user(2))
    scoreboard.aw_accepted(102, 0, 1, BASE + 64, 1, 5, 1, stash_user(2))
    for beat in range(4):
        scoreboard.w_beat(103 + beat, 0, 0x1234, 0xFFFFFFFF, beat % 2)
    for seq, flag in enumerate(record_flags):
        fields = commit_fields(OP_WRITE, OUT_MISS, LINE + seq, seq=seq, write=1, src=SRC_FULL, way=7 - seq,
                               mshr=seq, stash=flag)
        scoreboard.commit(110 + seq, 0, **fields)
    for seq, flag in enumerate(record_flags):
        scoreboard.commit(120 + seq, 0, **commit_fields(OP_FILL, OUT_FILL, LINE + seq, src=SRC_FULL,
                                                         way=7 - seq, mshr=seq, stash=int(seq == 0)))
    scoreboard.b_resp(130, 0, 0, 0)
    scoreboard.b_resp(131, 0, 1, 0)
    return scoreboard


def test_enable_seen_two_cycles_after_the_write():
    scoreboard = enable_stream([1, 0])
    stats = scoreboard.finish(140)
    assert stats["stashes_accepted"] == 1
    assert scoreboard.model.part_stashes[0] == 1


@pytest.mark.parametrize("flags", [[0, 0], [1, 1]])
def test_record_flag_that_follows_the_design_is_caught(flags):
    with pytest.raises(ScoreboardError, match="stash"):
        enable_stream(flags).finish(140)


def test_stash_flag_on_a_read_or_core_write_is_caught():
    stream = [
        (1, "ar_accepted", dict(port=0, id=1, addr=BASE, len=1, size=5, burst=1, user=0)),
        (4, "commit", dict(slice=0, **commit_fields(OP_READ, OUT_MISS, LINE, src=SRC_MEM, way=7, stash=1))),
    ]
    with pytest.raises(ScoreboardError, match="stash"):
        play("min", stream, 50)

    # A core's stash bit and cost make an ordinary write
    scoreboard = Scoreboard("min")
    scoreboard.aw_accepted(1, 0, 0, BASE, 1, 5, 1, STASH | 3 << 7 | 4)
    assert home_slice(LINE, 1) == 0
    scoreboard.w_beat(2, 0, 0, 0xFFFFFFFF)
    scoreboard.w_beat(3, 0, 0, 0xFFFFFFFF, 1)
    scoreboard.commit(5, 0, **commit_fields(OP_WRITE, OUT_MISS, LINE, write=1, src=SRC_FULL, way=7, stash=1))
    with pytest.raises(ScoreboardError, match="stash"):
        scoreboard.finish(6)
