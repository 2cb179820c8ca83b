"""Replay order and write-back entries at the ports."""

import random

import cocotb

from llc_agents import TestbenchError, make_write
from llc_defs import BURST_INCR, LINE_BYTES, pattern_line
from llc_env import LlcEnv, Registers, WatchdogError
from llc_stimulus import Stimulus

SLOW_LATENCY = 900
FAST_LATENCY = 30
WRITE_BACK_ENTRIES = 16
IDLE_HIT_WATCHDOG = 400
RELEASE_GAP = 30

# Idle read-hit target, AR handshake to first R beat (microarchitecture guide, section "Budgets")
HIT_LATENCY_LIMIT = 12


async def setup(dut, watchdog=6000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    return env, Registers(env), Stimulus(env, random.Random(env.seed + 111))


def final_record(txn):
    records = [record for record in txn.commits if record["outcome_name"] != "replay"]
    if len(records) != 1:
        raise TestbenchError(f"{txn.describe()} has {len(records)} commits other than replay")
    return records[0]


def replay_cycles(txn):
    return [record["cycle"] for record in txn.commits if record["outcome_name"] == "replay"]


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        await env.cycles(1)
        if env.cycle - start > limit:
            raise WatchdogError(f"{what} not seen within {limit} cycles")


async def slow_miss(env, stim, s, line, port, ident):
    """Send a read miss that memory answers late, then make memory fast for everything after it."""
    mem = env.mems[s]
    mem.read_latency = SLOW_LATENCY
    mark = len(env.events)
    read = env.send(port, stim.full_line_read(line, ident=ident))
    await wait_for(env, lambda: any(event[0] == "mem_ar" and event[2] == s and event[4] // LINE_BYTES == line
                                    for event in env.events[mark:]), 400, f"memory read of line {line:#x}")
    mem.read_latency = FAST_LATENCY
    return read, env.cycle + SLOW_LATENCY


def line_bytes(txn):
    base = txn.addr // LINE_BYTES * LINE_BYTES
    return {address - base: value for address, value in txn.read_bytes().items()}


async def wake_with_fills(env, stim, s, set_index, tag, count):
    """Fills of other sets in the slice wake every op that waits for a fill."""
    sets = env.build.sets
    reads = []
    for index in range(count):
        other = (set_index + 1 + index) % sets
        line = env.addr_for(s, other, tag + index) // LINE_BYTES
        reads.append(env.send(3, stim.full_line_read(line, ident=7)))
    await wait_for(env, lambda: all(txn.done for txn in reads), 2000, "fills of the wake-up reads")


def expect_bytes(where, seen, want):
    for offset, value in want.items():
        if seen[offset] != value:
            raise TestbenchError(f"{where}: byte {offset} is {seen[offset]:#04x}, expected {value:#04x}")


def check_first_replay_order(older, younger, what):
    """The younger op commits after the older one and after the older one replayed again behind it."""
    older_replays, younger_replays = replay_cycles(older), replay_cycles(younger)
    if not younger_replays or younger_replays[0] <= older_replays[0]:
        raise TestbenchError(f"{what}: the younger op did not replay behind the older one, the case was not reached")
    again = [cycle for cycle in older_replays if cycle > younger_replays[0]]
    if not again:
        raise TestbenchError(f"{what}: the older op did not replay again behind the younger one, "
                             "the case was not reached")
    older_commit, younger_commit = final_record(older)["cycle"], final_record(younger)["cycle"]
    if younger_commit <= older_commit:
        raise TestbenchError(f"{what}: the younger op committed in cycle {younger_commit}, before the older one "
                             f"(first replays {older_replays[0]} and {younger_replays[0]}, commit {older_commit})")
    return len(older_replays), len(again)


@cocotb.test()
async def write_replayed_twice_keeps_its_place(dut):
    env, regs, stim = await setup(dut)
    rng = random.Random(env.seed + 113)
    build = env.build
    set_index = 5 % build.sets
    assert not await regs.set_way_mask(0, 0x1)

    for s in sorted({0, env.slices - 1}):
        missing = env.addr_for(s, set_index, 0x31 + 4 * s) // LINE_BYTES
        line = env.addr_for(s, set_index, 0x32 + 4 * s) // LINE_BYTES
        later = env.addr_for(s, set_index, 0x33 + 4 * s) // LINE_BYTES

        # Keep the only way of the mask pending behind a slow miss
        _, fill_due = await slow_miss(env, stim, s, missing, 0, 1)

        # A full-line write finds no eligible way and replays
        base = line * LINE_BYTES
        full = {base + offset: rng.randrange(256) for offset in range(LINE_BYTES)}
        older = env.send(0, make_write(base, full, 1, 5, BURST_INCR, id=1))
        await wait_for(env, lambda: replay_cycles(older), 400, f"first replay of the write to line {line:#x}")

        # A younger write with the same ID replays behind it for line order
        word = {base + 16 + offset: rng.randrange(256) for offset in range(8)}
        younger = env.send(0, make_write(base, word, 0, 5, BURST_INCR, id=1))
        await wait_for(env, lambda: replay_cycles(younger), 400, f"first replay of the younger write to {line:#x}")

        # Fills elsewhere in the slice wake the older write, which replays again
        for round_index in range(3):
            await wake_with_fills(env, stim, s, set_index, 0x100 + 0x10 * round_index + 0x40 * s, 2)
        if env.cycle >= fill_due:
            raise TestbenchError(f"slice {s}: the slow fill came before the wake-up fills")
        await env.drain()
        replays, again = check_first_replay_order(older, younger, f"slice {s}, writes to line {line:#x}")
        env.log.info("slice %d: older write replayed %d times, %d of them behind the younger one, then committed "
                     "as %s in cycle %d; younger write committed as %s in cycle %d", s, replays, again,
                     final_record(older)["outcome_name"], final_record(older)["cycle"],
                     final_record(younger)["outcome_name"], final_record(younger)["cycle"])

        # A read sees the younger write over the older one
        want = {offset: full[base + offset] for offset in range(LINE_BYTES)}
        want.update({address - base: value for address, value in word.items()})
        read = env.send(1, stim.full_line_read(line, ident=2))
        await env.drain()
        expect_bytes(f"slice {s}, read of line {line:#x} after both writes", line_bytes(read), want)

        # Memory holds the same once the line is evicted through the one way
        env.send(2, stim.full_line_read(later, ident=3))
        await env.drain()
        await env.drain_memory()
        expect_bytes(f"slice {s}, memory of line {line:#x} after its eviction", env.mems[s].line_data(line), want)
        env.log.info("slice %d: read and memory hold the younger write over the older one", s)

    assert not await regs.set_way_mask(0, (1 << build.ways) - 1)
    await env.end()


@cocotb.test()
async def fifth_read_replayed_twice_keeps_its_place(dut):
    env, regs, stim = await setup(dut)
    rng = random.Random(env.seed + 115)
    build = env.build
    set_index = 6 % build.sets

    for s in sorted({0, env.slices - 1}):
        line = env.addr_for(s, set_index, 0x41 + 4 * s) // LINE_BYTES
        base = line * LINE_BYTES

        # Four reads take every target of the slow miss
        first, fill_due = await slow_miss(env, stim, s, line, 0, 2)
        targets = [first]
        for port in range(1, 4):
            targets.append(env.send(port, stim.full_line_read(line, ident=2)))
        await wait_for(env, lambda: all(txn.commits for txn in targets), 400, "commits of the four targets")

        # The fifth read replays, and a younger write of the line replays behind it
        fifth = env.send(0, stim.full_line_read(line, ident=3))
        await wait_for(env, lambda: replay_cycles(fifth), 400, f"first replay of the fifth read of {line:#x}")
        word = {base + 40 + offset: rng.randrange(256) for offset in range(8)}
        younger = env.send(1, make_write(base + 32, word, 0, 5, BURST_INCR, id=4))
        await wait_for(env, lambda: replay_cycles(younger), 400, f"first replay of the write to {line:#x}")

        # Fills elsewhere wake the fifth read while its line still has four targets
        for round_index in range(3):
            await wake_with_fills(env, stim, s, set_index, 0x200 + 0x10 * round_index + 0x40 * s, 2)
        if env.cycle >= fill_due:
            raise TestbenchError(f"slice {s}: the slow fill came before the wake-up fills")
        await env.drain()
        replays, again = check_first_replay_order(fifth, younger, f"slice {s}, fifth read and write of {line:#x}")
        env.log.info("slice %d: fifth read replayed %d times, %d of them behind the write, committed as %s in cycle "
                     "%d; write committed as %s in cycle %d", s, replays, again, final_record(fifth)["outcome_name"],
                     final_record(fifth)["cycle"], final_record(younger)["outcome_name"],
                     final_record(younger)["cycle"])

        # Every read committed ahead of the write, so none returns its bytes
        memory = pattern_line(line)
        old = {address - base: memory[address - base] for address in word}
        for txn in targets + [fifth]:
            expect_bytes(f"slice {s}, {txn.describe()}", line_bytes(txn), old)
        read = env.send(2, stim.full_line_read(line, ident=5))
        await env.drain()
        expect_bytes(f"slice {s}, read after the write", line_bytes(read),
                     {address - base: value for address, value in word.items()})
        env.log.info("slice %d: the targets and the fifth read returned the line without the younger write", s)

    await env.end()


async def dirty_burst(env, stim, s, sets, tag, stall, extra=()):
    """Full-line writes that each evict a dirty line through the one way, while memory refuses writes."""
    mem = env.mems[s]
    stall_end = env.cycle + stall
    mem.stall_writes_until = stall_end
    lines = [env.addr_for(s, set_index, tag) // LINE_BYTES for set_index in sets]
    lines += [env.addr_for(s, set_index, other) // LINE_BYTES for set_index, other in extra]
    writes = [env.send(index % 4, stim.full_line_write(line, ident=index % 8)) for index, line in enumerate(lines)]
    await env.drain()
    records = [final_record(txn) for txn in writes]
    evicted = sum(record["evict"] for record in records)
    cycles = sorted(record["cycle"] for record in records)
    late = [cycle for cycle in cycles if cycle >= stall_end]
    mem.stall_writes_until = env.cycle
    return evicted, cycles, late


@cocotb.test()
async def drained_write_backs_take_a_full_burst(dut):
    env, regs, stim = await setup(dut, watchdog=8000)
    build = env.build
    entries = 16
    stall = 1500
    sets = [(3 + 5 * index) % build.sets for index in range(entries)]
    if len(set(sets)) != entries:
        sets = list(range(entries))
    assert not await regs.set_way_mask(0, 0x1)

    for s in sorted({0, env.slices - 1}):
        # Make one dirty line in each of sixteen sets, in the one way of the mask
        for index, set_index in enumerate(sets):
            env.send(index % 4, stim.full_line_write(env.addr_for(s, set_index, 0x51) // LINE_BYTES, ident=index % 8))
        await env.drain()
        await env.drain_memory()

        # First burst: every write-back entry is taken for the first time
        evicted, cycles, late = await dirty_burst(env, stim, s, sets, 0x52, stall)
        env.log.info("slice %d, first burst: %d evictions committed in cycles %d to %d, %d after the stall",
                     s, evicted, cycles[0], cycles[-1], len(late))
        if evicted != entries or late:
            raise TestbenchError(f"slice {s}: first burst of {entries} dirty misses gave {evicted} evictions, "
                                 f"{len(late)} committed only after memory took writes again")
        first_span = cycles[-1] - cycles[0]

        # Let every entry drain and the pipeline stand idle, then burst again. An entry may be reused once its
        # B has arrived and no fill still reads it, so all sixteen must be free. The third burst writes the
        # lines that the drained entries of the second one still name.
        for label, tag in (("second", 0x53), ("third", 0x52)):
            await env.drain_memory()
            await env.cycles(200)
            evicted, cycles, late = await dirty_burst(env, stim, s, sets, tag, stall)
            env.log.info("slice %d, %s burst: %d evictions committed in cycles %d to %d (span %d, first burst %d), "
                         "%d after the stall", s, label, evicted, cycles[0], cycles[-1], cycles[-1] - cycles[0],
                         first_span, len(late))
            if evicted != entries:
                raise TestbenchError(f"slice {s}: {label} burst gave {evicted} evictions, expected {entries}")
            if late:
                raise TestbenchError(f"slice {s}: {len(late)} of {entries} dirty misses of the {label} burst after an "
                                     f"idle pipeline waited for memory to take writes again (commits in cycles "
                                     f"{late}), so drained write-back entries were held out of the free count")

        # Check that the bursts needed every entry: a seventeenth dirty miss waits for memory
        await env.drain_memory()
        await env.cycles(200)
        evicted, cycles, late = await dirty_burst(env, stim, s, sets, 0x53, stall, extra=[(sets[0], 0x54)])
        env.log.info("slice %d, burst of %d: %d evictions, %d committed after the stall", s, entries + 1, evicted,
                     len(late))
        if evicted != entries + 1 or len(late) != 1:
            raise TestbenchError(f"slice {s}: a burst of {entries + 1} dirty misses gave {evicted} evictions, "
                                 f"{len(late)} of them after the stall, expected exactly one to wait")
        await env.drain_memory()

    assert not await regs.set_way_mask(0, (1 << build.ways) - 1)
    await env.end()


@cocotb.test()
async def write_after_fifth_read_hits_behind_its_fill(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    rng = random.Random(env.seed + 201)
    stim = Stimulus(env, rng)
    for mem in env.mems:
        mem.read_latency = 150

    fills = {}

    def note_fill(record):
        if record["kind_name"] == "fill":
            fills[record["line"]] = record["cycle"]

    env.commit_hooks.append(note_fill)
    tags = iter(range(0x40, 0x1000))

    def new_line(set_index):
        return env.addr_for(0, set_index % env.build.sets, next(tags)) // LINE_BYTES

    async def case(gap, offset):
        """A miss of another set, gap cycles later four read targets and a fifth read of one line, and a
        partial write of that line offset cycles after its miss."""
        other = new_line(1)
        line = new_line(2)
        env.send(3, stim.full_line_read(other, ident=7))
        await env.cycles(gap)
        start = env.cycle
        reads = [env.send(port, stim.full_line_read(line, ident=port + 1)) for port in range(3)]
        await env.cycles(3)
        reads += [env.send(port, stim.full_line_read(line, ident=port + 4)) for port in range(2)]
        await env.cycles(offset - 3)
        addr = line * LINE_BYTES + 8 * rng.randrange(8) + 3
        write = env.send(3, make_write(addr & ~31, {addr: rng.randrange(256)}, 0, 5, BURST_INCR, id=6))
        await env.drain()
        await env.cycles(20)
        env.log.info("gap %d, write %d cycles after the miss: other fill %d, fill %d, fifth read %s, write %s", gap,
                     offset, fills.get(other, start) - start, fills.get(line, start) - start,
                     [(record["cycle"] - start, record["outcome_name"]) for record in reads[-1].commits],
                     [(record["cycle"] - start, record["outcome_name"]) for record in write.commits])

    # Wake the fifth read with another fill just before its own, and sweep the write around its hit
    # On the min build the write is decided two cycles after that hit at gap 1 and offset 157.
    for gap in range(1, 4):
        for offset in range(150, 164):
            await case(gap, offset)
    await env.end()


def memory_events(env, mark, name, s):
    return [event for event in env.events[mark:] if event[0] == name and event[2] == s]


@cocotb.test()
async def drained_write_back_entry_frees_while_idle(dut):
    env, regs, stim = await setup(dut, watchdog=IDLE_HIT_WATCHDOG)
    build = env.build
    way = build.ways - 1
    set_index = 8 % build.sets
    hazard_mark = dut.tb_hazard_mark

    for s in sorted({0, env.slices - 1}):
        mem = env.mems[s]
        tag = 0x60 + 0x20 * s
        hit_line = env.addr_for(s, (set_index + 1) % build.sets, tag) // LINE_BYTES
        lines = [env.addr_for(s, set_index, tag + 1 + index) // LINE_BYTES for index in range(WRITE_BACK_ENTRIES)]

        # Fill line H, then give every partition the one way
        fill = env.send(0, stim.full_line_read(hit_line, ident=1))
        await env.drain()
        if final_record(fill)["outcome_name"] != "miss":
            raise TestbenchError(f"slice {s}: the first read of line {hit_line:#x} did not miss")
        for part in range(build.parts):
            assert not await regs.set_way_mask(part, 1 << way), f"WAY_MASK[{part}] write refused"
        env.log.info("slice %d: line H %#x filled, every partition masked to way %d", s, hit_line, way)

        # Hold every B of the slice and write X0 to X15 one after another
        mem.hold_b(range(WRITE_BACK_ENTRIES))
        mark = len(env.events)
        for index, line in enumerate(lines):
            write = env.send(0, stim.full_line_write(line, ident=2))
            await env.drain()
            record = final_record(write)
            if record["outcome_name"] != "miss" or record["evict"] != (index > 0):
                raise TestbenchError(f"slice {s}: write of X{index} ({line:#x}) committed as {record['outcome_name']} "
                                     f"with evict {record['evict']}")
        await wait_for(env, lambda: len(memory_events(env, mark, "mem_w", s)) == 2 * (WRITE_BACK_ENTRIES - 1), 200,
                       f"W beats of the {WRITE_BACK_ENTRIES - 1} write-backs")
        entries = {event[4] // LINE_BYTES: event[3] for event in memory_events(env, mark, "mem_aw", s)}
        if sorted(entries) != sorted(lines[:-1]) or len(set(entries.values())) != WRITE_BACK_ENTRIES - 1:
            raise TestbenchError(f"slice {s}: memory took write-backs {entries}, expected X0 to X14 in "
                                 f"{WRITE_BACK_ENTRIES - 1} entries")
        entry = entries[lines[-2]]
        env.log.info("slice %d: X0 to X14 wait for their Bs in %d entries, X14 in entry %d", s, len(entries), entry)

        # Read X14 back from its entry, which evicts X15 into the last one
        mark = len(env.events)
        read = env.send(1, stim.full_line_read(lines[-2], ident=3))
        await env.drain()
        record = final_record(read)
        if record["outcome_name"] != "miss" or record["src_name"] != "wbuf" or not record["evict"]:
            raise TestbenchError(f"slice {s}: read of X14 committed as {record['outcome_name']} from "
                                 f"{record['src_name']} with evict {record['evict']}, expected a miss from the "
                                 f"write-back buffer that evicts X15")
        if memory_events(env, mark, "mem_ar", s):
            raise TestbenchError(f"slice {s}: the read of X14 reached memory")
        await wait_for(env, lambda: len(memory_events(env, mark, "mem_w", s)) == 2, 200, "W beats of X15")
        waiting = {event[3] for event in memory_events(env, mark, "mem_aw", s)} | set(entries.values())
        if len(waiting) != WRITE_BACK_ENTRIES:
            raise TestbenchError(f"slice {s}: {len(waiting)} write-back entries wait for Bs, expected "
                                 f"{WRITE_BACK_ENTRIES}")
        await env.cycles(max(0, read.done_cycle + RELEASE_GAP - env.cycle))
        env.log.info("slice %d: read of X14 answered in cycle %d from entry %d, all %d entries wait for Bs", s,
                     read.done_cycle, entry, WRITE_BACK_ENTRIES)

        # Release the B of entry E alone
        mark = len(env.events)
        mem.release_b([entry])
        await wait_for(env, lambda: memory_events(env, mark, "mem_b", s), 100, f"B of entry {entry}")
        b_cycle = memory_events(env, mark, "mem_b", s)[0][1]
        await env.cycles(max(0, b_cycle + RELEASE_GAP - env.cycle))
        env.log.info("slice %d: B of entry %d in cycle %d, %d entries still wait", s, entry, b_cycle,
                     WRITE_BACK_ENTRIES - 1)

        # Read H on another port while the slice is idle
        env.log.info("slice %d: reading line H on port 2, the watchdog stops the test after %d idle cycles", s,
                     IDLE_HIT_WATCHDOG)
        hit = env.send(2, stim.full_line_read(hit_line, ident=4))
        await env.drain()
        latency = hit.first_cycle - hit.accept_cycle
        if final_record(hit)["outcome_name"] != "hit":
            raise TestbenchError(f"slice {s}: the read of line H committed as {final_record(hit)['outcome_name']}")
        if len(mem.bs) != WRITE_BACK_ENTRIES - 1:
            raise TestbenchError(f"slice {s}: {len(mem.bs)} Bs held when line H was answered, expected "
                                 f"{WRITE_BACK_ENTRIES - 1}")
        hazard_mark.value = 1
        await env.cycles(1)
        hazard_mark.value = 0
        env.log.info("slice %d: read of line H accepted in cycle %d, first R beat %d cycles later (target at most %d)",
                     s, hit.accept_cycle, latency, HIT_LATENCY_LIMIT)
        if latency > HIT_LATENCY_LIMIT:
            raise TestbenchError(f"slice {s}: read hit of line H took {latency} cycles from AR to first R beat, "
                                 f"target at most {HIT_LATENCY_LIMIT}")

        # Release the other Bs and read H again with nothing held
        mem.release_b()
        await env.drain_memory()
        again = env.send(2, stim.full_line_read(hit_line, ident=4))
        await env.drain()
        env.log.info("slice %d: with every B back, read of line H took %d cycles", s,
                     again.first_cycle - again.accept_cycle)

    for part in range(build.parts):
        assert not await regs.set_way_mask(part, (1 << build.ways) - 1)
    await env.end()


# Random traffic with late write responses

PROBE_WAIT = 300
VALVE_CYCLES = 100


class WriteBackLedger:
    """Write-back entries of each slice as the commit records and the memory ports show them."""

    def __init__(self, env):
        self.env = env
        self.busy = [0] * env.slices
        self.entry_line = [{} for _ in range(env.slices)]
        self.b_cycle = [{} for _ in range(env.slices)]
        self.recent = [[] for _ in range(env.slices)]
        self.last_commit = [-100] * env.slices
        self.full = [0] * env.slices
        env.commit_hooks.append(self.commit)
        env.event_hooks.append(self.event)

    def commit(self, record):
        s = record["slice"]
        self.last_commit[s] = record["cycle"]
        if record["outcome_name"] == "replay":
            return
        if record["evict"]:
            self.busy[s] += 1
            self.full[s] += self.busy[s] == WRITE_BACK_ENTRIES
        if record["kind_name"] in ("read", "write", "fill"):
            self.recent[s] = (self.recent[s] + [record["line"]])[-4:]

    def event(self, name, *args):
        if name == "mem_aw":
            _, s, ident, addr = args[:4]
            self.entry_line[s][ident] = addr // LINE_BYTES
        elif name == "mem_b":
            cycle, s, ident = args[:3]
            self.busy[s] -= 1
            self.b_cycle[s][ident] = cycle

    def idle(self, s):
        """Every request and fill of the slice is done and it has shown no commit for four cycles."""
        env = self.env
        if env.busy or any(fill[0] == s for fill in env.pending_fills):
            return False
        return env.cycle - 1 - self.last_commit[s] > 4


class TimedHolds:
    """Bs of single IDs held back for a random time, released from the clock loop."""

    def __init__(self, env):
        self.env = env
        self.due = []
        env.cycle_hooks.append(self.tick)

    def hold(self, s, ident, cycles):
        self.env.mems[s].hold_b([ident])
        self.due.append((self.env.cycle + cycles, s, ident))

    def tick(self, cycle):
        for item in [item for item in self.due if item[0] <= cycle]:
            self.due.remove(item)
            self.env.mems[item[1]].release_b([item[2]])

    def release_all(self):
        self.due.clear()
        for mem in self.env.mems:
            mem.release_b()


class ProbeResults:
    def __init__(self):
        self.latencies = []
        self.after_single_b = 0
        self.touched_first = 0
        self.filled = 0

    def summary(self):
        if not self.latencies:
            return "no probes"
        return (f"{len(self.latencies)} probes, {self.after_single_b} after a single B, latency "
                f"{min(self.latencies)} to {max(self.latencies)} cycles")


class LateResponseBench:
    """Traffic, held Bs and probe reads of the test below."""

    def __init__(self, env, stim, rng):
        self.env = env
        self.stim = stim
        self.rng = rng
        self.ledger = WriteBackLedger(env)
        self.holds = TimedHolds(env)
        self.results = ProbeResults()
        self.probe_lines = []

    def open_requests(self):
        return len(self.env.outstanding) + sum(len(port.ar_queue) + len(port.aw_queue) for port in self.env.ports)

    async def probe(self, s, what):
        """Read a line that the model holds in slice s while the slice is idle, and check the idle hit latency."""
        env, ledger, rng = self.env, self.ledger, self.rng
        lines = self.probe_lines[s]
        if env.scoreboard is not None:
            model = env.scoreboard.model.slices[s]
            lines = [line for line in lines if model.find_way(line) is not None]
        if not lines:
            raise TestbenchError(f"slice {s}: the model holds none of the probe lines")
        line = rng.choice(lines)
        await wait_for(env, lambda: ledger.idle(s), 2000, f"slice {s} idle before the probe")
        busy, held = ledger.busy[s], env.mems[s].waiting_b_ids()
        txn = env.send(rng.randrange(4), self.stim.full_line_read(line, ident=rng.randrange(16),
                                                                  user=rng.randrange(32)))
        start = env.cycle
        while not txn.done and env.cycle - start < PROBE_WAIT:
            await env.cycles(1)
        if txn.done and txn.first_cycle - txn.accept_cycle <= HIT_LATENCY_LIMIT:
            if final_record(txn)["outcome_name"] != "hit":
                raise TestbenchError(f"slice {s}: probe of line {line:#x} did not hit, so the model's view was stale")
            self.results.latencies.append(txn.first_cycle - txn.accept_cycle)
            return

        # Release every B, so that the report also tells when the probe was answered
        latency = None if not txn.done else txn.first_cycle - txn.accept_cycle
        env.log.info("slice %d, %s: %d of %d write-back entries wait for B, Bs of IDs %s held, lines of the latest "
                     "ops %s", s, what, busy, WRITE_BACK_ENTRIES, held, [hex(value) for value in ledger.recent[s]])
        self.holds.release_all()
        await env.drain()
        if latency is None:
            seen = (f"no R beat within {PROBE_WAIT} cycles while the Bs were held, first R beat in cycle "
                    f"{txn.first_cycle} once they were released")
        else:
            seen = f"first R beat in cycle {txn.first_cycle}, {latency} cycles later"
        raise TestbenchError(
            f"slice {s}: {what}: read hit of line {line:#x} on port {txn.port}, AR handshake in cycle "
            f"{txn.accept_cycle}, {seen}; expected at most {HIT_LATENCY_LIMIT} cycles in an idle slice with "
            f"{busy} of its {WRITE_BACK_ENTRIES} write-back entries waiting for B")

    async def traffic(self, pools, count):
        """Write-heavy random mix over the pools, with single Bs held back for a few hundred cycles."""
        env, rng, stim = self.env, self.rng, self.stim
        for port in env.ports:
            port.rready_fn = lambda cycle, rng=port.rng: rng.random() < 0.8
        for index in range(count):
            line = rng.choice(rng.choice(pools))
            write = rng.random() < 0.7
            ident, user = rng.randrange(16), rng.randrange(32)
            if write and rng.random() < 0.5:
                txn = stim.full_line_write(line, ident=ident, user=user)
            else:
                txn = stim.burst(line, write, ident=ident, user=user, density=rng.choice([1.0, 0.5]))
            env.send(rng.randrange(4), txn)
            if rng.random() < 0.05:
                self.holds.hold(rng.randrange(env.slices), rng.randrange(WRITE_BACK_ENTRIES), rng.randrange(100, 800))
            if rng.random() < 0.1:
                await env.cycles(rng.randrange(1, 30))

    async def drain_with_held_responses(self, tail):
        """Hold every B once at most tail requests are open, and let one B of a slice go whenever the slice has
        made no progress for a while, so that the traffic ends with the write-back entries nearly all taken."""
        env, ledger = self.env, self.ledger
        while self.open_requests() > tail:
            await env.cycles(1)
        self.holds.release_all()
        for mem in env.mems:
            mem.hold_b(range(WRITE_BACK_ENTRIES))
        last_release = [env.cycle] * env.slices
        while env.busy or env.pending_fills:
            await env.cycles(1)
            for s, mem in enumerate(env.mems):
                waiting = mem.waiting_b_ids()
                if waiting and env.cycle - max(last_release[s], ledger.last_commit[s]) > VALVE_CYCLES:
                    mem.release_b([self.rng.choice(waiting)])
                    last_release[s] = env.cycle

    async def fill_buffer(self, s, pool):
        """Take the free write-back entries of slice s with full-line write misses, to lines that entries with
        held Bs still hold where there are such lines, so that the last op names the line of such an entry."""
        env, ledger, rng = self.env, self.ledger, self.rng
        if env.scoreboard is None:
            return
        model = env.scoreboard.model.slices[s]
        for _ in range(2 * WRITE_BACK_ENTRIES):
            if ledger.busy[s] >= WRITE_BACK_ENTRIES:
                self.results.filled += 1
                return
            absent = [line for line in pool if model.find_way(line) is None]
            held = {ledger.entry_line[s].get(ident) for ident in env.mems[s].waiting_b_ids()}
            choices = [line for line in absent if line in held] or absent
            if not choices:
                return
            txn = env.send(rng.randrange(4), self.stim.full_line_write(rng.choice(choices), ident=rng.randrange(16),
                                                                       user=rng.randrange(32)))
            await wait_for(env, lambda: txn.done, 2000, f"full-line write {txn.describe()}")
            await wait_for(env, lambda: ledger.idle(s), 2000, f"slice {s} idle")

    async def idle_gap(self, pools):
        """Drain the traffic with every B held, then in each slice take the last free write-back entries now and
        then, release one B, probe, and release the other Bs in random order."""
        env, ledger, rng = self.env, self.ledger, self.rng
        await self.drain_with_held_responses(rng.randrange(4, 24))
        for port in env.ports:
            port.rready_fn = None
        order = list(range(env.slices))
        rng.shuffle(order)
        for s in order:
            mem = env.mems[s]
            await wait_for(env, lambda: ledger.idle(s), 2000, f"slice {s} idle")
            if rng.random() < 0.5:
                await self.fill_buffer(s, pools[s])
            if ledger.busy[s] < WRITE_BACK_ENTRIES:
                await self.probe(s, f"probe after the traffic with {ledger.busy[s]} write-back entries waiting")
            waiting = mem.waiting_b_ids()
            if not waiting:
                continue

            # Release first, most of the time, an entry whose line one of the latest ops named, so that its B
            # comes after a fill or write of that line
            touched = [ident for ident in waiting if ledger.entry_line[s].get(ident) in ledger.recent[s]]
            first = rng.choice(touched if touched and rng.random() < 0.75 else waiting)
            self.results.touched_first += first in touched
            released = env.cycle
            mem.release_b([first])
            await wait_for(env, lambda: ledger.b_cycle[s].get(first, -1) >= released, 2000, f"B of entry {first}")

            # Probe at least four cycles after the B, because a miss may still take the line in the cycle after it
            await env.cycles(rng.randrange(4, 41))
            self.results.after_single_b += 1
            await self.probe(s, f"probe {env.cycle - ledger.b_cycle[s][first]} cycles after the B of entry {first} "
                                f"(line {ledger.entry_line[s][first]:#x}), {len(waiting) - 1} other Bs held")

        # Release the rest in random order, with a probe now and then
        rest = [(s, ident) for s in range(env.slices) for ident in env.mems[s].waiting_b_ids()]
        rng.shuffle(rest)
        for s, ident in rest:
            env.mems[s].release_b([ident])
            await env.cycles(rng.randrange(1, 20))
            if rng.random() < 0.2 and ledger.idle(s) and ledger.busy[s] < WRITE_BACK_ENTRIES:
                await self.probe(s, "probe while the other Bs are released")
        self.holds.release_all()


@cocotb.test()
async def random_traffic_with_late_write_responses(dut):
    from llc_stimulus import scaled

    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    env.progress_every = 5000
    await env.start()
    rng = random.Random(env.seed + 307)
    bench = LateResponseBench(env, Stimulus(env, rng), rng)
    build = env.build
    rounds = scaled(24)

    # Two traffic sets per slice with more lines than ways, and a probe set that traffic never touches
    traffic_sets = [5 % build.sets, (build.sets // 2 + 6) % build.sets]
    probe_set = (traffic_sets[1] + 3) % build.sets
    pools = []
    for s in range(env.slices):
        bench.probe_lines.append([env.addr_for(s, probe_set, 0x700 + tag) // LINE_BYTES for tag in range(4)])
        pools.append([env.addr_for(s, set_index, 0x300 + tag) // LINE_BYTES
                      for set_index in traffic_sets for tag in range(build.ways + max(3, build.ways // 2))])
    for index, line in enumerate(line for lines in bench.probe_lines for line in lines):
        env.send(index % 4, bench.stim.full_line_write(line, ident=index % 16))
    await env.drain()
    await env.drain_memory()
    env.log.info("%d probe lines resident in set %d, traffic in sets %s", sum(map(len, bench.probe_lines)),
                 probe_set, traffic_sets)

    # Set memory to long random write latency, Bs in random order, and backpressure
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 40
        mem.write_latency = 20
        mem.write_jitter = 400
        mem.interleave = True
        mem.ar_ready_prob = 0.8
        mem.aw_ready_prob = 0.8
        mem.w_ready_prob = 0.8
        mem.r_gap = 0.1
        mem.b_gap = 0.1
    for port in env.ports:
        port.bready_fn = lambda cycle, rng=port.rng: rng.random() < 0.7
        port.ar_gap = 0.2
        port.aw_gap = 0.2
        port.w_gap = 0.1

    # Run rounds of traffic aimed at one or two slices, each followed by an idle gap
    for round_index in range(rounds):
        focus = rng.sample(range(env.slices), min(env.slices, rng.choice([1, 2])))
        count = rng.randrange(40, 121)
        await bench.traffic([pools[s] for s in focus], count)
        await bench.idle_gap(pools)
        env.log.info("round %d of %d: %d requests to slices %s, %s, write-back buffer full %d times", round_index + 1,
                     rounds, count, focus, bench.results.summary(), sum(bench.ledger.full))

    env.log.info("%s (limit %d), %d first releases of an entry that a latest op named, %d gaps with the write-back "
                 "buffer filled by full-line writes", bench.results.summary(), HIT_LATENCY_LIMIT,
                 bench.results.touched_first, bench.results.filled)
    if not bench.results.after_single_b:
        raise TestbenchError("no probe followed a single released B, so the case was not reached")
    await env.end()
