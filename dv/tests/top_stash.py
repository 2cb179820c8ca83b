"""Stash writes at the top level."""

import random
import re
from collections import Counter

import cocotb

from llc_agents import TestbenchError, make_write, ready_pattern
from llc_defs import BURST_INCR, LINE_BYTES, REGS, REPO, USER_IO, USER_STASH, stash_user
from llc_env import MODE_AUTO, MODE_FORCE_OFF, MODE_FORCE_ON, PART_MAP_PER_REG, LlcEnv, Registers, WatchdogError
from llc_stimulus import Stimulus, scaled
from top_maint import Maint

STASH_ENABLE = 0x002C
STASH_COUNTER_BASE = 0x1200
STASH_COUNTER_STRIDE = 8
IO_DEVICE = 6
CORE = 3


class StashRecords:
    """Stash commit records by case, and the flags of the writes that ask for a stash."""

    def __init__(self, env):
        self.env = env
        self.cases = Counter()
        self.flags = Counter()
        env.commit_hooks.append(self._seen)

    def _seen(self, record):
        if record["kind_name"] == "write":
            txn = self.env.by_seq.get((record["tag_port"], True, record["seq"]))
            asks = txn is not None and txn.user & (USER_IO | USER_STASH) == USER_IO | USER_STASH
            if asks and record["outcome_name"] != "replay":
                self.flags[record["stash"]] += 1
        if not record["stash"]:
            return
        name = f"{record['kind_name']} {record['outcome_name']}"
        if record["outcome_name"] in ("miss", "fill"):
            name += f" {record['src_name']}"
        self.cases[name] += 1

    def log(self, what):
        self.env.log.info("%s: stash records %s", what, dict(sorted(self.cases.items())))


