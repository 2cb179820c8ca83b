"""Same-ID response order and rates."""

import random
from collections import defaultdict

import cocotb

from llc_agents import TestbenchError, Txn, ready_pattern
from llc_defs import BURST_INCR, LINE_BYTES, set_index
from llc_env import LlcEnv
from llc_errors import expect
from llc_stimulus import Stimulus, scaled, unsupported_shapes
from top_perf import preload

MEMORY_LATENCY = 100
STREAM_TARGET = 0.90
PENDING_LATENCY = 300
SWEEP_LATENCY = 60
SWEEP_READ_OFFSETS = range(97, 120)
SWEEP_WRITE_DELAYS = range(50, 80)

# Answers this many cycles apart at the slices count as clearly apart at the response unit, because an
# answer reaches the entry flags a cycle after it arrives and the slices take a few cycles from commit to answer
ANSWER_MARGIN = 8


class FreshLines:
    """Lines that no request has named, per slice, away from the sets that a test keeps for itself."""

    def __init__(self, env, base, avoid_sets=()):
        self.env = env
        self.avoid = set(avoid_sets)
        self.next = [base + 0x100000 * s for s in range(env.slices)]

    def take(self, s):
        while True:
            line = self.env.lines_in_slice(s, 1, start=self.next[s])[0]
            self.next[s] = line + 1
            if set_index(line, self.env.build.sets) not in self.avoid:
                return line


class WriteData:
    """Sends requests and notes the cycle of each write's last W handshake, when an unsupported write completes."""

    def __init__(self, env):
        self.env = env
        self.open = []
        env.cycle_hooks.append(self._sample)

    def send(self, port, txn):
        self.env.send(port, txn)
        if txn.write:
            self.open.append(txn)
        return txn

    def _sample(self, cycle):
        if not self.open:
            return
        for txn in [txn for txn in self.open if txn.w_sent == len(txn.drive_beats)]:
            txn.w_done_cycle = cycle - 1
            self.open.remove(txn)


def read_of(line, beats, ident, user=0, half=0):
    if beats == 2:
        return Txn(False, line * LINE_BYTES, 1, 5, BURST_INCR, id=ident, user=user)
    return Txn(False, line * LINE_BYTES + 32 * half, 0, 5, BURST_INCR, id=ident, user=user)


def final_commit(txn):
    """The commit record that decided the request, after its replays."""
    records = [record for record in txn.commits if record["outcome_name"] != "replay"]
    return records[-1] if records else None


class Answers:
    """Cycle in which the slice answered each request, from the commit records."""

    def __init__(self, env):
        self.fills = defaultdict(list)
        for record in env.commits:
            if record["kind_name"] == "fill":
                self.fills[(record["slice"], record["line"])].append(record["cycle"])

    def cycle(self, txn):
        if not txn.supported and not txn.write:
            return txn.accept_cycle
        if not txn.supported:
            if getattr(txn, "w_done_cycle", None) is None:
                raise TestbenchError(f"{txn.describe()} was not sent through WriteData, so its last W beat is "
                                     f"not known")
            return max(txn.accept_cycle, txn.w_done_cycle)
        record = final_commit(txn)
        if record is None:
            raise TestbenchError(f"{txn.describe()} accepted in cycle {txn.accept_cycle} has no commit record")
        if txn.write or record["outcome_name"] == "hit":
            return record["cycle"]

        # A read miss or merge is answered by the fill of its line
        for cycle in self.fills[(record["slice"], record["line"])]:
            if cycle > record["cycle"]:
                return cycle
        raise TestbenchError(f"{txn.describe()} missed in cycle {record['cycle']} and its line has no later fill")


def overtaken(env, txns):
    """Requests answered by their slice before an older request of their port and ID, as (reads, writes)."""
    answers = Answers(env)
    groups = defaultdict(list)
    for txn in txns:
        if txn.accept_cycle is not None:
            groups[(txn.port, txn.write, txn.id)].append(txn)
    counts = [0, 0]
    for (_, write, _), group in groups.items():
        group.sort(key=lambda txn: txn.accept_cycle)
        latest = None
        for txn in group:
            cycle = answers.cycle(txn)
            if latest is not None and cycle < latest:
                counts[write] += 1
            latest = cycle if latest is None else max(latest, cycle)
    return counts


