"""Slice unit tests for maintenance ops."""

import os
import random

import cocotb

from slice_env import (
    EVT_FIELDS, FILTER_ALL, FILTER_PART, FILTER_RANGE, MAINT_CLEAN, MAINT_CLEAN_INV, MAINT_INV,
    OP_FILL, OP_MAINT, OP_READ, OP_WRITE, OUT_MAINT, OUT_MISS, OUT_REPLAY, OUTCOME_NAMES, SRC_MEM,
    SRC_WBUF, SliceEnv, unpack,
)

FULL = (1 << 64) - 1
OP_NAMES = {MAINT_CLEAN: "clean", MAINT_INV: "invalidate", MAINT_CLEAN_INV: "clean-invalidate"}


def line_in_set(env, set_index, index):
    return set_index + (index + 1) * env.num_sets


def random_data(rng):
    return bytearray(rng.getrandbits(8) for _ in range(64))


def maint_commits(env, start=0, set_walk=None):
    return [c for c in env.commits[start:] if c["kind"] == OP_MAINT
            and (set_walk is None or c["src"] == set_walk)]


def names(commits):
    return [OUTCOME_NAMES[c["outcome"]] for c in commits]


def set_walk_wakes(env, start=0):
    """Count set-walk replays, and fail one that was not woken by a fill of its own set.

    A set walk replays once when it first finds a pending way, and after that only when a fill of its set
    has committed since its last replay. Returns the number of set-walk replays.
    """
    waiting = {}
    replays = 0
    for commit in env.commits[start:]:
        set_index = commit["line"] % env.num_sets
        if commit["kind"] == OP_FILL:
            for key, state in waiting.items():
                if key % env.num_sets == set_index:
                    state["filled"] = True
            continue
        if commit["kind"] != OP_MAINT or commit["src"] != 1:
            continue
        key = commit["line"]
        if commit["outcome"] != OUT_REPLAY:
            waiting.pop(key, None)
            continue
        replays += 1
        state = waiting.get(key)
        if state is not None and not state["filled"]:
            raise AssertionError(f"set walk of set {set_index} (line field {key:#x}) replayed in cycle "
                                 f"{commit['cycle']} without a fill of its set since its replay in cycle "
                                 f"{state['cycle']}")
        waiting[key] = {"cycle": commit["cycle"], "filled": False}
    return replays


def lines_in(env, set_index):
    return [line for (s, _), line in env.occupant.items() if s == set_index]


async def fill_set(env, rng, set_index, count, parts=(0,), dirty_every=2, first=0):
    """Bring count lines into a set, every dirty_every-th of them dirty, partitions in turn."""
    lines = []
    for index in range(count):
        line = line_in_set(env, set_index, first + index)
        part = parts[index % len(parts)]
        if dirty_every and index % dirty_every == 0:
            env.write(index % 4, line, random_data(rng), mask=rng.choice([FULL, 0xFF, 0xF0F0]),
                      part=part)
        else:
            env.read(index % 4, line, part=part)
        lines.append(line)
    await env.wait_idle()
    return lines


async def read_back(env, lines):
    for index, line in enumerate(lines):
        env.read(index % 4, line)
    await env.wait_idle()


def check_scope_done(env, sets, op):
    """After an operation no line in scope is dirty, or none is left for the invalidating ones."""
    for (set_index, way), line in env.occupant.items():
        if set_index not in sets:
            continue
        if not env._maint_in_scope(line, env.occupant_part.get((set_index, way), 0), way):
            continue
        if op == MAINT_CLEAN:
            assert line not in env.dirty, f"line {line:#x} still dirty after clean"
        else:
            raise AssertionError(f"line {line:#x} still in way {way} of set {set_index}")


