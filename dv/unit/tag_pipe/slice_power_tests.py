"""Slice unit tests for way power-down: victim eligibility, lookup gating, RAM shutdown and the drain."""

import os
import random

import cocotb

from slice_env import (
    FILTER_ALL, FILTER_WAYS, MAINT_CLEAN, MAINT_CLEAN_INV, OP_FILL, OP_MAINT, OP_READ, OP_WRITE,
    OUT_MAINT, OUT_MISS, OUT_REPLAY, OUTCOME_NAMES, SliceEnv,
)
from slice_error_tests import TagCode, tag_row
from slice_tests import line_in_set, masks, random_data

FULL = (1 << 64) - 1
WAKE = 12


def all_ways(env):
    return (1 << env.num_ways) - 1


def ways_of(value, env):
    return [w for w in range(env.num_ways) if (value >> w) & 1]


def way_of(env, line):
    held = [w for (_, w), other in env.occupant.items() if other == line]
    return held[0] if held else None


def names(commits):
    return [OUTCOME_NAMES[c["outcome"]] for c in commits]


def tag_code(env, line):
    """Stored tag row of a line, with correct check bits."""
    code = TagCode(env.num_sets)
    tag = line >> (env.num_sets.bit_length() - 1)
    check = 0
    for bit in range(code.tag_w):
        if (tag >> bit) & 1:
            check ^= code.columns[bit]
    return (check << code.tag_w) | tag


class RamWatch:
    """Notes every request that reaches the RAM wrapper of a way that is shut down or not looked up."""

    def __init__(self, dut, env):
        self.env = env
        self.tags = [dut.u_slice.u_pipe.u_lookup.u_tags.g_way[w].u_ram for w in range(env.num_ways)]
        self.data = [dut.u_slice.u_data.g_way[w].u_ram for w in range(env.num_ways)]
        self.bad = []
        self.seen = [0] * env.num_ways
        env.watchers.append(self.sample)

    def sample(self):
        power = self.env.recent[self.env.cycle]["power"]
        for w in range(self.env.num_ways):
            tag_req = int(self.tags[w].req.value)
            data_req = int(self.data[w].req.value)
            if not (tag_req or data_req):
                continue
            self.seen[w] += 1
            looked_up = (power["lookup"] >> w) & 1
            shut = (power["shutdown"] >> w) & 1
            if shut or not looked_up:
                self.bad.append((self.env.cycle, w, "tag" if tag_req else "data", looked_up, shut))


async def fill_sets(env, rng, sets, count, parts=(0,), dirty_every=2, first=0):
    """Bring count lines into each set, every dirty_every-th one dirty, partitions in turn."""
    lines = []
    for set_index in sets:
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
    """Read every line once, with at most 64 reads outstanding, as a port has 128 read entries."""
    for index, line in enumerate(lines):
        while len(env.outstanding) >= 64:
            await env.cycles(1)
        env.read(index % 4, line)
    await env.wait_idle()


@cocotb.test()
async def victims_follow_the_ways_on(dut):
    """Misses take only ways that were on in the cycle before, also when the mask and the ways on change
    while the miss waits in stage D."""
    seed = int(os.environ.get("SLICE_SEED", "17"))
    env = SliceEnv(dut, latency=25, rsp_ready_prob=0.25, seed=seed, jitter=10)
    env.check_victims = True
    await env.start()
    rng = random.Random(seed)
    every = all_ways(env)
    sets = [1, 2, 3 % env.num_sets]
    lines = [line_in_set(env, s, i) for s in sets for i in range(env.num_ways + 8)]
    parts = 3

    def legal(on, mask_words):
        return all(on & mask_words[p] for p in range(parts))

    async def traffic():
        for step in range(2500):
            port = rng.randrange(4)
            line = rng.choice(lines)
            part = rng.randrange(parts)
            if rng.random() < 0.55:
                env.read(port, line, part=part)
            else:
                env.write(port, line, random_data(rng), mask=rng.choice([FULL, 0xFF, 0xF00F]), part=part)
            if step % 500 == 0:
                dut._log.info("step %d, %d outstanding, %d victims checked", step, len(env.outstanding),
                              env.victims_checked)
            while len(env.outstanding) > 50:
                await env.cycles(1)
            await env.cycles(rng.choice([0, 0, 1, 2]))

    task = cocotb.start_soon(traffic())
    mask_words = [every] * 16
    changes = 0
    while not task.done():
        await env.cycles(rng.choice([1, 1, 2, 3, 5]))
        on = rng.getrandbits(env.num_ways) | (1 << rng.randrange(env.num_ways))
        if rng.random() < 0.3:
            mask_words = [every] * 16
            for p in range(parts):
                mask_words[p] = rng.getrandbits(env.num_ways) | (1 << rng.randrange(env.num_ways))
        if not legal(on, mask_words):
            on |= mask_words[0] | mask_words[1] | mask_words[2]
        env.set_way_power(eligible=on)
        env.set_way_masks(sum(word << (16 * p) for p, word in enumerate(mask_words)))
        changes += 1
    await task
    env.set_way_power(eligible=every)
    env.set_way_masks(masks())
    await env.wait_idle()
    await read_back(env, lines)
    misses = sum(1 for c in env.commits if c["outcome"] == OUT_MISS)
    dut._log.info("%d changes of the ways on, %d misses, %d checked against the victim rule, %d of them "
                  "after a change while waiting in stage D", changes, misses, env.victims_checked,
                  env.victims_after_change)
    assert env.victims_checked == misses, "a miss went unchecked"
    assert env.victims_after_change, "no miss waited in stage D across a change of the ways on or masks"
    env.check()


