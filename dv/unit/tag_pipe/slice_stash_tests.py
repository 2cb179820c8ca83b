"""Slice unit tests of stash writes: the cost a stash leaves, and stashes that act as ordinary writes."""

import random

import cocotb

from slice_env import OP_FILL, OP_READ, OP_WRITE, SRC_FULL, SRC_MEM, SRC_WBUF, SliceEnv
from slice_tests import commits_for, line_in_set, masks, outcome_names, random_data, state_after

FULL = (1 << 64) - 1
MODE_AUTO, MODE_FORCE_ON, MODE_FORCE_OFF = 0, 1, 2
MODE_NAMES = {MODE_AUTO: "auto", MODE_FORCE_ON: "forced on", MODE_FORCE_OFF: "forced off"}


def fill_of(env, line):
    fills = commits_for(env, line, (OP_FILL,))
    assert fills, f"no fill of line {line:#x}"
    return fills[-1]


async def settle(env, line, limit=2000):
    """Wait until every request is answered and the line has no live MSHR, since a write is
    answered before its fill."""
    await env.wait_idle()
    waited = 0
    while line in env.live_mshr:
        await env.cycles(1)
        waited += 1
        assert waited < limit, f"line {line:#x} not filled after {limit} cycles"
    await env.cycles(4)


def cost_after(env, commit):
    """Cost of the commit's way in the first state write after the commit."""
    _, _, ways = state_after(env, commit["cycle"] + 1)
    return ways[commit["way"]]["cost"]


async def set_mode(env, mode):
    env.dut.mode.value = mode
    await env.cycles(4)


@cocotb.test()
async def stash_fill_costs(dut):
    """Full-line and partial stash misses leave their cost in every CS mode, ordinary misses do not."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(31)
    index = 0
    for mode in (MODE_AUTO, MODE_FORCE_ON, MODE_FORCE_OFF):
        await set_mode(env, mode)
        for cost in range(4):
            for mask, source in ((FULL, SRC_FULL), (0xFF << 8, SRC_MEM), (0x0F, SRC_MEM)):
                line = line_in_set(env, index % env.num_sets, 2 + index // env.num_sets)
                index += 1
                env.write(0, line, random_data(rng), mask=mask, stash_cost=cost)
                await settle(env, line)
                miss = commits_for(env, line, (OP_WRITE,))[-1]
                fill = fill_of(env, line)
                dut._log.info("mode %s, cost %d, mask %#x: %s from source %d, fill cost %d",
                              MODE_NAMES[mode], cost, mask, outcome_names([miss]), miss["src"],
                              cost_after(env, fill))
                assert outcome_names([miss]) == ["MISS"] and miss["src"] == source, miss
                assert miss["stash"] == 1 and fill["stash"] == 1, (miss, fill)
                assert cost_after(env, fill) == cost
        # An ordinary write miss reads an untrained counter (1), or takes 1 while CS is off
        for mask in (FULL, 0xFF):
            line = line_in_set(env, index % env.num_sets, 2 + index // env.num_sets)
            index += 1
            env.write(1, line, random_data(rng), mask=mask)
            await settle(env, line)
            fill = fill_of(env, line)
            assert fill["stash"] == 0 and cost_after(env, fill) == 1, fill
    await env.cycles(10)
    assert env.stash_events == 3 * 4 * 3, f"{env.stash_events} stash allocation events"
    env.check()


@cocotb.test()
async def stash_from_write_buffer(dut):
    """A partial stash to a line in the write-back buffer is fetched from there and keeps its cost."""
    env = SliceEnv(dut, latency=40)
    await env.start(way_mask=masks(p1=0x0001))
    rng = random.Random(32)
    for gap, cost in enumerate((0, 3, 2, 0)):
        set_index = 4 + gap
        victim = line_in_set(env, set_index, 0)
        newcomer = line_in_set(env, set_index, 1)
        env.write(0, victim, random_data(rng), part=1)
        await env.wait_idle()
        env.read(0, newcomer, part=1)
        await env.cycles(gap)
        # Partition 0 has a free way, so the stash need not wait for the newcomer's fill
        env.write(0, victim, random_data(rng), mask=0xFF00, stash_cost=cost)
        await settle(env, victim)
        stash = commits_for(env, victim, (OP_WRITE,))[-1]
        fill = fill_of(env, victim)
        dut._log.info("gap %d: stash %s from source %d, fill cost %d", gap, outcome_names([stash]),
                      stash["src"], cost_after(env, fill))
        assert outcome_names([stash]) == ["MISS"] and stash["src"] == SRC_WBUF, stash
        assert fill["stash"] == 1 and cost_after(env, fill) == cost
    env.check()


@cocotb.test()
async def stash_hit_is_ordinary(dut):
    """A stash that hits raises the cost by one, whole-word or partial, whatever its own cost."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    await set_mode(env, MODE_FORCE_OFF)
    rng = random.Random(33)
    for index, (mask, stash_cost) in enumerate(((FULL, 0), (0xFF, 0), (0x0F, 3), (0xF0F0, 0))):
        line = line_in_set(env, 9, index)
        env.read(0, line)
        await env.wait_idle()
        before = cost_after(env, fill_of(env, line))
        env.write(2, line, random_data(rng), mask=mask, stash_cost=stash_cost)
        await settle(env, line)
        hit = commits_for(env, line, (OP_WRITE,))[-1]
        after = cost_after(env, hit)
        dut._log.info("mask %#x, stash cost %d: %s, cost %d then %d", mask, stash_cost,
                      outcome_names([hit]), before, after)
        assert outcome_names([hit]) in (["HIT"], ["SELF_FILL"]), hit
        assert hit["stash"] == 1 and after == min(before + 1, 3)
        if outcome_names([hit]) == ["SELF_FILL"]:
            fill = fill_of(env, line)
            assert fill["stash"] == 0 and cost_after(env, fill) == after, fill
    assert env.stash_events == 0, f"{env.stash_events} stash allocation events for hits"
    env.check()