@cocotb.test()
async def line_ops(dut):
    """Clean, invalidate and clean-invalidate by line on dirty, clean and absent lines."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(41)
    for round_index, op in enumerate([MAINT_CLEAN, MAINT_INV, MAINT_CLEAN_INV]):
        dut._log.info("line ops: %s", OP_NAMES[op])
        set_index = 2 + round_index
        lines = await fill_set(env, rng, set_index, 6)
        absent = line_in_set(env, set_index, 10)
        writes_before = len(env.mem.writes)
        start = len(env.commits)
        env.set_maint_cfg(op, FILTER_RANGE, first=lines[0], last=absent)
        for line in lines + [absent]:
            env.maint_line(line)
        await env.wait_idle()
        commits = maint_commits(env, start)
        assert names(commits) == ["MAINT"] * 7, names(commits)
        assert all(c["src"] == 0 for c in commits), "line op recorded as a set walk"
        written = {line for _, line, _ in env.mem.writes[writes_before:]}
        dirty = set(lines[0::2])
        if op == MAINT_INV:
            assert not written, f"invalidate wrote back {written}"
        else:
            assert written == dirty, f"written back {sorted(written)}, dirty {sorted(dirty)}"
        check_scope_done(env, {set_index}, op)
        dut._log.info("%s: %d write-backs, %d lines left in set %d", OP_NAMES[op], len(written),
                      len(lines_in(env, set_index)), set_index)
        start = len(env.commits)
        await read_back(env, lines)
        reads = [c for c in env.commits[start:] if c["kind"] == OP_READ and c["outcome"] != OUT_REPLAY]
        expect = "HIT" if op == MAINT_CLEAN else "MISS"
        assert names(reads) == [expect] * len(lines), names(reads)
    assert env.lfsr_steps == sum(1 for c in env.commits if c["outcome"] == OUT_MISS), \
        "the LFSR stepped for an op that was not a miss"
    env.check()


@cocotb.test()
async def set_ops(dut):
    """Set walks with every filter and every operation over sets of mixed partitions."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(43)
    sets = list(range(env.num_sets))
    round_index = 0
    for op in [MAINT_CLEAN, MAINT_INV, MAINT_CLEAN_INV]:
        for filter_kind in [FILTER_ALL, FILTER_PART, FILTER_RANGE]:
            round_index += 1
            lines = []
            for set_index in range(0, env.num_sets, 3):
                lines += await fill_set(env, rng, set_index, rng.randrange(1, env.num_ways + 1),
                                        parts=(1, 2, 3), dirty_every=rng.choice([1, 2, 3]),
                                        first=round_index * env.num_ways)
            first = line_in_set(env, 0, round_index * env.num_ways + 2)
            last = line_in_set(env, 0, round_index * env.num_ways + 5)
            env.set_maint_cfg(op, filter_kind, part=2, first=first, last=last)
            writes_before = len(env.mem.writes)
            start = len(env.commits)
            for set_index in sets:
                env.maint_set(set_index)
            await env.wait_idle()
            commits = maint_commits(env, start)
            assert all(c["src"] == 1 for c in commits), "set walk recorded as a line op"
            check_scope_done(env, set(sets), op)
            dut._log.info("%s, filter %d: %d ops, %d again, %d write-backs", OP_NAMES[op],
                          filter_kind, len(commits), sum(1 for c in env.maint_done[-len(commits):]
                                                         if c[2]),
                          len(env.mem.writes) - writes_before)
            await read_back(env, lines)
    assert env.lfsr_steps == sum(1 for c in env.commits if c["outcome"] == OUT_MISS), \
        "the LFSR stepped for an op that was not a miss"
    env.check()