@cocotb.test()
async def woken_way_taken_first(dut):
    """A way that wakes holds invalid lines, so the next miss of a full set takes it, and its tag RAM's
    contents neither hit nor raise a tag error."""
    env = SliceEnv(dut, latency=20)
    env.check_victims = True
    every = all_ways(env)
    first, second = 3, env.num_ways - 2
    off = (1 << first) | (1 << second)
    await env.start(way_power={"lookup": every & ~off, "eligible": every & ~off, "shutdown": off})
    rng = random.Random(23)
    watch = RamWatch(dut, env)

    dut._log.info("fill sets 0 to 3 with every way that is on, and set 4 with three lines")
    full_sets = [0, 1, 2, 3]
    lines = await fill_sets(env, rng, full_sets, env.num_ways - 2)
    lines += await fill_sets(env, rng, [4], 3, first=20)
    for set_index in full_sets:
        held = sorted(w for (s, w) in env.occupant if s == set_index)
        assert held == ways_of(every & ~off, env), f"set {set_index} holds ways {held}"

    dut._log.info("wake way %d: RAMs on, then looked up and eligible %d cycles later", first, WAKE)
    env.set_way_power(shutdown=1 << second)
    await env.cycles(1)
    newcomers = [line_in_set(env, s, 40) for s in full_sets]
    for set_index, line in zip(full_sets, newcomers):
        tag_row(dut, set_index, first).value = tag_code(env, line)
    tag_row(dut, 4, first).value = tag_code(env, line_in_set(env, 4, 41)) ^ 0b11
    await env.cycles(WAKE)
    env.set_way_power(lookup=every & ~(1 << second), eligible=every & ~(1 << second))

    start = len(env.commits)
    for index, line in enumerate(newcomers):
        env.read(index % 4, line)
    await env.wait_idle()
    misses = [c for c in env.commits[start:] if c["kind"] == OP_READ and c["outcome"] != OUT_REPLAY]
    dut._log.info("newcomers: %s in ways %s", names(misses), [c["way"] for c in misses])
    assert names(misses) == ["MISS"] * len(newcomers), names(misses)
    assert all(c["way"] == first and not c["evict"] for c in misses), "the woken way was not taken first"

    dut._log.info("set 4: misses fill its invalid ways before any eviction")
    resident = {w for (s, w) in env.occupant if s == 4}
    start = len(env.commits)
    env.set_way_power(shutdown=0)
    await env.cycles(WAKE)
    env.set_way_power(lookup=every, eligible=every)
    extra = [line_in_set(env, 4, 41 + index) for index in range(env.num_ways - 3)]
    for line in extra:
        env.read(0, line)
        await env.wait_idle()
    misses = [c for c in env.commits[start:] if c["kind"] == OP_READ and c["outcome"] == OUT_MISS]
    taken = [c["way"] for c in misses]
    dut._log.info("set 4 misses took ways %s", taken)
    assert sorted(taken) == sorted(set(range(env.num_ways)) - resident), f"ways {taken}, resident {resident}"
    assert second in taken and not any(c["evict"] for c in misses)
    assert not env.tag_errs, f"tag errors from a woken way: {env.tag_errs}"
    assert not watch.bad, f"RAM requests to ways not looked up or shut down: {watch.bad[:4]}"
    await read_back(env, lines + newcomers + extra)
    env.check()