@cocotb.test()
async def stash_merge_is_ordinary(dut):
    """A stash that merges into a core's read miss leaves the read's fill cost."""
    env = SliceEnv(dut, latency=40)
    await env.start()
    await set_mode(env, MODE_FORCE_OFF)
    rng = random.Random(34)
    for gap in range(6):
        line = line_in_set(env, 10, gap)
        env.read(0, line)
        await env.cycles(2 + gap)
        env.write(1, line, random_data(rng), mask=0xFF << (8 * (gap % 8)), stash_cost=3)
        await settle(env, line)
        write = commits_for(env, line, (OP_WRITE,))[-1]
        fill = fill_of(env, line)
        dut._log.info("gap %d: stash %s, fill stash %d cost %d", gap, outcome_names([write]),
                      fill["stash"], cost_after(env, fill))
        assert outcome_names([write]) == ["MERGE"] and write["stash"] == 1, write
        assert fill["stash"] == 0 and cost_after(env, fill) == 1, fill
    assert env.stash_events == 0, f"{env.stash_events} stash allocation events for merges"
    env.check()


@cocotb.test()
async def merge_into_stash(dut):
    """A core read or write that merges into a stash's miss leaves the stash cost."""
    env = SliceEnv(dut, latency=40)
    await env.start()
    await set_mode(env, MODE_FORCE_OFF)
    rng = random.Random(35)
    for gap in range(6):
        line = line_in_set(env, 11, gap)
        cost = (0, 3, 2)[gap % 3]
        env.write(0, line, random_data(rng), mask=0xFF, stash_cost=cost)
        await env.cycles(2 + gap)
        if gap % 2:
            env.write(1, line, random_data(rng), mask=0xFF00)
        else:
            env.read(1, line)
        await settle(env, line)
        merged = [c for c in commits_for(env, line, (OP_READ, OP_WRITE)) if c["tag"] >> 8 == 1]
        fill = fill_of(env, line)
        dut._log.info("gap %d: core op %s, fill stash %d cost %d", gap, outcome_names(merged),
                      fill["stash"], cost_after(env, fill))
        assert outcome_names(merged) == ["MERGE"] and merged[0]["stash"] == 0, merged
        assert fill["stash"] == 1 and cost_after(env, fill) == cost
    env.check()


@cocotb.test()
async def stash_random_traffic(dut):
    """Stash writes of random cost mixed with reads and partial and full writes on hot lines."""
    env = SliceEnv(dut, latency=25, rsp_ready_prob=0.8)
    await env.start(way_mask=masks(p1=0x000F))
    rng = random.Random(36)
    lines = [line_in_set(env, rng.randrange(4), rng.randrange(40)) for _ in range(100)]
    for step in range(3000):
        port = rng.randrange(4)
        line = rng.choice(lines)
        part = rng.randrange(2)
        kind = rng.random()
        if kind < 0.4:
            env.read(port, line, mask=rng.choice([FULL, 0xFF, 0xFFFF_0000]), part=part)
        elif kind < 0.6:
            env.write(port, line, random_data(rng), mask=rng.choice([FULL, 0xFF << 8, 0x0F]), part=part)
        else:
            env.write(port, line, random_data(rng), mask=rng.choice([FULL, 0xFF << 16, 0x3C, 0xFFFF]),
                      part=part, stash_cost=rng.randrange(4))
        if step % 500 == 0:
            env.dut.mode.value = rng.choice([MODE_AUTO, MODE_FORCE_ON, MODE_FORCE_OFF])
            dut._log.info("step %d, %d outstanding, %d stash misses", step, len(env.outstanding),
                          env.stash_allocs)
        while len(env.outstanding) > 24:
            await env.cycles(1)
        await env.cycles(rng.choice([0, 0, 1, 2]))
    await env.wait_idle()
    for line in lines:
        env.read(0, line)
    await env.wait_idle()
    stash_fills = sum(1 for c in env.commits if c["kind"] == OP_FILL and c["stash"])
    dut._log.info("%d commits, %d stash misses, %d stash fills", len(env.commits), env.stash_allocs,
                  stash_fills)
    assert env.stash_allocs > 20 and stash_fills == env.stash_allocs
    env.check()