@cocotb.test()
async def set_op_again(dut):
    """A set with several dirty lines in two partitions is entered once per write-back and group."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(47)
    set_index = 5
    for op in [MAINT_CLEAN, MAINT_INV, MAINT_CLEAN_INV]:
        lines = await fill_set(env, rng, set_index, env.num_ways, parts=(1, 2, 1, 1),
                               dirty_every=3, first=op * env.num_ways)
        env.set_maint_cfg(op, FILTER_ALL)
        ways = {w: (line, env.occupant_part[(set_index, w)], line in env.dirty)
                for (s, w), line in env.occupant.items() if s == set_index}
        dirty_parts = [part for _, part, dirty in ways.values() if dirty]
        parts = {part for _, part, _ in ways.values()}
        if op == MAINT_CLEAN:
            expected_ops = max(1, len(dirty_parts))
        elif op == MAINT_INV:
            expected_ops = len(parts)
        else:
            expected_ops = sum(max(1, dirty_parts.count(part)) for part in parts)
        start = len(env.commits)
        done_before = len(env.maint_done)
        env.maint_set(set_index)
        await env.wait_idle()
        commits = maint_commits(env, start)
        done = env.maint_done[done_before:]
        agains = [again for _, _, again in done]
        dut._log.info("%s: %d ops for %d dirty lines in partitions %s, again %s", OP_NAMES[op],
                      len(commits), len(dirty_parts), sorted(parts), agains)
        assert len(commits) == expected_ops, f"{len(commits)} ops, expected {expected_ops}"
        assert agains == [1] * (expected_ops - 1) + [0], agains
        assert all(line % env.num_sets == set_index for _, line, _ in done), "done line is not the set"
        starts = [c["line"] // env.num_sets for c in commits]
        assert starts[0] == 0 and starts == sorted(set(starts)), f"start ways {starts}"
        check_scope_done(env, {set_index}, op)
        await read_back(env, lines)
    env.check()


@cocotb.test()
async def set_op_hot_writer(dut):
    """A clean of a set that a writer keeps dirtying ends within one entry per way."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(53)
    set_index = 3
    lines = await fill_set(env, rng, set_index, env.num_ways, dirty_every=1)
    env.set_maint_cfg(MAINT_CLEAN, FILTER_ALL)
    start = len(env.commits)
    env.maint_set(set_index)
    writes = 0
    for _ in range(4000):
        if not env.maint_queue and not env.maint_inflight:
            break
        if not any(env.queues):
            for port in range(4):
                env.write(port, lines[(writes + port) % 4], random_data(rng))
            writes += 4
        await env.cycles(1)
    await env.wait_idle()
    commits = maint_commits(env, start)
    done = [c for c in commits if c["outcome"] == OUT_MAINT]
    starts = [c["line"] // env.num_sets for c in done]
    dut._log.info("%d writes to the low ways, %d entries, start ways %s", writes, len(done), starts)
    assert len(done) <= env.num_ways, f"{len(done)} entries for {env.num_ways} ways"
    assert starts == sorted(set(starts)), f"start ways not rising: {starts}"
    assert writes > len(done), "the writer did not run during the walk"
    env.check()


@cocotb.test()
async def set_fence(dut):
    """Reads and writes of a set wait while its set op waits for a fill, then commit after it."""
    env = SliceEnv(dut, latency=150)
    await env.start()
    rng = random.Random(59)
    set_index = 6
    lines = await fill_set(env, rng, set_index, 4, dirty_every=2)
    env.set_maint_cfg(MAINT_CLEAN, FILTER_ALL)

    # Leave a way pending, then send the set op behind the miss
    env.read(0, line_in_set(env, set_index, 8))
    await env.cycles(8)
    start = len(env.commits)
    env.maint_set(set_index)
    for _ in range(40):
        if any(c["outcome"] == OUT_REPLAY for c in maint_commits(env, start)):
            break
        await env.cycles(1)
    replayed = [c for c in maint_commits(env, start) if c["outcome"] == OUT_REPLAY]
    assert replayed, "the set op did not wait for the pending way"
    dut._log.info("set op of set %d waits from cycle %d", set_index, replayed[0]["cycle"])

    # Send traffic to the fenced set and to another set
    fenced_from = len(env.commits)
    env.read(1, lines[0])
    env.write(2, lines[1], random_data(rng))
    env.read(3, line_in_set(env, set_index, 9))
    other = line_in_set(env, set_index + 1, 0)
    env.read(0, other)
    await env.wait_idle()

    commits = env.commits[fenced_from:]
    maint_index = next(i for i, c in enumerate(commits)
                       if c["kind"] == OP_MAINT and c["outcome"] == OUT_MAINT)
    fenced = [lines[0], lines[1], line_in_set(env, set_index, 9)]
    for line in fenced:
        ops = [(i, c) for i, c in enumerate(commits) if c["kind"] in (OP_READ, OP_WRITE)
               and c["line"] == line]
        outcomes = [OUTCOME_NAMES[c["outcome"]] for _, c in ops]
        dut._log.info("line %#x: %s, set op committed at %d", line, outcomes, maint_index)
        assert ops[0][1]["outcome"] == OUT_REPLAY, f"line {line:#x} was not fenced: {outcomes}"
        assert ops[-1][0] > maint_index, f"line {line:#x} committed ahead of the set op"
    other_ops = [i for i, c in enumerate(commits) if c["kind"] == OP_READ and c["line"] == other
                 and c["outcome"] != OUT_REPLAY]
    assert other_ops and other_ops[0] < maint_index, "a read of another set waited for the fence"
    env.check()


@cocotb.test()
async def maint_keeps_replay_slots(dut):
    """Set ops that wait for fills never hold more than all but four replay slots."""
    env = SliceEnv(dut, latency=200)
    await env.start()
    rng = random.Random(61)
    env.set_maint_cfg(MAINT_INV, FILTER_ALL)

    # Leave a way pending in every set, then walk them all
    for set_index in range(env.num_sets):
        env.read(set_index % 4, line_in_set(env, set_index, 0))
    await env.cycles(env.num_sets + 8)
    start = len(env.commits)
    for set_index in range(env.num_sets):
        env.maint_set(set_index)

    # Let the set ops fill their share of the queue, then keep reads of other lines coming
    waiting = set()
    most = 0
    seen = start
    reads = 0
    cycles = 0
    while env.maint_queue or env.maint_inflight:
        cycles += 1
        if (most == 4 or cycles > 100) and not any(env.queues) and reads < 64:
            env.read(reads % 4, line_in_set(env, rng.randrange(env.num_sets), 1 + reads % 3))
            reads += 1
        await env.cycles(1)
        for commit in env.commits[seen:]:
            if commit["kind"] != OP_MAINT:
                continue
            key = (commit["src"], commit["line"])
            if commit["outcome"] == OUT_REPLAY:
                waiting.add(key)
            else:
                waiting.discard(key)
        seen = len(env.commits)
        most = max(most, len(waiting))
    await env.wait_idle()
    dut._log.info("at most %d set ops waited in the replay queue, %d reads sent", most, reads)
    assert most <= 4, f"{most} maintenance ops held replay slots"
    assert most == 4, "the set ops never reached the limit"
    env.check()


@cocotb.test()
async def replay_live_mshr(dut):
    """A line op replays on its line's live miss and on line order, a set walk on a pending way."""
    env = SliceEnv(dut, latency=60)
    await env.start()
    rng = random.Random(53)
    env.set_maint_cfg(MAINT_CLEAN_INV, FILTER_ALL)

    dut._log.info("line op behind a read miss of its line")
    line = line_in_set(env, 1, 0)
    env.write(0, line, random_data(rng), mask=0xFF)
    await env.cycles(8)
    start = len(env.commits)
    env.maint_line(line)
    await env.wait_idle()
    got = names(maint_commits(env, start))
    assert got == ["REPLAY", "MAINT"], got
    assert maint_commits(env, start)[-1]["evict"] == 1, "the merged write was not written back"

    dut._log.info("line op behind a fifth read target waiting in the replay queue")
    line = line_in_set(env, 2, 0)
    for port in range(4):
        env.read(port, line)
    env.read(0, line)
    await env.cycles(12)
    start = len(env.commits)
    env.maint_line(line)
    await env.wait_idle()
    ops = [c for c in env.commits[start:] if c["line"] == line and c["kind"] in (OP_READ, OP_MAINT)]
    dut._log.info("line %#x: %s", line, [(c["kind"], OUTCOME_NAMES[c["outcome"]]) for c in ops])
    assert names(maint_commits(env, start))[0] == "REPLAY"

    dut._log.info("line op behind a partial-word self-fill of its line")
    line = line_in_set(env, 5, 0)
    env.read(0, line)
    await env.wait_idle()
    env.write(0, line, random_data(rng), mask=0x0F)
    await env.cycles(1)
    start = len(env.commits)
    env.maint_line(line)
    await env.wait_idle()
    got = maint_commits(env, start)
    dut._log.info("line op: %s", names(got))
    assert names(got)[0] == "REPLAY" and names(got)[-1] == "MAINT", names(got)
    assert got[-1]["evict"] == 1, "the self-filled line was not written back"

    dut._log.info("set walk behind a miss in its set, fencing a later read of the set")
    set_index = 3
    resident = await fill_set(env, rng, set_index, 3)
    env.read(1, line_in_set(env, set_index, 8))
    await env.cycles(8)
    start = len(env.commits)
    env.maint_set(set_index)
    await env.cycles(8)
    env.read(2, resident[1])
    await env.wait_idle()
    got = names(maint_commits(env, start))
    dut._log.info("set walk: %s", got)
    assert got[0] == "REPLAY" and got[-1] == "MAINT", got
    fenced = [c for c in env.commits[start:] if c["kind"] == OP_READ and c["line"] == resident[1]]
    first_done = [c for c in maint_commits(env, start) if c["outcome"] == OUT_MAINT][0]
    dut._log.info("fenced read: %s", names(fenced))
    assert fenced[0]["outcome"] == OUT_REPLAY, "the read passed a waiting set walk of its set"
    assert fenced[-1]["cycle"] > first_done["cycle"], "the read committed before the set walk"
    assert not lines_in(env, set_index) or lines_in(env, set_index) == [line_in_set(env, set_index, 8)]

    dut._log.info("set walk behind a self-fill in its set")
    set_index = 4
    lines = await fill_set(env, rng, set_index, 2, dirty_every=0)
    env.write(0, lines[0], random_data(rng), mask=0x0F)
    await env.cycles(1)
    start = len(env.commits)
    env.maint_set(set_index)
    await env.wait_idle()
    got = names(maint_commits(env, start))
    dut._log.info("set walk: %s", got)
    assert got[0] == "REPLAY" and got[-1] == "MAINT", got
    await read_back(env, lines)

    dut._log.info("line op and set walk on a set with a correctable tag error")
    for set_walk in (0, 1):
        set_index = 6 + set_walk
        lines = await fill_set(env, rng, set_index, 3)
        way = [w for (s, w), held in env.occupant.items() if held == lines[2]][0]
        memory = dut.u_slice.u_pipe.u_lookup.u_tags.g_way[way].u_ram.g_array.memory[set_index]
        memory.value = int(memory.value) ^ (1 << 3)
        start = len(env.commits)
        if set_walk:
            env.maint_set(set_index)
        else:
            env.maint_line(lines[0])
        await env.wait_idle()
        got = names(maint_commits(env, start))
        dut._log.info("set walk %d: %s", set_walk, got)
        assert got[0] == "REPLAY" and got[-1] == "MAINT", got
    env.check()


def flip_data_bits(dut, env, set_index, way, flips):
    memory = dut.u_slice.u_data.g_way[way].u_ram.g_array.memory[set_index]
    value = int(memory.value)
    for word, bits in flips:
        for bit in bits:
            value ^= 1 << (72 * word + bit)
    memory.value = value


@cocotb.test()
async def poisoned_writeback(dut):
    """A clean of a line with an uncorrectable word writes it back with that word's strobes low."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(59)
    for index, set_walk in enumerate([0, 1]):
        set_index = 6 + index
        line = line_in_set(env, set_index, 0)
        env.write(0, line, random_data(rng))
        await env.wait_idle()
        way = [w for (s, w), held in env.occupant.items() if held == line][0]
        flip_data_bits(dut, env, set_index, way, [(3, [1, 50])])
        env.poisoned[line] = 1 << 3
        env.set_maint_cfg(MAINT_CLEAN, FILTER_ALL)
        writes_before = len(env.mem.writes)
        wb_errors = []
        if set_walk:
            env.maint_set(set_index)
        else:
            env.maint_line(line)
        for _ in range(60):
            await env.cycles(1)
            if int(dut.wb_err.value) >> 44 & 1:
                wb_errors.append(int(dut.wb_err.value))
        await env.wait_idle()
        assert [w[1] for w in env.mem.writes[writes_before:]] == [line], "no write-back of the line"
        assert wb_errors, "poisoned write-back was not reported"
        report = wb_errors[0]
        assert report & ((1 << 42) - 1) == line and (report >> 43) & 1, f"report {report:#x}"
        dut._log.info("set walk %d: poisoned write-back of line %#x reported", set_walk, line)
        env.read(1, line, mask=0xFF << 24)
        env.read(2, line, mask=0xFF)
        await env.wait_idle()
    env.check()


@cocotb.test()
async def occupancy_events(dut):
    """Invalidating ops report how many ways of which partition they dropped."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(61)
    set_index = 9
    await fill_set(env, rng, set_index, 5, parts=(4, 4, 7, 4, 7), dirty_every=0)
    drops = []
    env.set_maint_cfg(MAINT_INV, FILTER_ALL)
    env.maint_set(set_index)
    while env.maint_queue or env.maint_inflight:
        await env.cycles(1)
        if int(dut.maint_done.value):
            evt = unpack(EVT_FIELDS, int(dut.evt.value))
            drops.append((evt["occ_dec_count"], evt["occ_dec_part"]))
    await env.wait_idle()
    dut._log.info("invalidate by set: drops %s", drops)
    assert sorted(drops) == [(2, 7), (3, 4)], drops

    lines = await fill_set(env, rng, set_index, 3, parts=(5,), dirty_every=2, first=8)
    env.set_maint_cfg(MAINT_CLEAN_INV, FILTER_PART, part=5)
    drops = []
    for line in lines:
        env.maint_line(line)
    while env.maint_queue or env.maint_inflight:
        await env.cycles(1)
        if int(dut.maint_done.value):
            evt = unpack(EVT_FIELDS, int(dut.evt.value))
            drops.append((evt["occ_dec_count"], evt["occ_dec_part"]))
    await env.wait_idle()
    dut._log.info("clean-invalidate by line: drops %s", drops)
    assert drops == [(1, 5)] * 3, drops
    env.check()


@cocotb.test()
async def miss_behind_clean_invalidate(dut):
    """A read right behind a clean-invalidate of its dirty line takes the line from its write-back entry."""
    env = SliceEnv(dut, latency=40)
    await env.start()
    rng = random.Random(67)
    for op in [MAINT_CLEAN_INV, MAINT_INV, MAINT_CLEAN]:
        for gap in range(5):
            for set_walk in (0, 1):
                set_index = (gap * 2 + set_walk) % env.num_sets
                line = line_in_set(env, set_index, 20 + op)
                env.write(0, line, random_data(rng))
                await env.wait_idle()
                env.set_maint_cfg(op, FILTER_RANGE, first=line, last=line)
                if set_walk:
                    env.maint_set(set_index)
                else:
                    env.maint_line(line)
                await env.cycles(1 + gap)
                env.read(1, line)
                await env.wait_idle()
                maint = [c for c in maint_commits(env) if c["outcome"] == OUT_MAINT][-1]
                read = [c for c in env.commits if c["kind"] == OP_READ and c["line"] == line][-1]
                distance = read["cycle"] - maint["cycle"]
                dut._log.info("%s, set walk %d, gap %d: read %d cycles behind, %s from %d",
                              OP_NAMES[op], set_walk, gap, distance, OUTCOME_NAMES[read["outcome"]],
                              read["src"])
                if gap == 0:
                    assert distance == 1, f"read {distance} cycles behind the op"
                if op == MAINT_CLEAN:
                    assert OUTCOME_NAMES[read["outcome"]] == "HIT"
                elif op == MAINT_CLEAN_INV:
                    assert read["outcome"] == OUT_MISS and read["src"] == SRC_WBUF, read
                else:
                    assert read["outcome"] == OUT_MISS and read["src"] == SRC_MEM, read
    env.check()


@cocotb.test()
async def maint_under_traffic(dut):
    """Maintenance ops of every kind among random port traffic on a few hot sets."""
    seed = int(os.environ.get("SLICE_SEED", "71"))
    env = SliceEnv(dut, latency=25, rsp_ready_prob=0.8, seed=seed, jitter=10)
    await env.start()
    rng = random.Random(seed)
    sets = [1, 2, 9]
    lines = [line_in_set(env, s, i) for s in sets for i in range(env.num_ways + 4)]
    phases = 0

    async def traffic():
        for step in range(3000):
            port = rng.randrange(4)
            line = rng.choice(lines)
            kind = rng.random()
            part = rng.randrange(3)
            if kind < 0.5:
                env.read(port, line, mask=rng.choice([FULL, 0xFF, 0xFFFF_0000]), part=part)
            elif kind < 0.75:
                env.write(port, line, random_data(rng), part=part)
            else:
                env.write(port, line, random_data(rng), mask=rng.getrandbits(64) | 1, part=part)
            while len(env.outstanding) > 60:
                await env.cycles(1)
            await env.cycles(rng.choice([0, 0, 1, 3]))

    task = cocotb.start_soon(traffic())
    while not task.done():
        op = rng.choice([MAINT_CLEAN, MAINT_INV, MAINT_CLEAN_INV])
        filter_kind = rng.choice([FILTER_ALL, FILTER_PART, FILTER_RANGE])
        first = rng.choice(lines)
        last = first + rng.randrange(3) * env.num_sets + rng.randrange(4)
        env.set_maint_cfg(op, filter_kind, part=rng.randrange(3), first=first, last=last)
        if rng.random() < 0.5:
            for set_index in sets:
                env.maint_set(set_index)
        else:
            for line in rng.sample(lines, 6):
                env.maint_line(line)
        phases += 1
        while env.maint_queue or env.maint_inflight:
            await env.cycles(1)
        await env.cycles(rng.randrange(40))
    await task
    await env.wait_idle()
    await read_back(env, lines)
    replays = sum(1 for c in maint_commits(env) if c["outcome"] == OUT_REPLAY)
    done = sum(1 for c in maint_commits(env) if c["outcome"] == OUT_MAINT)
    walk_replays = set_walk_wakes(env)
    walk_done = sum(1 for c in maint_commits(env, set_walk=1) if c["outcome"] == OUT_MAINT)
    dut._log.info("%d phases, %d maintenance ops done, %d replays, %d write-backs, %d busy cycles",
                  phases, done, replays, len(env.mem.writes), env.wb_busy_seen)
    dut._log.info("set walks: %d done, %d replays, each after a fill of its own set", walk_done, walk_replays)
    assert replays, "no maintenance op replayed"
    env.check()


@cocotb.test()
async def set_walk_wakes_at_fills_of_its_set(dut):
    """A set walk that waits for a pending way sleeps through the fills of other sets."""
    env = SliceEnv(dut, latency=300, jitter=1)
    await env.start()
    rng = random.Random(79)
    set_index = 4
    others = [set_index + 1 + index % (env.num_sets - 1) for index in range(12)]
    others = [other % env.num_sets for other in others if other % env.num_sets != set_index]
    await fill_set(env, rng, set_index, 2, dirty_every=1)
    env.set_maint_cfg(MAINT_CLEAN, FILTER_ALL)

    # One slow miss in the set, then the set walk and a stream of short misses elsewhere
    env.read(0, line_in_set(env, set_index, 6))
    await env.cycles(8)
    start = len(env.commits)
    env.maint_set(set_index)
    env.mem.latency = 20
    for index, other in enumerate(others * 3):
        env.read(1 + index % 3, line_in_set(env, other, 10 + index))
        await env.cycles(6)
    await env.wait_idle()

    fills = [c for c in env.commits[start:] if c["kind"] == OP_FILL]
    own = [c for c in fills if c["line"] % env.num_sets == set_index]
    walk = [c for c in maint_commits(env, start, set_walk=1)]
    replays = set_walk_wakes(env, start)
    dut._log.info("set walk of set %d: %s, %d fills in the slice meanwhile, %d of its set", set_index,
                  names(walk), len(fills), len(own))
    assert len(fills) > len(own) + 10, "too few fills of other sets to tell the wake rules apart"
    assert names(walk)[0] == "REPLAY" and names(walk)[1:] == ["MAINT"] * (len(walk) - 1), names(walk)
    assert replays == 1, f"{replays} replays of the set walk"
    env.check()


@cocotb.test()
async def idle_rate_and_wb_busy(dut):
    """An idle slice takes one op per cycle, and write-back entries show busy until their B."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(73)
    env.set_maint_cfg(MAINT_INV, FILTER_ALL)
    first_take = len(env.maint_taken)
    for set_index in range(env.num_sets):
        env.maint_set(set_index)
    await env.wait_idle()
    cycles = [cycle for cycle, _ in env.maint_taken[first_take:]]
    assert cycles == list(range(cycles[0], cycles[0] + env.num_sets)), "idle slice skipped a cycle"

    await fill_set(env, rng, 3, 4, dirty_every=1)
    env.set_maint_cfg(MAINT_CLEAN, FILTER_ALL)
    busy = []
    env.maint_set(3)
    while env.maint_queue or env.maint_inflight or env.mem.b or env.mem.aw:
        await env.cycles(1)
        busy.append(int(dut.maint_wb_busy.value))
    for _ in range(4):
        await env.cycles(1)
        busy.append(int(dut.maint_wb_busy.value))
    dut._log.info("busy vector over %d cycles, %d cycles with an entry busy", len(busy),
                  sum(1 for value in busy if value))
    assert any(busy) and busy[-1] == 0, "write-back entries never busy, or busy after their B"
    await env.wait_idle()
    env.check()
