"""Slice unit tests: main path, hazards and throughput."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from slice_env import (
    OP_FILL, OP_READ, OP_WRITE, OUT_FILL, OUT_HIT, OUT_MERGE, OUT_MISS, OUT_REPLAY,
    OUT_SELF_FILL, OUTCOME_NAMES, SRC_WBUF, SliceEnv, initial_line,
)

FULL = (1 << 64) - 1


def line_in_set(env, set_index, index):
    """Line number index of a set (tags 1, 2, ...)."""
    return set_index + (index + 1) * env.num_sets


def random_data(rng):
    return bytearray(rng.getrandbits(8) for _ in range(64))


def commits_for(env, line, kinds=None):
    return [c for c in env.commits if c["line"] == line and (kinds is None or c["kind"] in kinds)]


def outcome_names(commits):
    return [OUTCOME_NAMES[c["outcome"]] for c in commits]


async def read_back(env, lines, port=0):
    """Read every line once and wait for the answers."""
    for line in lines:
        env.read(port, line)
    await env.wait_idle()


async def random_run(dut, env, rng, lines, steps, limit):
    """Random reads and partial, whole-word and full-line writes over the given lines."""
    for step in range(steps):
        port = rng.randrange(4)
        line = rng.choice(lines)
        kind = rng.random()
        if kind < 0.5:
            env.read(port, line, mask=rng.choice([FULL, 0xFF, 0xFFFF_0000, 0xFF << 56]))
        elif kind < 0.7:
            env.write(port, line, random_data(rng))
        elif kind < 0.85:
            env.write(port, line, random_data(rng), mask=0xFF << (8 * rng.randrange(8)))
        else:
            env.write(port, line, random_data(rng), mask=rng.getrandbits(64) | 1)
        if step % 100 == 0:
            dut._log.info("step %d, %d outstanding", step, len(env.outstanding))
        while len(env.outstanding) > limit:
            await env.cycles(1)
        await env.cycles(rng.choice([0, 0, 1, 3]))
    await env.wait_idle()
    await read_back(env, lines)
    replays = sum(1 for c in env.commits if c["outcome"] == OUT_REPLAY)
    dut._log.info("commits %d, replays %d, write-backs %d, hold cycles %d",
                  len(env.commits), replays, len(env.mem.writes), env.hold_cycles)
    return replays


@cocotb.test()
async def main_path(dut):
    """Read miss and fill, read hit, write hit, write miss, dirty eviction."""
    env = SliceEnv(dut, latency=30)
    await env.start()
    rng = random.Random(3)
    set_index = 5

    dut._log.info("read miss then read hit")
    line = line_in_set(env, set_index, 0)
    env.read(0, line)
    await env.wait_idle()
    env.read(1, line)
    await env.wait_idle()
    assert outcome_names(commits_for(env, line, (OP_READ,))) == ["MISS", "HIT"]

    dut._log.info("whole-word write hit and partial write hit")
    env.write(2, line, random_data(rng), mask=0x00000000FFFF00FF)
    await env.wait_idle()
    env.write(3, line, random_data(rng), mask=0x0000000000000F00)
    await env.wait_idle()
    env.read(0, line)
    await env.wait_idle()
    writes = commits_for(env, line, (OP_WRITE,))
    assert outcome_names(writes) == ["HIT", "SELF_FILL"], outcome_names(writes)

    dut._log.info("write misses, full line and partial")
    full_line = line_in_set(env, set_index, 1)
    part_line = line_in_set(env, set_index, 2)
    env.write(0, full_line, random_data(rng))
    env.write(1, part_line, random_data(rng), mask=0xF0)
    await env.wait_idle()
    await read_back(env, [full_line, part_line])

    dut._log.info("fill the set with dirty lines and evict them")
    lines = [line_in_set(env, set_index, i) for i in range(3, 3 + 2 * env.num_ways)]
    for index, other in enumerate(lines):
        env.write(index % 4, other, random_data(rng), mask=rng.getrandbits(64) | 1)
        await env.cycles(2)
    await env.wait_idle()
    await read_back(env, [line] + lines)
    dut._log.info("write-backs seen: %d", len(env.mem.writes))
    assert env.mem.writes, "no dirty line was written back"
    env.check()


@cocotb.test()
async def random_traffic(dut):
    """Random reads and writes over a few sets from every port, then a full read-back."""
    seed = int(os.environ.get("SLICE_SEED", "7"))
    env = SliceEnv(dut, latency=25, rsp_ready_prob=0.8, seed=seed)
    await env.start()
    rng = random.Random(seed)
    sets = [1, 2, 9]
    lines = [line_in_set(env, s, i) for s in sets for i in range(env.num_ways + 6)]
    await random_run(dut, env, rng, lines, 1500, 60)
    env.check()


@cocotb.test()
async def random_hot_lines(dut):
    """Random traffic on a handful of lines with memory reordering: merges, replays and self-fills race fills."""
    seed = int(os.environ.get("SLICE_SEED", "13"))
    env = SliceEnv(dut, latency=20, rsp_ready_prob=0.6, seed=seed, jitter=30)
    await env.start(way_mask=masks(p0=0x00F0))
    rng = random.Random(seed)
    lines = [line_in_set(env, s, i) for s in (4, 12) for i in range(6)]
    replays = await random_run(dut, env, rng, lines, 2500, 90)
    env.check()
    assert replays, "no replay seen"


def masks(**parts):
    """Way-mask vector: every partition sees all ways unless given."""
    value = 0
    for part in range(16):
        value |= parts.get(f"p{part}", 0xFFFF) << (16 * part)
    return value


def state_after(env, cycle):
    """First state write at or after a cycle."""
    for write in env.state_writes:
        if write[0] >= cycle:
            return write
    raise AssertionError(f"no state write after cycle {cycle}")


@cocotb.test()
async def same_line_back_to_back(dut):
    """Miss then read, and evict then read, on one line with gaps of 0 to 4 cycles."""
    env = SliceEnv(dut, latency=40)
    await env.start(way_mask=masks(p1=0x0001))
    rng = random.Random(11)
    for gap in range(5):
        dut._log.info("miss then read, gap %d", gap)
        line = line_in_set(env, 3, gap)
        env.read(0, line)
        await env.cycles(gap)
        env.read(1 if gap else 0, line)
        await env.wait_idle()
        got = outcome_names(commits_for(env, line, (OP_READ,)))
        assert got == ["MISS", "MERGE"], f"gap {gap}: {got}"
    for gap in range(5):
        dut._log.info("evict then read, gap %d", gap)
        set_index = 6 + gap
        victim = line_in_set(env, set_index, 0)
        newcomer = line_in_set(env, set_index, 1)
        env.write(0, victim, random_data(rng), part=1)
        await env.wait_idle()
        env.read(0, newcomer, part=1)
        if gap:
            await env.cycles(gap)
        env.read(0, victim)
        await env.wait_idle()
        reads = commits_for(env, victim, (OP_READ,))
        assert outcome_names(reads) == ["MISS"], outcome_names(reads)
        assert reads[0]["src"] == SRC_WBUF, f"gap {gap}: evicted line fetched from source {reads[0]['src']}"
    env.check()


@cocotb.test()
async def merge_before_fill(dut):
    """A partial write merged in each cycle around its line's fill."""
    latency = 30
    env = SliceEnv(dut, latency=latency)
    await env.start()
    rng = random.Random(5)
    lines = []
    for index, delay in enumerate(range(latency - 6, latency + 10)):
        line = line_in_set(env, index % env.num_sets, 8 + index // env.num_sets)
        lines.append(line)
        env.read(0, line)
        await env.cycles(delay)
        env.write(1, line, random_data(rng), mask=0x00FF_0000_0000_FF0F)
        env.read(2, line, mask=0x00FF_0000_0000_FF0F)
        await env.wait_idle()
        names = outcome_names(commits_for(env, line, (OP_WRITE,)))
        dut._log.info("write %d cycles after the miss: %s", delay, names)
    await read_back(env, lines)
    env.check()


@cocotb.test()
async def four_targets_then_write(dut):
    """Fill with four read targets, then a partial write and a read right behind it."""
    latency = 30
    env = SliceEnv(dut, latency=latency)
    await env.start()
    rng = random.Random(9)
    for index, delay in enumerate(range(latency - 2, latency + 12)):
        line = line_in_set(env, index % env.num_sets, 3)
        # Odd rounds put every target on one port, so stage O holds for three cycles
        for target in range(4):
            env.read(0 if index % 2 else target, line, mask=0xFF << (8 * target))
        await env.cycles(delay)
        env.write(0, line, random_data(rng), mask=0x0F)
        env.read(1, line)
        await env.wait_idle()
        dut._log.info("delay %d: %s", delay, outcome_names(commits_for(env, line)))
    dut._log.info("hold cycles %d", env.hold_cycles)
    assert env.hold_cycles >= 3 * 7, "targets on one port did not hold stage O"
    env.check()


@cocotb.test()
async def fifth_target_wakeup(dut):
    """A fifth read target replays, and a read arriving as the fill passes D is answered."""
    latency = 30
    env = SliceEnv(dut, latency=latency)
    await env.start()
    for index, delay in enumerate(range(latency - 2, latency + 10)):
        line = line_in_set(env, index % env.num_sets, 4)
        for port in range(4):
            env.read(port, line)
        env.read(0, line)
        await env.cycles(delay)
        env.read(1, line)
        await env.wait_idle()
        names = outcome_names(commits_for(env, line, (OP_READ,)))
        dut._log.info("delay %d: %s", delay, names)
        assert "REPLAY" in names, "the fifth target did not replay"
    env.check()


@cocotb.test()
async def cost_saturated(dut):
    """Every eligible way at cost 3 while a hit raises one of them and a miss decrements them."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    set_index = 7
    lines = [line_in_set(env, set_index, i) for i in range(env.num_ways)]
    for line in lines:
        env.read(0, line)
    await env.wait_idle()
    for _ in range(4):
        for line in lines:
            env.read(1, line)
        await env.wait_idle()
    last = state_after(env, env.cycle - 40)
    dut._log.info("costs before: %s", [last[2][w]["cost"] for w in range(env.num_ways)])
    for order in range(2):
        newcomer = line_in_set(env, set_index, env.num_ways + order)
        if order == 0:
            env.read(0, lines[3])
            env.read(0, newcomer)
        else:
            env.read(0, newcomer)
            env.read(0, lines[5])
        await env.wait_idle()
        miss = [c for c in commits_for(env, newcomer, (OP_READ,)) if c["outcome"] == OUT_MISS][0]
        row = state_after(env, miss["cycle"] + 1)
        costs = [row[2][w]["cost"] for w in range(env.num_ways)]
        dut._log.info("order %d: victim way %d, costs after %s", order, miss["way"], costs)
        assert min(costs) == 0, "no way at cost zero after the decrement"
        for line in lines:
            env.read(1, line)
        await env.wait_idle()
    env.check()


@cocotb.test()
async def self_fill_pending(dut):
    """A way under a partial-write self-fill is never a victim before its fill op."""
    env = SliceEnv(dut, latency=20)
    await env.start(way_mask=masks(p1=0x0003))
    rng = random.Random(21)
    for round_index in range(4):
        set_index = 2 + round_index
        first, second, third, fourth = (line_in_set(env, set_index, i) for i in range(4))
        env.read(0, first, part=1)
        env.read(0, second, part=1)
        await env.wait_idle()
        env.write(0, first, random_data(rng), mask=0x0F << (8 * round_index))
        env.read(0, third, part=1)
        env.read(0, fourth, part=1)
        await env.wait_idle()
        dut._log.info("round %d: %s / %s", round_index,
                      outcome_names(commits_for(env, third)), outcome_names(commits_for(env, fourth)))
    env.check()


@cocotb.test()
async def merge_around_self_fill(dut):
    """Partial writes merged into a self-filled line in the cycles around the self-fill's stage O."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(23)
    first_mask = 0x0000_0000_0000_000F
    merge_masks = [0x0000_0000_0000_0FF0, 0x0000_0000_00FF_FF00, 0xFF00_0000_0000_0003]
    lines = []
    seen = set()

    # Sweep one merge over the cycles after the self-fill, then send three merges right behind it
    rounds = [[gap] for gap in range(6)] + [[0, 0, 0]] * 4
    for index, gaps in enumerate(rounds):
        line = line_in_set(env, index % env.num_sets, 2 + index // env.num_sets)
        lines.append(line)
        env.read(0, line)
        await env.wait_idle()
        env.write(0, line, random_data(rng), mask=first_mask)
        for port, gap in enumerate(gaps, start=1):
            await env.cycles(gap)
            env.write(port, line, random_data(rng), mask=merge_masks[port - 1])
        env.read(0, line)
        await env.wait_idle()

        # A merge writes the fill buffer in M, one cycle after its commit, and the self-fill
        # writes its line in O, three cycles after its commit
        writes = commits_for(env, line, (OP_WRITE,))
        self_fill = [c for c in writes if c["outcome"] == OUT_SELF_FILL]
        assert len(self_fill) == 1, f"round {index}: {outcome_names(writes)}"
        merges = [c for c in writes if c["outcome"] == OUT_MERGE]
        offsets = [c["cycle"] + 1 - (self_fill[0]["cycle"] + 3) for c in merges]
        seen.update(offsets)
        dut._log.info("round %d: merges at %s cycles from the self-fill's line write", index, offsets)

    await read_back(env, lines)
    dut._log.info("merge offsets seen: %s", sorted(seen))
    assert {-1, 0, 1} <= seen, f"merges did not land in every cycle around the line write: {sorted(seen)}"
    env.check()


@cocotb.test()
async def self_fill_keeps_row(dut):
    """A self-fill keeps the cost and partition that the state row holds."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(4)
    for index in range(6):
        line = line_in_set(env, index, 0)
        env.read(0, line, part=2)
        await env.wait_idle()
        for _ in range(index % 3):
            env.read(0, line, part=5)
        env.write(1, line, random_data(rng), mask=0x3C, part=3)
        await env.wait_idle()
        self_fill = [c for c in commits_for(env, line, (OP_WRITE,)) if c["outcome"] == OUT_SELF_FILL][0]
        fill = [c for c in commits_for(env, line, (OP_FILL,)) if c["src"] == 2][0]
        before = state_after(env, self_fill["cycle"] + 1)[2][self_fill["way"]]
        after = state_after(env, fill["cycle"] + 1)[2][fill["way"]]
        dut._log.info("line %#x: at self-fill %s, at fill %s", line, before, after)
        assert before["pending"] == 1 and after["pending"] == 0
        assert after["part"] == 2 and before["part"] == 2, "partition changed by the self-fill"
        assert after["cost"] == before["cost"], "cost changed by the self-fill's fill op"
        assert after["dirty"] == 1
    env.check()


@cocotb.test()
async def mshrs_busy_one_way(dut):
    """Small MSHR file with a one-way partition mask: replays and admission under full MSHRs."""
    env = SliceEnv(dut, latency=100)
    await env.start(way_mask=masks(p0=0x0001))
    rng = random.Random(2)
    lines = [line_in_set(env, s, 0) for s in range(env.num_sets)]
    lines += [line_in_set(env, i // 3, 1 + i % 3) for i in range(3 * env.num_sets)]
    for index, line in enumerate(lines):
        env.read(index % 4, line)
        if index % 3 == 0:
            env.write(index % 4, line, random_data(rng), mask=0xF0)
    await env.wait_idle(limit=200000)
    replays = sum(1 for c in env.commits if c["outcome"] == OUT_REPLAY)
    dut._log.info("commits %d, replays %d, lowest free MSHR count %d", len(env.commits), replays,
                  env.min_mshr_free)
    assert replays, "no replay seen"
    assert env.min_mshr_free == 0, "the MSHR file never filled up"
    await read_back(env, lines[-env.num_sets:])
    env.check()


@cocotb.test()
async def streaming_misses(dut):
    """Read misses to distinct lines from every port against a 100-cycle memory."""
    env = SliceEnv(dut, latency=100)
    await env.start()
    total = 600
    lines = [0x100000 + index for index in range(total)]
    start_cycle = None
    start_beats = 0
    while env.mem.r_beat_count < 2 * total - 100:
        while lines and len(env.outstanding) < 400:
            env.read(len(lines) % 4, lines.pop(0))
        await env.cycles(1)
        if start_cycle is None and env.mem.r_beat_count >= 100:
            start_cycle = env.cycle
            start_beats = env.mem.r_beat_count
    lines_per_cycle = (env.mem.r_beat_count - start_beats) / 2 / (env.cycle - start_cycle)
    dut._log.info("streaming misses: %.3f lines per cycle (%.1f%% of 0.5)",
                  lines_per_cycle, 100 * lines_per_cycle / 0.5)
    await env.wait_idle(limit=20000)
    env.check()
    assert lines_per_cycle >= 0.85 * 0.5, f"streaming misses at {lines_per_cycle:.3f} lines per cycle"


@cocotb.test()
async def read_hit_rate(dut):
    """Read hits from every port: commit rate, holds and the idle A-to-O latency."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(8)
    lines = [line_in_set(env, s, i) for s in range(env.num_sets) for i in range(env.num_ways)]
    for index, line in enumerate(lines):
        env.read(index % 4, line)
    await env.wait_idle()

    key = env.read(0, lines[0])
    await env.wait_idle()
    latency = env.answered[key] - env.accept_cycle[key]
    dut._log.info("idle read hit: request handshake to answer handshake %d cycles", latency)

    first = len(env.commits)
    hold_before = env.hold_cycles
    start = env.cycle
    for _ in range(2000):
        env.read(rng.randrange(4), rng.choice(lines))
        if len(env.outstanding) > 100:
            await env.cycles(1)
    await env.wait_idle()
    hits = [c for c in env.commits[first:] if c["outcome"] == OUT_HIT]
    span = hits[-1]["cycle"] - hits[0]["cycle"] + 1
    rate = len(hits) / span
    dut._log.info("read hits: %d in %d cycles, %.3f per cycle, hold cycles %d", len(hits), span, rate,
                  env.hold_cycles - hold_before)
    env.check()
    assert latency <= 7, f"idle read hit took {latency} cycles"
    assert rate >= 0.45, f"read hits at {rate:.3f} per cycle"
    assert env.hold_cycles == hold_before, "the pipeline held during read hits"


@cocotb.test()
async def line_order_wait(dut):
    """A line-order replay waits behind an older op to its line that waits for a fill."""
    env = SliceEnv(dut, latency=60)
    await env.start(way_mask=masks(p1=0x0001))
    rng = random.Random(30)
    for gap in range(4):
        set_index = 4 + gap
        blocker, line = line_in_set(env, set_index, 0), line_in_set(env, set_index, 1)
        env.read(0, blocker, part=1)
        await env.cycles(10)
        env.write(1, line, random_data(rng), mask=0xFF, part=1)
        await env.cycles(gap)
        env.read(2, line)
        await env.wait_idle()
        names = outcome_names(commits_for(env, line, (OP_READ, OP_WRITE)))
        dut._log.info("gap %d: %s", gap, names)
        # The waiting read must not spin through the pipeline while the write waits
        assert names == ["REPLAY", "REPLAY", "MISS", "MERGE"], names
    env.check()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with misses, fills and write-backs in flight, then traffic from the first cycle after it."""
    env = SliceEnv(dut, latency=30, rsp_ready_prob=0.7)
    await env.start()
    rng = random.Random(17)
    lines = [line_in_set(env, s, i) for s in (2, 3) for i in range(env.num_ways + 4)]
    for step in range(300):
        env.read(step % 4, rng.choice(lines))
        env.write((step + 1) % 4, rng.choice(lines), random_data(rng), mask=rng.getrandbits(64) | 1)
        await env.cycles(rng.choice([0, 1]))
    dut._log.info("reset with %d requests outstanding", len(env.outstanding))
    await env.reset()
    await random_run(dut, env, rng, lines, 400, 60)
    env.check()


@cocotb.test()
async def power_up_fill_of_a_way_past_the_last(dut):
    """Stage D may power up holding a fill of a way past the last one. No later op may notice it."""
    env = SliceEnv(dut, latency=20)
    pipe = dut.u_slice.u_pipe.u_lookup
    op_width = len(pipe.c_op)
    ways = range(env.num_ways, 16)

    # Put a fill of each way past the last into stage C during reset. Each reaches D at the next
    # edge, with the stage not valid, as a register without reset can start.
    async def power_up_fills():
        for way in ways:
            await FallingEdge(dut.clk)
            # The fill's MSHR record ends the op, with the way above the fill kind, source and write flag
            pipe.c_op.value = (OP_FILL << (op_width - 3)) | (way << 5) | 1
            dut._log.info("stage C holds a fill of way %d", way)

    cocotb.start_soon(power_up_fills())
    await env.start()

    # Miss and hit once in every set, then write every line
    rng = random.Random(11)
    lines = [line_in_set(env, set_index, 0) for set_index in range(env.num_sets)]
    await read_back(env, lines, port=0)
    await read_back(env, lines, port=1)
    for index, line in enumerate(lines):
        env.write(index % 4, line, random_data(rng))
    await env.wait_idle()
    await read_back(env, lines, port=2)

    replays = [c for c in env.commits if c["outcome"] == OUT_REPLAY]
    dut._log.info("%d commits, %d replays, %d tag reports", len(env.commits), len(replays),
                  len(env.tag_errs))
    assert not replays, f"replay with no cause: {replays[0]}"
    assert not env.tag_errs, f"tag error report with no error: {env.tag_errs[0]}"
    env.check()