@cocotb.test()
async def line_in_way_not_looked_up(dut):
    """A line in a way that is not looked up is never hit, never checked and never acted on, and the way's
    RAMs see no request."""
    env = SliceEnv(dut, latency=20)
    env.check_victims = True
    await env.start()
    rng = random.Random(29)
    every = all_ways(env)
    watch = RamWatch(dut, env)
    sets = [5, 6]
    lines = await fill_sets(env, rng, sets, env.num_ways, dirty_every=3)
    gated = way_of(env, lines[0])
    held = {s: env.occupant[(s, gated)] for s in sets}
    dut._log.info("way %d holds %s, now waking with its RAMs on", gated, [hex(line) for line in held.values()])

    env.set_way_power(lookup=every & ~(1 << gated), eligible=every & ~(1 << gated))
    env.forget_way(gated)
    await env.cycles(2)

    # Errors in the gated way's tags, one correctable and one not
    tag_row(dut, sets[0], gated).value = int(tag_row(dut, sets[0], gated).value) ^ (1 << 2)
    tag_row(dut, sets[1], gated).value = int(tag_row(dut, sets[1], gated).value) ^ 0b101

    start = len(env.commits)
    env.read(0, held[sets[0]])
    env.write(1, held[sets[1]], random_data(rng), mask=0x0F)
    await env.wait_idle()
    ops = [c for c in env.commits[start:] if c["kind"] in (OP_READ, OP_WRITE)]
    dut._log.info("read and partial write of the gated lines: %s in ways %s", names(ops),
                  [c["way"] for c in ops])
    assert names(ops) == ["MISS", "MISS"], names(ops)
    assert all(c["way"] != gated for c in ops)

    dut._log.info("clean every line of both sets")
    env.set_maint_cfg(MAINT_CLEAN, FILTER_ALL)
    for set_index in sets:
        env.maint_set(set_index)
    await env.wait_idle()
    assert not env.tag_errs, f"tag errors from a way not looked up: {env.tag_errs}"
    assert not [c for c in env.commits[start:] if c["kind"] == OP_MAINT and c["evict"] and c["way"] == gated]
    assert not watch.bad, f"RAM requests to a way not looked up: {watch.bad[:4]}"
    others = [line for line in lines if line not in held.values()]
    await read_back(env, others + list(held.values()))
    env.check()


@cocotb.test()
async def held_tag_of_way_not_looked_up_never_hits(dut):
    """A way that leaves lookup keeps its last tag read on the RAM output and its valid bits, and a
    read of that very line still misses."""
    env = SliceEnv(dut, latency=20)
    env.check_victims = True
    await env.start()
    rng = random.Random(31)
    every = all_ways(env)
    watch = RamWatch(dut, env)
    set_index = 9
    lines = await fill_sets(env, rng, [set_index], env.num_ways, dirty_every=0)

    # Leave the line's tag on the output of its way's tag RAM
    line = lines[0]
    gated = way_of(env, line)
    start = len(env.commits)
    env.read(0, line)
    await env.wait_idle()
    hits = [c for c in env.commits[start:] if c["kind"] == OP_READ]
    assert names(hits) == ["HIT"] and hits[0]["way"] == gated, (names(hits), hits)
    dut._log.info("line %s hit in way %d, whose tag RAM now holds its tag on the output", hex(line), gated)

    # Take the way out of lookup with its RAMs on, as while it wakes
    env.set_way_power(lookup=every & ~(1 << gated), eligible=every & ~(1 << gated))
    env.forget_way(gated)
    await env.cycles(2)

    # Read the same line again
    start = len(env.commits)
    env.read(1, line)
    await env.wait_idle()
    ops = [c for c in env.commits[start:] if c["kind"] == OP_READ]
    dut._log.info("read of the same line: %s in ways %s", names(ops), [c["way"] for c in ops])
    assert names(ops) == ["MISS"], names(ops)
    assert all(c["way"] != gated for c in ops)
    assert not watch.bad, f"RAM requests to a way not looked up: {watch.bad[:4]}"
    await read_back(env, lines)
    env.check()


def expected_ops(env, set_index, leaving):
    """Set ops of a clean-invalidate walk of one set: one per further dirty way and per partition."""
    parts = {}
    for (s, w), line in env.occupant.items():
        if s == set_index and (leaving >> w) & 1:
            part = env.occupant_part.get((s, w), 0)
            parts[part] = parts.get(part, 0) + (line in env.dirty)
    return max(1, sum(max(1, dirty) for dirty in parts.values()))