def beat_cycles(txns):
    return sorted(cycle for txn in txns for cycle, _, _, _ in txn.read_beats)


def stream_figures(txns):
    """Back-to-back fraction and beats per cycle over the middle 80% of the beats, away from ramp and tail."""
    cycles = beat_cycles(txns)
    low, high = cycles[len(cycles) // 10], cycles[len(cycles) * 9 // 10]
    cycles = [cycle for cycle in cycles if low <= cycle <= high]
    back_to_back = sum(1 for earlier, later in zip(cycles, cycles[1:]) if later - earlier == 1)
    span = cycles[-1] - cycles[0] + 1
    return back_to_back / max(1, len(cycles) - 1), len(cycles) / span, len(cycles), span


def expect_outcome(txn, outcome, why):
    record = final_commit(txn)
    seen = record["outcome_name"] if record else "no commit"
    expect(seen == outcome, f"{txn.describe()} accepted in cycle {txn.accept_cycle} ({why})", outcome, seen)


async def start(dut, salt, watchdog=3000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    rng = random.Random(env.seed + salt)
    return env, rng, Stimulus(env, rng)


@cocotb.test()
async def in_order_same_id_single_beat_stream(dut):
    env, rng, stim = await start(dut, 801)

    # Make lines of the first four slices resident
    used = min(4, env.slices)
    pools = [env.lines_in_slice(s, 48, start=0xC00000 + 0x10000 * s) for s in range(used)]
    await preload(env, stim, [line for pool in pools for line in pool])
    env.log.info("%d lines resident in each of slices 0 to %d", len(pools[0]), used - 1)

    # Stream single-beat hits of slice 0 with one ID on port 0
    count = 1200
    order = [line for _ in range(count // len(pools[0]) + 1) for line in rng.sample(pools[0], len(pools[0]))]
    reads = [env.send(0, read_of(line, 1, 0x33, half=rng.randrange(2))) for line in order[:count]]
    await env.drain()
    fraction, rate, beats, span = stream_figures(reads)
    env.log.info("one port: %d single-beat hits with ID 0x33 on port 0, %.1f%% of the beats in the cycle after "
                 "the one before, %.3f beats per cycle (%d beats in %d cycles), target %.0f%%",
                 count, 100 * fraction, rate, beats, span, 100 * STREAM_TARGET)
    expect(fraction >= STREAM_TARGET, f"{count} single-beat read hits with one ID on port 0",
           f"at least {100 * STREAM_TARGET:.0f}% of the R beats back to back", f"{100 * fraction:.1f}%")

    # Stream on all four ports at once, one ID per port, port p on slice p modulo the slice count
    count = 600
    streams = [[] for _ in range(4)]
    for index in range(count):
        for port in range(4):
            pool = pools[port % used]
            streams[port].append(env.send(port, read_of(rng.choice(pool), 1, 0x40 + port, user=port,
                                                       half=rng.randrange(2))))
    await env.drain()

    # Check each port against its share of its slice, which decides one op per cycle
    failures = []
    for port in range(4):
        sharing = sum(1 for other in range(4) if other % used == port % used)
        fraction, rate, beats, span = stream_figures(streams[port])
        target = STREAM_TARGET / sharing
        env.log.info("four ports: port %d, ID %#x, slice %d shared by %d ports: %.3f beats per cycle (%d beats in "
                     "%d cycles), %.1f%% back to back, target %.3f beats per cycle", port, 0x40 + port,
                     port % used, sharing, rate, beats, span, 100 * fraction, target)
        if rate < target:
            failures.append(f"port {port} {rate:.3f} beats per cycle")
        if sharing == 1 and fraction < STREAM_TARGET:
            failures.append(f"port {port} {100 * fraction:.1f}% back to back")
    expect(not failures, f"{count} single-beat read hits per port with one ID per port",
           f"at least {100 * STREAM_TARGET:.0f}% of the port's share of its slice, and back to back on a port "
           f"with a slice of its own", ", ".join(failures))
    await env.end()


async def read_chains(env, rng, pools, fresh, beats, ports, count, round_index):
    """Send on each port a read that misses and then same-ID hits of other slices; return the chains."""
    chains = []
    for port in ports:
        miss_slice = (round_index + port) % env.slices
        others = [line for s, pool in enumerate(pools) if s != miss_slice or env.slices == 1 for line in pool]
        ident = 0x50 + port
        miss = env.send(port, read_of(fresh.take(miss_slice), beats, ident, user=port, half=rng.randrange(2)))
        hits = [env.send(port, read_of(rng.choice(others), beats, ident, user=port, half=rng.randrange(2)))
                for _ in range(count)]
        chains.append((port, miss, hits))
    await env.drain()
    return chains


def check_chain_waits(env, port, miss, hits):
    """Check that the chain is the case under test: a miss at the head and hits answered well before it."""
    expect_outcome(miss, "miss", "head of the chain")
    for hit in hits:
        expect_outcome(hit, "hit", "member of the chain")
    answers = Answers(env)
    head = answers.cycle(miss)
    latest = max(answers.cycle(hit) for hit in hits)
    if latest + ANSWER_MARGIN > head:
        raise TestbenchError(f"port {port}: a hit of the chain was answered in cycle {latest}, less than "
                             f"{ANSWER_MARGIN} cycles before the miss at its head ({head}), so the chain does not "
                             f"wait in the reorder RAM")


@cocotb.test()
async def same_id_chain_drains_from_the_reorder_ram(dut):
    env, rng, stim = await start(dut, 803)
    for mem in env.mems:
        mem.read_latency = MEMORY_LATENCY
        mem.read_jitter = 0
        mem.interleave = False

    # Make lines of every slice resident
    pools = [env.lines_in_slice(s, 24, start=0xE00000 + 0x10000 * s) for s in range(env.slices)]
    await preload(env, stim, [line for pool in pools for line in pool])
    fresh = FreshLines(env, 0x2000000)
    failures = []

    # Drain chains of 64-byte reads, one port at a time and then on all four at once
    rounds = [([port], 24) for port in range(4)] + [(list(range(4)), 16)]
    worst_lead = 0
    for round_index, (ports, count) in enumerate(rounds):
        for port, miss, hits in await read_chains(env, rng, pools, fresh, 2, ports, count, round_index):
            check_chain_waits(env, port, miss, hits)
            cycles = beat_cycles(hits)
            gaps = [(earlier, later) for earlier, later in zip(cycles, cycles[1:]) if later - earlier > 1]
            lead = cycles[0] - miss.done_cycle - 1
            worst_lead = max(worst_lead, lead)
            env.log.info("64-byte chain on port %d, ID %#x: last beat of the miss in cycle %d, %d hits drain in "
                         "cycles %d to %d with %d gaps, %d idle cycles after the miss", port, miss.id,
                         miss.done_cycle, len(hits), cycles[0], cycles[-1], len(gaps), lead)
            if gaps:
                failures.append(f"64-byte chain on port {port}, ID {miss.id:#x}: {len(gaps)} gaps, the first "
                                f"between beats in cycles {gaps[0][0]} and {gaps[0][1]}")
    env.log.info("64-byte chains: at most %d idle cycles between a miss's last beat and the first hit behind it",
                 worst_lead)

    # Drain chains of single-beat reads the same way
    spacings = []
    for round_index, (ports, count) in enumerate(rounds):
        for port, miss, hits in await read_chains(env, rng, pools, fresh, 1, ports, count, round_index + 1):
            check_chain_waits(env, port, miss, hits)
            firsts = [hit.first_cycle for hit in hits]
            steps = [later - earlier for earlier, later in zip(firsts, firsts[1:])]
            spacings += steps
            env.log.info("single-beat chain on port %d, ID %#x: beat of the miss in cycle %d, %d hits in cycles %d to "
                         "%d, %.2f cycles per burst, largest step %d", port, miss.id, miss.done_cycle, len(hits),
                         firsts[0], firsts[-1], (firsts[-1] - firsts[0]) / (len(firsts) - 1), max(steps))
            if max(steps) > 1:
                index = next(index for index, step in enumerate(steps) if step > 1)
                failures.append(f"single-beat chain on port {port}, ID {miss.id:#x}: bursts in cycles "
                                f"{firsts[index]} and {firsts[index + 1]}")
    env.log.info("single-beat chains: %.2f cycles per burst over %d steps, smallest step %d, largest %d",
                 sum(spacings) / len(spacings), len(spacings), min(spacings), max(spacings))
    await env.end()
    expect(not failures, "same-ID read chains waiting in the reorder RAM behind a miss, RREADY high",
           "no gap between 64-byte bursts and a single-beat burst in every cycle", "; ".join(failures))


def follower(env, stim, rng, kind, hit_lines, fresh, ident, user):
    line = rng.choice(hit_lines)
    if kind == "full line hit":
        return stim.full_line_write(line, ident, user)
    if kind == "beat hit":
        return stim.burst(line, True, (32 * rng.randrange(2), 0, 5, BURST_INCR), ident, user)
    if kind == "partial hit":
        return stim.burst(line, True, (8 * rng.randrange(8) + 3, 0, 2, BURST_INCR), ident, user)
    if kind == "full line miss":
        return stim.full_line_write(fresh.take(rng.randrange(env.slices)), ident, user)
    shape = rng.choice([shape for shape in unsupported_shapes() if shape[1] <= 15])
    return stim.burst(line, True, shape, ident, user)


async def hold_set_pending(env, s, pending_set, tag_base, latency, port):
    """Read a new line into every way of a set with a slow memory, and return the cycle of the first fetch."""
    ways = env.build.ways
    mem = env.mems[s]
    mem.read_latency = latency
    base = mem.stats["reads"]
    blockers = [env.send(port, read_of(env.addr_for(s, pending_set, tag_base + way) // LINE_BYTES, 2, way,
                                       user=port))
                for way in range(ways)]
    while mem.stats["reads"] == base:
        await env.cycles(1)
    first = env.cycle
    while mem.stats["reads"] < base + ways:
        await env.cycles(1)
    mem.read_latency = MEMORY_LATENCY
    for txn in blockers:
        expect_outcome(txn, "miss", "read that keeps a way of the set pending")
    return first


FOLLOWERS = ["full line hit", "unsupported", "beat hit", "partial hit", "full line miss", "unsupported",
             "beat hit", "full line hit", "unsupported", "partial hit", "beat hit", "full line miss",
             "unsupported", "full line hit", "beat hit", "unsupported"]


@cocotb.test()
async def same_id_write_responses_in_order(dut):
    env, rng, stim = await start(dut, 805)
    writes = WriteData(env)
    sets = env.build.sets
    pending_set = 5 % sets

    # Make lines of every slice resident outside the set that is kept pending
    pools = [[line for line in env.lines_in_slice(s, 24, start=0xF00000 + 0x10000 * s)
              if set_index(line, sets) != pending_set] for s in range(env.slices)]
    hit_lines = [line for pool in pools for line in pool]
    await preload(env, stim, hit_lines)
    fresh = FreshLines(env, 0x3000000, avoid_sets=[pending_set])
    failures = []
    spacings = []

    for round_index, (port, s) in enumerate([(0, 0), (3, env.slices - 1)]):
        ident = 0x70 + port

        # Make every way of the pending set wait for a slow fill
        await hold_set_pending(env, s, pending_set, 0x400 + 64 * round_index, PENDING_LATENCY, (port + 1) % 4)

        # Send a partial write into that set, which has no eligible way, then same-ID writes answered at once
        head_line = env.addr_for(s, pending_set, 0x800 + round_index) // LINE_BYTES
        head = writes.send(port, stim.burst(head_line, True, (20, 0, 2, BURST_INCR), ident, port))
        chain = [writes.send(port, follower(env, stim, rng, kind, hit_lines, fresh, ident, port))
                 for kind in FOLLOWERS]
        await env.drain_memory()

        # Check that the head replayed and that every write behind it was answered well before it
        replays = sum(1 for record in head.commits if record["outcome_name"] == "replay")
        expect(replays > 0, f"partial write into set {pending_set} of slice {s} with every way pending",
               "at least one replay", "none")
        answers = Answers(env)
        head_answer = answers.cycle(head)
        late = [txn for txn in chain if answers.cycle(txn) + ANSWER_MARGIN > head_answer]
        if late:
            raise TestbenchError(f"port {port}: {late[0].describe()} was answered in cycle "
                                 f"{answers.cycle(late[0])}, less than {ANSWER_MARGIN} cycles before the head's "
                                 f"answer in cycle {head_answer}, so the B chain does not wait")
        slverr = sum(1 for txn in chain if not txn.supported)

        # Measure the B chain from the head on
        cycles = [head.done_cycle] + [txn.done_cycle for txn in chain]
        steps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        spacings += steps
        env.log.info("B chain on port %d, ID %#x: head replayed %d times and was answered in cycle %d, its B in "
                     "cycle %d, then %d Bs (%d SLVERR) in cycles %d to %d, steps %s", port, ident, replays,
                     head_answer, head.done_cycle, len(chain), slverr, cycles[1], cycles[-1],
                     " ".join(str(step) for step in steps))
        wrong = [index for index, step in enumerate(steps) if step != 1]
        if wrong:
            failures.append(f"port {port}, ID {ident:#x}: Bs in cycles {cycles[wrong[0]]} and "
                            f"{cycles[wrong[0] + 1]}")
    env.log.info("B chains: %.2f cycles per B over %d steps, smallest step %d, largest %d",
                 sum(spacings) / len(spacings), len(spacings), min(spacings), max(spacings))
    await env.end()
    expect(not failures, "same-ID B chains waiting behind a replayed write, BREADY high", "one B in every cycle",
           "; ".join(failures))


@cocotb.test()
async def random_same_id_mix(dut):
    env, rng, stim = await start(dut, 807, watchdog=4000)
    writes = WriteData(env)
    env.progress_every = 2000
    sets = env.build.sets
    ways = env.build.ways

    # Make part of the pool resident and crowd two sets per slice with more lines than ways
    resident = [line for s in range(env.slices) for line in env.lines_in_slice(s, 12, start=0x3400000 + 0x1000 * s)]
    await preload(env, stim, resident)
    crowded_sets = (7 % sets, 9 % sets)
    crowded = [env.addr_for(s, set_index, tag + 1) // LINE_BYTES
               for s in range(env.slices) for set_index in crowded_sets for tag in range(ways + 2)]
    fresh = FreshLines(env, 0x5000000, avoid_sets=crowded_sets)

    # Use random memory latency with interleaved bursts and random R and B ready
    for mem in env.mems:
        mem.read_latency = 10
        mem.read_jitter = 120
        mem.interleave = True
        mem.r_gap = 0.1
        mem.b_gap = 0.1
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.75)
        port.bready_fn = ready_pattern(port.rng, 0.75)

    # Send single-beat, 64-byte, other and unsupported bursts on one or two IDs per port
    idents = [[0x11], [0x21], [0x31, 0x32], [0x41, 0x42]]
    single = [shape for shape in stim.shapes if shape[1] == 0]
    unsupported = [shape for shape in unsupported_shapes() if shape[1] <= 15]
    total = scaled(480)
    start_index = len(env.txns)
    base = dict(env.counts)
    for index in range(total):
        port = rng.randrange(4)
        where = rng.random()
        if where < 0.45:
            line = rng.choice(resident)
        elif where < 0.75:
            line = rng.choice(crowded)
        else:
            line = fresh.take(rng.randrange(env.slices))
        kind = rng.random()
        shape = (rng.choice(single) if kind < 0.4 else (0, 1, 5, BURST_INCR) if kind < 0.8 else
                 None if kind < 0.92 else rng.choice(unsupported))
        writes.send(port, stim.burst(line, rng.random() < 0.45, shape, ident=rng.choice(idents[port]),
                                     user=rng.randrange(32), density=rng.choice([1.0, 0.5])))

        # Keep at most 48 requests queued or open
        while len(env.outstanding) + sum(len(agent.ar_queue) + len(agent.aw_queue) for agent in env.ports) > 48:
            await env.cycles(4)
        if index % 100 == 99:
            env.log.info("random same-ID mix: %d of %d sent, %d reads and %d writes done", index + 1, total,
                         env.counts["reads_done"] - base.get("reads_done", 0),
                         env.counts["writes_done"] - base.get("writes_done", 0))
    await env.drain()
    txns = env.txns[start_index:]
    reads_overtaken, writes_overtaken = overtaken(env, txns)
    env.log.info("random same-ID mix: %d requests, %d reads and %d writes answered by their slice before an older "
                 "request of their port and ID, %d unsupported", len(txns), reads_overtaken, writes_overtaken,
                 sum(1 for txn in txns if not txn.supported))
    await env.end()
    expect(reads_overtaken and writes_overtaken, f"{len(txns)} random requests on one or two IDs per port",
           "reads and writes answered out of order behind older same-ID requests",
           f"{reads_overtaken} reads and {writes_overtaken} writes")


async def read_sweep(env, rng, pools, fresh, beats, offsets):
    """Send a read miss and, a swept number of cycles after it, same-ID hits and an unsupported read."""
    others = [line for s, pool in enumerate(pools) if s != 0 or env.slices == 1 for line in pool]
    ident = 0x60 + beats
    rows = []
    for offset in offsets:
        miss = env.send(0, read_of(fresh.take(0), beats, ident))
        while miss.accept_cycle is None or env.cycle < miss.accept_cycle + offset:
            await env.cycles(1)
        unsupported = Txn(False, rng.choice(others) * LINE_BYTES, beats - 1, 6, BURST_INCR, id=ident)
        followers = [read_of(rng.choice(others), beats, ident, half=rng.randrange(2)), unsupported,
                     read_of(rng.choice(others), beats, ident, half=rng.randrange(2)),
                     read_of(rng.choice(others), beats, ident, half=rng.randrange(2))]
        for txn in followers:
            env.send(0, txn)
        await env.drain()
        expect_outcome(miss, "miss", "head of the swept chain")
        answers = Answers(env)
        head = answers.cycle(miss)
        rows.append([answers.cycle(txn) - head for txn in followers])
    return rows


async def write_sweep(env, rng, stim, writes, hit_lines, fresh, pending_set, delays):
    """Send a write that waits for a fill and, a swept number of cycles later, same-ID writes."""
    rows = []
    for round_index, delay in enumerate(delays):
        first_fetch = await hold_set_pending(env, 0, pending_set, 0x1000 + 64 * round_index, SWEEP_LATENCY, 1)
        head_line = env.addr_for(0, pending_set, 0x1800 + round_index) // LINE_BYTES
        head = writes.send(0, stim.burst(head_line, True, (20, 0, 2, BURST_INCR), 0x68, 0))
        while env.cycle < first_fetch + delay:
            await env.cycles(1)
        chain = [writes.send(0, follower(env, stim, rng, kind, hit_lines, fresh, 0x68, 0))
                 for kind in ("unsupported", "full line hit", "unsupported", "beat hit")]
        await env.drain_memory()
        answers = Answers(env)
        rows.append([answers.cycle(txn) - answers.cycle(head) for txn in chain])
    return rows


def expect_swept(env, what, rows):
    """Check that the first answers behind the head swept the cycles around the head's answer, and log them."""
    firsts = [min(row) for row in rows]
    env.log.info("%s: %d rounds, earliest answer behind the head from %+d to %+d cycles around the head's answer",
                 what, len(rows), min(firsts), max(firsts))
    if min(firsts) > -ANSWER_MARGIN or max(firsts) < ANSWER_MARGIN:
        raise TestbenchError(f"{what}: the answers behind the head came {min(firsts)} to {max(firsts)} cycles "
                             f"around the head's answer, which does not cover -{ANSWER_MARGIN} to "
                             f"+{ANSWER_MARGIN} cycles")


@cocotb.test()
async def answers_around_the_head_leaving(dut):
    env, rng, stim = await start(dut, 809)
    writes = WriteData(env)
    sets = env.build.sets
    pending_set = 5 % sets
    for mem in env.mems:
        mem.read_latency = MEMORY_LATENCY
        mem.read_jitter = 0
        mem.interleave = False

    # Make lines of every slice resident outside the set that is kept pending
    pools = [[line for line in env.lines_in_slice(s, 24, start=0xD00000 + 0x10000 * s)
              if set_index(line, sets) != pending_set] for s in range(env.slices)]
    hit_lines = [line for pool in pools for line in pool]
    await preload(env, stim, hit_lines)
    fresh = FreshLines(env, 0x6000000, avoid_sets=[pending_set])

    # Sweep reads behind a miss, one cycle at a time
    for beats in (2, 1):
        rows = await read_sweep(env, rng, pools, fresh, beats, SWEEP_READ_OFFSETS)
        expect_swept(env, f"{32 * beats}-byte reads with one ID", rows)

    # Sweep writes behind a write that replays until a fill
    rows = await write_sweep(env, rng, stim, writes, hit_lines, fresh, pending_set, SWEEP_WRITE_DELAYS)
    expect_swept(env, "writes with one ID", rows)
    await env.end()
