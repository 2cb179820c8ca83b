"""Partition masks: victims inside the mask, lines outside a shrunk mask stay resident."""

import random

import cocotb

from llc_agents import TestbenchError, ready_pattern
from llc_env import PART_MAP_PER_REG, LlcEnv, Registers
from llc_stimulus import Stimulus, scaled
from top_maint import Maint


class VictimCheck:
    """Every allocation of a request must pick a way inside its partition's mask."""

    def __init__(self, env, masks, part_of_user):
        self.env = env
        self.masks = masks
        self.part_of_user = part_of_user
        self.allocations = 0

    def __call__(self, record):
        if record["outcome_name"] != "miss" or record["kind_name"] not in ("read", "write"):
            return
        txn = self.env.by_seq.get((record["tag_port"], record["tag_write"] == 1, record["seq"]))
        if txn is None:
            raise TestbenchError(f"commit of an unknown request: {record}")
        part = self.part_of_user(txn.user)
        mask = self.masks[part]
        self.allocations += 1
        if not mask >> record["way"] & 1:
            raise TestbenchError(f"{txn.describe()} took way {record['way']} outside mask {mask:#x} of "
                                 f"partition {part} in slice {record['slice']}")


@cocotb.test()
async def victims_stay_inside_masks(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    regs = Registers(env)
    rng = random.Random(env.seed + 51)
    stim = Stimulus(env, rng)
    ways = env.build.ways
    parts = env.build.parts

    # Split the ways between partitions, requesters spread over them
    masks = {}
    for part in range(parts):
        width = max(1, ways // parts)
        low = (part * width) % ways
        mask = ((1 << width) - 1) << low & ((1 << ways) - 1) or 1
        if part == 0:
            mask = 0x3 if parts == 1 else mask
        masks[part] = mask
        assert not await regs.set_way_mask(part, mask)
    users = {}
    for user in range(64):
        users[user] = user % parts
        await regs.set_part(user, users[user])
    env.log.info("masks %s", {part: hex(mask) for part, mask in masks.items()})
    check = VictimCheck(env, masks, lambda user: users[user])
    env.commit_hooks.append(check)

    # Misses from every partition into a few sets
    pool = [env.addr_for(s, set_index, tag + 1) // 64 for s in range(env.slices) for set_index in (1, 2)
            for tag in range(ways + 2)]
    for index in range(scaled(600)):
        env.send(index % 4, stim.burst(rng.choice(pool), rng.random() < 0.3, ident=rng.randrange(8),
                                       user=rng.randrange(64)))
        if index % 100 == 99:
            await env.drain()
            env.log.info("%d requests, %d allocations checked", index + 1, check.allocations)
    await env.drain()
    assert check.allocations > 0, "no allocation was seen"
    await env.end()


@cocotb.test()
async def shrunk_mask_keeps_lines_resident(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    regs = Registers(env)
    rng = random.Random(env.seed + 53)
    stim = Stimulus(env, rng)
    ways = env.build.ways

    # Fill one set of slice 0 with every way from partition 0
    lines = [env.addr_for(0, 5 % env.build.sets, tag + 1) // 64 for tag in range(ways)]
    for line in lines:
        env.send(0, stim.full_line_write(line, ident=1, user=0))
    await env.drain()
    for line in lines:
        env.send(1, stim.full_line_read(line, ident=2, user=0))
    await env.drain()

    # Shrink the mask to way 0: every line must still hit
    assert not await regs.set_way_mask(0, 0x1)
    await env.cycles(4)
    outcomes = []
    env.commit_hooks.append(lambda record: outcomes.append(record))
    hits_before = len(outcomes)
    reads = [env.send(2, stim.full_line_read(line, ident=3, user=0)) for line in lines]
    await env.drain()
    misses = [record for record in outcomes[hits_before:] if record["outcome_name"] != "hit"]
    env.log.info("after the mask shrank: %d reads, %d did not hit", len(reads), len(misses))
    assert not misses, f"{len(misses)} resident lines did not hit after the mask shrank, first {misses[0]}"

    # New misses in that set may only take way 0
    check = VictimCheck(env, {0: 0x1}, lambda user: 0)
    env.commit_hooks.append(check)
    for tag in range(4):
        env.send(3, stim.full_line_read(env.addr_for(0, 5 % env.build.sets, 100 + tag) // 64, ident=4, user=0))
    await env.drain()
    assert check.allocations == 4, f"{check.allocations} allocations seen, expected 4"
    await env.end()



@cocotb.test()
async def masks_change_under_random_traffic(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 6000
    env.progress_every = 4000
    await env.start()
    regs = Registers(env)
    maint = Maint(env)
    rng = random.Random(env.seed + 57)
    stim = Stimulus(env, rng)
    ways = env.build.ways
    parts = env.build.parts
    every_way = (1 << ways) - 1

    # Memory with random latency and stalls, random R and B ready
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.7
        mem.aw_ready_prob = 0.6
        mem.w_ready_prob = 0.7
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.8)
        port.bready_fn = ready_pattern(port.rng, 0.7)
        port.ar_gap = 0.3
        port.aw_gap = 0.3

    def random_mask():
        choice = rng.random()
        if choice < 0.25:
            return 1 << rng.randrange(ways)
        if choice < 0.4:
            return every_way
        return rng.randrange(1, every_way + 1)

    def random_map():
        value = 0
        for nibble in range(PART_MAP_PER_REG):
            value |= rng.randrange(parts) << (4 * nibble)
        return value

    # Three sets per slice with more lines than ways
    pool = [env.addr_for(s, set_index % env.build.sets, 0x80 + tag) // 64 for s in range(env.slices)
            for set_index in (4, 9, 30) for tag in range(ways + 3)]
    total = scaled(800)
    sent = 0
    changes = 0
    while sent < total:
        for _ in range(min(rng.randrange(20, 80), total - sent)):
            env.send(rng.randrange(4), stim.burst(rng.choice(pool), rng.random() < 0.45, ident=rng.randrange(8),
                                                  user=rng.randrange(64), density=rng.choice([1.0, 0.5])))
            sent += 1

        # Rewrite masks and the requester map while the requests are in flight
        # The scoreboard sees each write in the cycle it completes, because traffic goes on behind it.
        await env.cycles(rng.randrange(5, 60))
        for _ in range(rng.randrange(1, 4)):
            if rng.random() < 0.7:
                address, value = regs.regs["way_mask_base"] + 4 * rng.randrange(parts), random_mask()
            else:
                address, value = regs.regs["part_map_base"] + 4 * rng.randrange(8), random_map()
            assert not await maint.write(address, value)
            changes += 1
        if rng.random() < 0.3:
            await env.drain()
        env.log.info("%d of %d requests sent, %d mask or map writes", sent, total, changes)
    await env.drain()

    # Open every mask again so that the end checks see a usable cache
    for part in range(parts):
        assert not await maint.write(regs.regs["way_mask_base"] + 4 * part, every_way)
    await env.end()


async def read_counter(env, part, offset):
    base = 0x1000 + 32 * part + offset
    low = await env.reg_read(base)
    high = await env.reg_read(base + 4) if offset < 0x18 else 0
    return low | high << 32


@cocotb.test()
async def counters_with_every_slice_hitting_one_partition(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    regs = Registers(env)
    stim = Stimulus(env, random.Random(env.seed + 55))
    part = min(1, env.build.parts - 1)
    for core in range(32):
        env.cores.configure(core, rate=0.0)
    for user in range(64):
        await regs.set_part(user, part)

    async def snapshot():
        return {name: await read_counter(env, part, offset)
                for name, offset in (("hit", 0x00), ("miss", 0x08), ("hcf", 0x10), ("occupancy", 0x18))}

    # Misses of new lines in every slice: each one a miss, a high-cost fill and a new resident line
    lines = [line for s in range(env.slices) for line in env.lines_in_slice(s, 8, start=0x3000000 + 97 * s)]
    before = await snapshot()
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_read(line, ident=index % 8, user=index % 32))
    await env.drain()
    await env.cycles(8)
    after_miss = await snapshot()

    # Hits on those lines from all ports at once, every slice busy in the same cycles
    for round_index in range(4):
        for index, line in enumerate(lines):
            env.send((index + round_index) % 4, stim.full_line_read(line, ident=index % 8, user=index % 32))
    await env.drain()
    await env.cycles(8)
    after_hit = await snapshot()

    expected = {
        "miss": len(lines),
        "hcf": len(lines),
        "occupancy": len(lines),
        "hit": 0,
    }
    seen = {name: after_miss[name] - before[name] for name in expected}
    env.log.info("after %d misses: counter steps %s, expected %s", len(lines), seen, expected)
    assert seen == expected, f"partition {part} counters stepped {seen}, expected {expected}"
    seen_hits = after_hit["hit"] - after_miss["hit"]
    env.log.info("after %d hits: hit counter stepped %d", 4 * len(lines), seen_hits)
    assert seen_hits == 4 * len(lines), f"hit counter stepped {seen_hits}, expected {4 * len(lines)}"
    assert after_hit["miss"] == after_miss["miss"], "misses counted during the hits"
    await env.end()