async def setup(dut, offset, watchdog=4000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()

    # Frozen issued counts make every core read miss high cost, so it trains its counter from 1 to 2
    for core in range(32):
        env.cores.configure(core, rate=0.0)
    for mem in env.mems:
        mem.read_latency = 40
    return env, Registers(env), Stimulus(env, random.Random(env.seed + offset)), StashRecords(env)


async def settle(env, limit=20000):
    """Wait for every response and every fill."""
    await env.drain()
    start = env.cycle
    while env.pending_fills:
        await env.cycles(1)
        if env.cycle - start > limit:
            raise WatchdogError(f"{len(env.pending_fills)} fills outstanding after {limit} cycles")


def outcome(txn, name):
    """The commit record of a request with the given outcome."""
    records = [record for record in txn.commits if record["outcome_name"] == name]
    if len(records) != 1:
        seen = [record["outcome_name"] for record in txn.commits]
        raise TestbenchError(f"{txn.describe()} committed as {seen}, expected one {name}")
    return records[0]


def partial_stash(stim, line, cost, ident=3, requester=IO_DEVICE, user=None):
    """A write of a few bytes inside one 64-bit word, so that a miss fetches the line."""
    offset = 8 * stim.rng.randrange(8) + stim.rng.randrange(4)
    addr = line * LINE_BYTES + offset
    values = {addr + index: stim.rng.randrange(256) for index in range(3)}
    user = stash_user(requester, cost) if user is None else user
    return make_write(addr & ~31, values, 0, 5, BURST_INCR, id=ident, user=user)


def full_stash(stim, line, cost, ident=3, requester=IO_DEVICE):
    return stim.full_line_write(line, ident=ident, user=stash_user(requester, cost))


class SetProbe:
    """One set of one slice, filled with a background and a probe line, then pushed by read misses."""

    def __init__(self, env, stim, slice_index, set_index, tag_base):
        self.env = env
        self.stim = stim
        self.ways = env.build.ways
        self.slice = slice_index
        self.set = set_index % env.build.sets
        self.lines = [env.addr_for(slice_index, self.set, tag_base + tag) // LINE_BYTES for tag in range(2 * self.ways)]
        self.background = self.lines[:self.ways - 1]
        self.probe = self.lines[self.ways - 1]
        self.newcomers = iter(self.lines[self.ways:])
        self.probe_way = None

    async def fill_background(self, user):
        for line in self.background:
            self.env.send(0, self.stim.full_line_write(line, ident=1, user=user))
        await settle(self.env)

    async def send_probe(self, txn, port=1):
        self.env.send(port, txn)
        await settle(self.env)
        record = outcome(txn, "miss")
        self.probe_way = record["way"]
        return record

    async def evict_one(self):
        """Read a new line of the set and return the way that its miss took."""
        txn = self.env.send(2, self.stim.full_line_read(next(self.newcomers), ident=2, user=CORE))
        await settle(self.env)
        return outcome(txn, "miss")["way"]

    async def expect_first_victim(self, what):
        way = await self.evict_one()
        self.env.log.info("%s: first victim way %d, probe in way %d", what, way, self.probe_way)
        if way != self.probe_way:
            raise TestbenchError(f"{what}: the next miss took way {way}, expected the probe line's way "
                                 f"{self.probe_way} in slice {self.slice} set {self.set}")

    async def expect_survival(self, what, misses=None):
        misses = self.ways - 1 if misses is None else misses
        victims = [await self.evict_one() for _ in range(misses)]
        self.env.log.info("%s: %d misses took ways %s, probe in way %d", what, misses, victims, self.probe_way)
        if self.probe_way in victims:
            raise TestbenchError(f"{what}: the probe line in way {self.probe_way} was evicted by miss "
                                 f"{victims.index(self.probe_way) + 1} of {misses}")
        txn = self.env.send(3, self.stim.full_line_read(self.probe, ident=4, user=CORE))
        await settle(self.env)
        outcome(txn, "hit")


def check_flag(record, expected, what):
    if record["stash"] != expected:
        raise TestbenchError(f"{what}: commit record stash {record['stash']}, expected {expected}")


@cocotb.test()
async def full_line_stash_miss_at_every_cost(dut):
    env, regs, stim, records = await setup(dut, 301)

    # A probe at cost c below its background goes first, and one above it outlives the background
    for cost in range(4):
        background = cost + 1 if cost < 3 else 2
        probe = SetProbe(env, stim, cost % env.slices, 1 + cost, 0x100 + 0x40 * cost)
        await probe.fill_background(stash_user(IO_DEVICE, background))
        record = await probe.send_probe(full_stash(stim, probe.probe, cost))
        if record["src_name"] != "full":
            raise TestbenchError(f"full-line stash miss fetched its line from {record['src_name']}")
        check_flag(record, 1, "full-line stash miss")
        what = f"stash cost {cost} over background stashes at cost {background}"
        if cost < background:
            await probe.expect_first_victim(what)
        else:
            await probe.expect_survival(what)
    records.log("full-line misses")
    await env.end()


@cocotb.test()
async def partial_stash_miss_from_memory(dut):
    env, regs, stim, records = await setup(dut, 303)
    for cost in range(4):
        background = cost + 1 if cost < 3 else 2
        probe = SetProbe(env, stim, (cost + 1) % env.slices, 5 + cost, 0x300 + 0x40 * cost)
        await probe.fill_background(stash_user(IO_DEVICE, background))
        record = await probe.send_probe(partial_stash(stim, probe.probe, cost))
        if record["src_name"] != "mem":
            raise TestbenchError(f"partial stash miss took its line from {record['src_name']}, expected memory")
        what = f"partial stash cost {cost} over background stashes at cost {background}"
        if cost < background:
            await probe.expect_first_victim(what)
        else:
            await probe.expect_survival(what)
    records.log("partial misses")
    await env.end()


@cocotb.test()
async def partial_stash_miss_from_write_back_buffer(dut):
    env, regs, stim, records = await setup(dut, 305, watchdog=6000)
    ways = env.build.ways

    for index, cost in enumerate((3, 0)):
        s = index % env.slices
        probe = SetProbe(env, stim, s, 9 + index, 0x500 + 0x40 * index)

        # Dirty every way with core writes at cost 1, then evict one while memory takes no writes
        await probe.fill_background(CORE)
        last = probe.probe
        env.send(0, stim.full_line_write(last, ident=1, user=CORE))
        await settle(env)
        fills = {}
        for line in probe.background + [last]:
            fills[line] = [record for record in env.commits if record["line"] == line][-1]["way"]
        env.mems[s].stall_writes_until = env.cycle + 3000
        victim_way = await probe.evict_one()
        evicted = next(line for line, way in fills.items() if way == victim_way)

        # Stash part of the evicted line while its write-back waits for memory
        txn = partial_stash(stim, evicted, cost)
        env.send(1, txn)
        await settle(env)
        record = outcome(txn, "miss")
        env.log.info("stash cost %d of line %#x evicted from way %d: miss from %s into way %d", cost, evicted,
                     victim_way, record["src_name"], record["way"])
        if record["src_name"] != "wbuf":
            raise TestbenchError(f"stash of a line in the write-back buffer took it from {record['src_name']}")
        check_flag(record, 1, "stash miss from the write-back buffer")
        env.mems[s].stall_writes_until = env.cycle
        await env.drain_memory()

        # The other background lines are at cost 0 now, so a stash at 3 outlives all of them
        probe.probe = evicted
        probe.probe_way = record["way"]
        if cost == 3:
            await probe.expect_survival(f"stash cost {cost} from the write-back buffer", ways - 2)
    records.log("write-back buffer")
    await env.end()


@cocotb.test()
async def core_read_merged_into_stash_miss(dut):
    env, regs, stim, records = await setup(dut, 307)

    for index, cost in enumerate((0, 3)):
        s = index % env.slices
        probe = SetProbe(env, stim, s, 3 + index, 0x700 + 0x40 * index)
        await probe.fill_background(stash_user(IO_DEVICE, 2))

        # Hold the stash's fetch long enough for a core read of the line to merge
        env.mems[s].read_latency = 300
        stash = env.send(1, partial_stash(stim, probe.probe, cost))
        while stash.accept_cycle is None or not stash.commits:
            await env.cycles(1)
        read = env.send(2, stim.full_line_read(probe.probe, ident=5, user=CORE))
        await settle(env)
        env.mems[s].read_latency = 40
        probe.probe_way = outcome(stash, "miss")["way"]
        merge = outcome(read, "merge")
        check_flag(merge, 0, "core read merged into a stash miss")
        what = f"stash cost {cost} with a core read merged"
        if cost < 2:
            await probe.expect_first_victim(what)
        else:
            await probe.expect_survival(what)
    records.log("core reads merged")
    await env.end()


@cocotb.test()
async def stash_hit_on_core_line(dut):
    env, regs, stim, records = await setup(dut, 309)

    # A core read miss leaves cost 2, a stash at cost 0 that hits it raises it to 3
    for index, partial in enumerate((False, True)):
        s = index % env.slices
        probe = SetProbe(env, stim, s, 6 + index, 0x900 + 0x40 * index)
        read = env.send(0, stim.full_line_read(probe.probe, ident=2, user=CORE))
        await settle(env)
        probe.probe_way = outcome(read, "miss")["way"]
        await probe.fill_background(CORE)
        if partial:
            stash = env.send(1, partial_stash(stim, probe.probe, 0))
            await settle(env)
            record = outcome(stash, "self_fill")
        else:
            stash = env.send(1, full_stash(stim, probe.probe, 0))
            await settle(env)
            record = outcome(stash, "hit")
        check_flag(record, 1, "stash that hits")
        await probe.expect_survival("stash cost 0 " + ("self-fill" if partial else "hit") + " on a core line")
    records.log("hits")
    await env.end()


@cocotb.test()
async def stash_merged_into_core_read_miss(dut):
    env, regs, stim, records = await setup(dut, 311)

    for index, partial in enumerate((True, False)):
        s = index % env.slices
        probe = SetProbe(env, stim, s, 8 + index, 0xB00 + 0x40 * index)
        await probe.fill_background(CORE)

        # The fill of the core's miss keeps its learned cost 2, whatever the stash cost that merged
        env.mems[s].read_latency = 300
        read = env.send(0, stim.full_line_read(probe.probe, ident=2, user=CORE))
        while not read.commits:
            await env.cycles(1)
        stash = partial_stash(stim, probe.probe, 0) if partial else full_stash(stim, probe.probe, 0)
        env.send(1, stash)
        await settle(env)
        env.mems[s].read_latency = 40
        probe.probe_way = outcome(read, "miss")["way"]
        check_flag(outcome(stash, "merge"), 1, "stash merged into a core read miss")
        await probe.expect_survival("stash cost 0 merged into a core read miss")
    records.log("merges")
    await env.end()


async def stash_in_mode(dut, mode, offset):
    env, regs, stim, records = await setup(dut, offset)
    assert not await regs.write("policy_mode", mode)
    await env.cycles(4)

    # Ordinary fills write 1 in either mode here, a stash writes its own cost
    for index, cost in enumerate((0, 2, 3)):
        probe = SetProbe(env, stim, index % env.slices, 10 + index, 0xD00 + 0x40 * index)
        await probe.fill_background(CORE)
        stash = full_stash(stim, probe.probe, cost) if index % 2 else partial_stash(stim, probe.probe, cost)
        await probe.send_probe(stash)
        what = f"stash cost {cost} in policy mode {mode}"
        if cost == 0:
            await probe.expect_first_victim(what)
        else:
            await probe.expect_survival(what)
    assert not await regs.write("policy_mode", MODE_AUTO)
    records.log(f"policy mode {mode}")
    await env.end()


@cocotb.test()
async def stash_while_cs_forced_off(dut):
    await stash_in_mode(dut, MODE_FORCE_OFF, 313)


@cocotb.test()
async def stash_while_cs_forced_on(dut):
    await stash_in_mode(dut, MODE_FORCE_ON, 315)


@cocotb.test()
async def stash_bit_from_core_is_ignored(dut):
    env, regs, stim, records = await setup(dut, 317)

    # A core asking for cost 3 gets an ordinary write at cost 1, below the background at 2
    for index, partial in enumerate((False, True)):
        probe = SetProbe(env, stim, index % env.slices, 12 + index, 0xF00 + 0x40 * index)
        await probe.fill_background(stash_user(IO_DEVICE, 2))
        user = stash_user(CORE, 3, io=False)
        txn = partial_stash(stim, probe.probe, 3, user=user) if partial else \
            stim.full_line_write(probe.probe, ident=3, user=user)
        record = await probe.send_probe(txn)
        check_flag(record, 0, "write with the stash bit from a core")
        await probe.expect_first_victim("core write with the stash bit at cost 3")
    counts = await read_stash_counters(env, "after core writes with the stash bit")
    if counts[0] != 2 * (env.build.ways - 1):
        raise TestbenchError(f"STASH[0] reads {counts[0]}, expected the {2 * (env.build.ways - 1)} background stashes")
    records.log("core stash bits")
    await env.end()


@cocotb.test()
async def stashing_disabled(dut):
    env, regs, stim, records = await setup(dut, 319)
    enable = await env.reg_read(STASH_ENABLE)
    env.log.info("STASH_ENABLE reads %#x after reset", enable)
    if enable != 1:
        raise TestbenchError(f"STASH_ENABLE reads {enable:#x} after reset, expected 1")

    # With stashing off, an I/O stash at cost 3 is an ordinary write at cost 1
    probe = SetProbe(env, stim, 0, 14, 0x1100)
    await probe.fill_background(stash_user(IO_DEVICE, 2))
    assert not await env.reg_write(STASH_ENABLE, 0xFFFF_FFFE)
    if await env.reg_read(STASH_ENABLE) != 0:
        raise TestbenchError("STASH_ENABLE does not read 0 after writing 0")
    record = await probe.send_probe(full_stash(stim, probe.probe, 3))
    check_flag(record, 0, "stash while stashing is disabled")
    await probe.expect_first_victim("stash cost 3 while disabled")
    counts = await read_stash_counters(env, "while disabled")

    # Enabled again, the same request keeps its line
    assert not await env.reg_write(STASH_ENABLE, 1)
    probe = SetProbe(env, stim, env.slices - 1, 15, 0x1140)
    await probe.fill_background(stash_user(IO_DEVICE, 2))
    record = await probe.send_probe(full_stash(stim, probe.probe, 3))
    check_flag(record, 1, "stash after stashing was enabled again")
    await probe.expect_survival("stash cost 3 after enabling again")
    after = await read_stash_counters(env, "enabled again")
    if after[0] - counts[0] != env.build.ways or counts[0] != env.build.ways - 1:
        raise TestbenchError(f"STASH[0] reads {counts[0]} while disabled and {after[0]} after enabling, "
                             f"expected {env.build.ways - 1} and {2 * env.build.ways - 1}")
    records.log("enable")
    await env.end()


@cocotb.test()
async def enable_written_under_traffic(dut):
    env, regs, stim, records = await setup(dut, 321, watchdog=6000)
    maint = Maint(env)
    rng = stim.rng

    # Resident lines, so that writes stream at one AW per cycle on every port
    lines = [line for s in range(env.slices) for line in env.lines_in_slice(s, 6, start=0x5000000 + 131 * s)]
    for line in lines:
        env.send(0, stim.full_line_write(line, ident=1, user=CORE))
    await settle(env)

    # Toggle the enable while every port presents stash and ordinary writes back to back
    handshakes = set()
    toggles = scaled(24)
    effects = []
    sent = 0
    for toggle in range(toggles):
        for port in range(4):
            for _ in range(rng.randrange(8, 24)):
                line = rng.choice(lines)
                half = rng.randrange(2)
                user = stash_user(IO_DEVICE + port, rng.randrange(4)) if rng.random() < 0.8 else \
                    rng.choice([CORE, USER_IO | IO_DEVICE, stash_user(CORE, 3, io=False)])
                values = {line * LINE_BYTES + 32 * half + byte: rng.randrange(256) for byte in range(32)}
                txn = env.send(port, make_write(line * LINE_BYTES + 32 * half, values, 0, 5, BURST_INCR,
                                                id=rng.randrange(4), user=user))
                if user & (USER_IO | USER_STASH) == USER_IO | USER_STASH:
                    txn.on_done = lambda done: handshakes.add(done.accept_cycle)
                sent += 1
        await env.cycles(rng.randrange(2, 12))
        request = maint.access(True, STASH_ENABLE, toggle % 2)
        await env._apb_wait(request)
        assert not request["pslverr"]
        effects.append(request["cycle"] + 2)
        await env.cycles(rng.randrange(1, 8))
        if rng.random() < 0.3:
            await settle(env)
        env.log.info("%d enable writes, %d writes sent, stash flags seen %s", toggle + 1, sent,
                     dict(records.flags))
    assert not await maint.write(STASH_ENABLE, 1)
    await settle(env)
    if not records.flags[0] or not records.flags[1]:
        raise TestbenchError(f"stash requests committed with flags {dict(records.flags)}, expected both values")

    # Count the toggles with a stash handshake in the cycle the write took effect and in the cycle before
    edges = sum(1 for cycle in effects if cycle in handshakes and cycle - 1 in handshakes)
    env.log.info("%d of %d enable writes met a stash handshake on both sides of their effect", edges, len(effects))
    if not edges:
        raise TestbenchError("no enable write met a stash handshake on both sides of its effect")
    records.log("enable toggles")
    await env.end()


def check_header():
    """The register header must give the specified stash offsets."""
    header = (REPO / "sw" / "bw_llc_regs.h").read_text()
    defines = {name: int(value, 0) for name, value in
               re.findall(r"^#define\s+(BW_LLC_STASH_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", header, re.M)}
    expected = {"BW_LLC_STASH_ENABLE": STASH_ENABLE, "BW_LLC_STASH_CNT_BASE": STASH_COUNTER_BASE,
                "BW_LLC_STASH_CNT_STRIDE": STASH_COUNTER_STRIDE}
    seen = {name: defines.get(name) for name in expected}
    if seen != expected:
        raise TestbenchError(f"sw/bw_llc_regs.h gives {seen}, expected {expected}")
    package = REGS.get("stash_enable")
    if package != STASH_ENABLE:
        raise TestbenchError(f"the RTL package gives REG_STASH_ENABLE as {package}, expected {STASH_ENABLE:#x}")


async def read_stash_counters(env, what):
    """Read STASH_LO and STASH_HI of all 16 partitions, low half first, once the slices are quiet."""
    await env.cycles(16)
    counts = []
    for part in range(16):
        addr = STASH_COUNTER_BASE + STASH_COUNTER_STRIDE * part
        low = await env.reg_read(addr)
        high = await env.reg_read(addr + 4)
        counts.append(low | high << 32)
        if part >= env.build.parts and counts[-1]:
            raise TestbenchError(f"STASH[{part}] of an absent partition reads {counts[-1]:#x}")
    env.log.info("%s: stash counters %s", what, counts[:env.build.parts])
    return counts


@cocotb.test()
async def stash_counters_of_every_partition(dut):
    env, regs, stim, records = await setup(dut, 323)
    check_header()
    parts = env.build.parts
    before = await read_stash_counters(env, "after reset")
    if any(before):
        raise TestbenchError(f"stash counters {before} after reset, expected zero")

    # I/O requester p belongs to partition p
    for index in range(64 // PART_MAP_PER_REG):
        value = 0
        for slot in range(PART_MAP_PER_REG):
            user = index * PART_MAP_PER_REG + slot
            value |= ((user - 32) % parts if user >= 32 else 0) << (4 * slot)
        assert not await env.reg_write(REGS["part_map_base"] + 4 * index, value)

    # Partition p allocates p % 3 + 1 lines by stash, over every slice; hits and merges count nothing
    expected = [0] * 16
    per_slice = [env.lines_in_slice(s, 64, start=0x6100000 + 0x10000 * s) for s in range(env.slices)]
    lines = iter([line for group in zip(*per_slice) for line in group])
    for part in range(parts):
        for count in range(part % 3 + 1):
            line = next(lines)
            env.send(count % 4, full_stash(stim, line, count % 4, requester=part))
            expected[part] += 1
            if count == 0:
                env.send(1, partial_stash(stim, line, 3, requester=part))
        merged = next(lines)
        env.send(2, partial_stash(stim, merged, 1, requester=part))
        env.send(2, partial_stash(stim, merged, 2, requester=part))
        expected[part] += 1
    await settle(env)
    after = await read_stash_counters(env, "after the stashes")
    steps = [new - old for new, old in zip(after, before)]
    if steps != expected:
        raise TestbenchError(f"stash counters stepped {steps[:parts]}, expected {expected[:parts]}")

    # The counters are read-only
    for part in (0, parts - 1, 15):
        addr = STASH_COUNTER_BASE + STASH_COUNTER_STRIDE * part
        if not await env.reg_write(addr, 0):
            raise TestbenchError(f"write to STASH_LO[{part}] accepted")
    records.log("counters")
    await env.end()


@cocotb.test()
async def random_traffic_with_stashes(dut):
    env, regs, stim, records = await setup(dut, 325, watchdog=6000)
    env.progress_every = 4000
    maint = Maint(env)
    rng = stim.rng
    ways = env.build.ways
    for core in range(32):
        env.cores.configure(core, rate=rng.choice([0.0, 0.5, 2.0]))

    # Memory with random latency and stalls, random R and B ready
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 80
        mem.interleave = True
        mem.ar_ready_prob = 0.8
        mem.aw_ready_prob = 0.6
        mem.w_ready_prob = 0.7
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.8)
        port.bready_fn = ready_pattern(port.rng, 0.8)
        port.aw_gap = 0.2

    # Three sets per slice with more lines than ways
    pool = [env.addr_for(s, set_index % env.build.sets, 0x90 + tag) // LINE_BYTES for s in range(env.slices)
            for set_index in (2, 7, 13) for tag in range(ways + 3)]

    def request():
        line = rng.choice(pool)
        choice = rng.random()
        ident = rng.randrange(8)
        if choice < 0.3:
            return stim.burst(line, False, ident=ident, user=rng.randrange(64))
        if choice < 0.45:
            return stim.burst(line, True, ident=ident, user=rng.randrange(64), density=rng.choice([1.0, 0.5]))
        if choice < 0.55:
            return stim.full_line_write(line, ident=ident, user=rng.randrange(64))
        cost = rng.randrange(4)
        requester = rng.randrange(32)
        if choice < 0.7:
            return full_stash(stim, line, cost, ident=ident, requester=requester)
        if choice < 0.93:
            return partial_stash(stim, line, cost, ident=ident, requester=requester)
        if choice < 0.98:
            return partial_stash(stim, line, cost, ident=ident, user=stash_user(requester, cost, io=False))

        # A stash burst that leaves its line is answered with SLVERR and touches nothing
        return stim.burst(line, True, (32, 1, 5, BURST_INCR), ident=ident, user=stash_user(requester, cost))

    total = scaled(800)
    sent = 0
    while sent < total:
        for _ in range(min(rng.randrange(20, 80), total - sent)):
            env.send(rng.randrange(4), request())
            sent += 1
        await env.cycles(rng.randrange(5, 60))
        if rng.random() < 0.3:
            assert not await maint.write(REGS["policy_mode"], rng.choice([MODE_AUTO, MODE_FORCE_ON, MODE_FORCE_OFF]))
        if rng.random() < 0.15:
            assert not await maint.write(STASH_ENABLE, int(rng.random() < 0.7))
        if rng.random() < 0.3:
            await env.drain()
        env.log.info("%d of %d requests sent, stash records %s", sent, total, dict(records.cases))
    assert not await maint.write(STASH_ENABLE, 1)
    await settle(env)
    records.log("random traffic")
    for case in ("write miss full", "write miss mem", "fill fill full", "fill fill mem"):
        if not records.cases[case]:
            raise TestbenchError(f"random traffic made no stash record of the case '{case}'")
    await env.end()