@cocotb.test()
async def drain_of_leaving_ways(dut):
    """A clean-invalidate set walk with the way filter writes back the dirty lines of the leaving ways, drops
    their clean ones, waits for their pending ways and leaves every other way alone."""
    env = SliceEnv(dut, latency=20)
    env.check_victims = True
    await env.start()
    rng = random.Random(31)
    every = all_ways(env)
    leaving_ways = [2, 5, 6, env.num_ways - 1]
    leaving = sum(1 << w for w in leaving_ways)
    lines = await fill_sets(env, rng, range(env.num_sets), env.num_ways, parts=(1, 2, 3, 1),
                            dirty_every=2)

    dut._log.info("a slow write miss into leaving way 5 of set 3, and a self-fill in set 8")
    pending_set, self_fill_set = 3, 8 % env.num_sets
    env.set_way_masks(masks(p0=1 << 5))
    env.mem.latency = 400
    slow_line = line_in_set(env, pending_set, 30)
    env.write(0, slow_line, random_data(rng), mask=0xFF00)
    reads = env.mem.reads
    while env.mem.reads == reads:
        await env.cycles(1)
    env.mem.latency = 20
    env.set_way_masks(masks())
    assert env.pending_ways.get((pending_set, 5)) == slow_line, "the slow miss did not take way 5"
    target = next(line for (s, w), line in env.occupant.items() if s == self_fill_set and (leaving >> w) & 1)
    env.write(1, target, random_data(rng), mask=0x0F00)
    await env.cycles(1)

    dut._log.info("drop ways %s from the ways on and walk every set", leaving_ways)
    env.set_way_power(eligible=every & ~leaving)
    await env.cycles(2)
    before = {line for (_, w), line in env.occupant.items() if not (leaving >> w) & 1}
    dirty_before = {line for line in before if line in env.dirty}
    written_sets = [10 % env.num_sets, 12 % env.num_sets]
    counts = {s: expected_ops(env, s, leaving) for s in range(env.num_sets)
              if s not in [pending_set, self_fill_set] + written_sets}
    leaving_dirty = {line for (_, w), line in env.occupant.items() if (leaving >> w) & 1 and line in env.dirty}
    writes_before = len(env.mem.writes)
    start = len(env.commits)
    env.set_maint_cfg(MAINT_CLEAN_INV, FILTER_WAYS, ways=leaving)
    for set_index in range(env.num_sets):
        env.maint_set(set_index)

    # Traffic on lines of other ways while the walk runs, and writes to leaving ways that meet the walk
    for index, line in enumerate(rng.sample(sorted(before), 12)):
        env.read(index % 4, line)
    for set_index in written_sets:
        for (s, w), line in sorted(env.occupant.items()):
            if s == set_index and (leaving >> w) & 1:
                env.write(w % 4, line, random_data(rng), mask=0xFF << 8)
    await env.wait_idle()

    walk = [c for c in env.commits[start:] if c["kind"] == OP_MAINT]
    for set_index in range(env.num_sets):
        ops = [c for c in walk if c["line"] % env.num_sets == set_index]
        done = [c for c in ops if c["outcome"] == OUT_MAINT]
        starts = [c["line"] // env.num_sets for c in done]
        if set_index in counts:
            assert len(done) == counts[set_index], \
                f"set {set_index}: {len(done)} ops, expected {counts[set_index]}"
        assert starts[0] == 0 and starts == sorted(set(starts)), f"set {set_index}: start ways {starts}"
    waits = [c for c in walk if c["line"] % env.num_sets == pending_set]
    fill = [c for c in env.commits[start:] if c["kind"] == OP_FILL and c["line"] == slow_line]
    dut._log.info("set %d: %s, fill of way 5 in cycle %d", pending_set, names(waits), fill[0]["cycle"])
    assert waits[0]["outcome"] == OUT_REPLAY, "the walk did not wait for the pending leaving way"
    assert [c for c in waits if c["outcome"] == OUT_MAINT][0]["cycle"] > fill[0]["cycle"]
    written = [line for _, line, _ in env.mem.writes[writes_before:]]
    assert slow_line in written, "the line filled into the leaving way was not written back"
    assert leaving_dirty <= set(written), f"dirty lines left unwritten: {leaving_dirty - set(written)}"
    left = [(s, w) for (s, w) in env.occupant if (leaving >> w) & 1]
    assert not left, f"lines left in leaving ways: {left[:4]}"
    after = {line for (_, w), line in env.occupant.items() if not (leaving >> w) & 1}
    assert before <= after, "a line of a way that stays on was dropped"
    assert dirty_before <= env.dirty, "a dirty line of a way that stays on was cleaned"
    dut._log.info("%d walk ops, %d write-backs, %d re-entries", len(walk), len(written),
                  sum(1 for c in walk if c["outcome"] == OUT_MAINT and c["line"] >= env.num_sets))
    await read_back(env, lines + [slow_line])
    env.check()


@cocotb.test()
async def power_cycle_under_traffic(dut):
    """Ways leave and join in turn, with the drain, shutdown and wake in the order of a transition, under
    random traffic."""
    seed = int(os.environ.get("SLICE_SEED", "37"))
    env = SliceEnv(dut, latency=25, rsp_ready_prob=0.7, seed=seed, jitter=8)
    env.check_victims = True
    await env.start()
    rng = random.Random(seed)
    every = all_ways(env)
    watch = RamWatch(dut, env)
    sets = [0, 1, 2 % env.num_sets]
    lines = [line_in_set(env, s, i) for s in sets for i in range(env.num_ways + 6)]
    state = {"on": every, "stop": False}

    async def traffic():
        step = 0
        while not state["stop"]:
            port = rng.randrange(4)
            line = rng.choice(lines)
            if rng.random() < 0.5:
                env.read(port, line)
            else:
                env.write(port, line, random_data(rng), mask=rng.choice([FULL, 0xFF, 0x0F]))
            step += 1
            while len(env.outstanding) > 40:
                await env.cycles(1)
            await env.cycles(rng.choice([0, 1, 2, 4]))

    task = cocotb.start_soon(traffic())
    transitions = 0
    for _ in range(6):
        on = state["on"]
        new = rng.getrandbits(env.num_ways)
        if not new & on:
            new |= 1 << rng.choice(ways_of(on, env))
        joining = new & ~on
        leaving_ways = on & ~new
        dut._log.info("transition %d: ways on %s, leaving %s, joining %s", transitions, ways_of(on, env),
                      ways_of(leaving_ways, env), ways_of(joining, env))

        # Leaving ways drain while looked up, joining ways wait shut down
        env.set_way_power(eligible=on & new)
        if leaving_ways:
            env.set_maint_cfg(MAINT_CLEAN_INV, FILTER_WAYS, ways=leaving_ways)
            for set_index in range(env.num_sets):
                env.maint_set(set_index)
        await env.cycles(rng.randrange(1, 30))
        env.set_way_power(shutdown=env.power["shutdown"] & ~joining)
        waited = 0
        while env.maint_queue or env.maint_inflight:
            await env.cycles(1)
            waited += 1
            assert waited < 50000, "drain did not finish"

        # Wait for the B of every write-back entry that held a line after the last op
        await env.cycles(1)
        busy = int(dut.maint_wb_busy.value)
        while busy:
            await env.cycles(1)
            busy &= int(dut.maint_wb_busy.value)
        left = [(s, w) for (s, w) in env.occupant if (leaving_ways >> w) & 1]
        assert not left, f"lines left in leaving ways after the drain: {left[:4]}"
        env.set_way_power(lookup=env.power["lookup"] & ~leaving_ways,
                          shutdown=env.power["shutdown"] | leaving_ways)
        await env.cycles(WAKE)
        env.set_way_power(lookup=new, eligible=new)
        state["on"] = new
        transitions += 1
        await env.cycles(rng.randrange(50, 200))
    state["stop"] = True
    await task
    await env.wait_idle()
    await read_back(env, lines)
    dut._log.info("%d transitions, %d misses checked, RAM requests per way %s", transitions,
                  env.victims_checked, watch.seen)
    assert not watch.bad, f"RAM requests to ways not looked up or shut down: {watch.bad[:4]}"
    env.check()


@cocotb.test()
async def access_in_shutdown_is_flagged(dut):
    """Drive a way shut down while it is still looked up, which no controller does, and let the slice read
    its RAMs: the bound checkers must stop the simulation."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(43)
    line = line_in_set(env, 7, 0)
    env.write(0, line, random_data(rng))
    await env.wait_idle()
    way = way_of(env, line)
    target = os.environ.get("SHUTDOWN_TARGET", "tag")
    dut._log.info("line %#x in way %d, shutting down its %s RAM while the way is looked up", line, way, target)
    if target == "tag":
        env.set_way_power(shutdown=1 << way)
        env.read(0, line)
    else:
        # Let the read pass its tag lookup, then shut the way down as the hit reaches the data RAM
        env.read(0, line)
        while env.last_commit is None or env.last_commit["kind"] != OP_READ:
            await env.cycles(1)
        env.set_way_power(shutdown=1 << way)
    await env.cycles(20)
    raise AssertionError("no checker flagged the access to a RAM that is shut down")
