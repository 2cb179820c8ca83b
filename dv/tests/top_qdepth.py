"""Cost weighted by the memory port's queue depth."""

import random
from collections import defaultdict, deque

import cocotb

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES
from llc_env import PART_MAP_PER_REG, LlcEnv
from llc_errors import read, word_write
from llc_stimulus import Stimulus, scaled
from llc_stray import B_DATA_WAIT, CHANNEL_B, CHANNEL_R, R_AR_PENDING, R_EXTRA, Stray, StrayResponder
from model_registers import (
    PART_CNT_STRIDE,
    REG_BAND,
    REG_PERIOD,
    REG_PART_CNT_BASE,
    REG_PART_MAP_BASE,
    REG_QDEPTH_WEIGHT,
    REG_SLICE_STATUS_BASE,
    REG_THRESH_SCOPE,
    REG_THRESH_SELECT,
    STATUS_IN_FLIGHT_MASK,
    STATUS_IN_FLIGHT_SHIFT,
)

THRESHOLD = 128
WRITE_BACK_ENTRIES = 16
HIT_OFFSET = 0x00
HCF_OFFSET = 0x10
QUIET_CYCLES = 16

# An I/O requester, whose read misses are low cost at the reset IO_COST and so leave HCF alone
IO_REQUESTER = 0x20
AIM_ATTEMPTS = 6
PROBES_PER_ROUND = 5

# Cycles from the last R beat of a fill to its commit record in release 1.3 (microarchitecture guide,
# section "Streaming misses": last beat in 105, fill op in D in 109)
FILL_COMMIT_DELAY = 4

# Bits of tb_qdepth_mark, one per cover point of the testbench
MARK_AR_WITH_AW = 0
MARK_AR_WITH_LAST_R = 1
MARK_AR_WITH_B = 2
MARK_AR_WITH_OTHER_SLICE_AR = 3
MARK_DISCOUNT_ABOVE_DELTA = 4
MARK_LARGEST_DEPTH = 5
MARK_WEIGHT_BEFORE_LAST_R = 6
MARK_WEIGHT_ON_LAST_R = 7
MARK_WEIGHT_AFTER_LAST_R = 8
MARK_READ_AFTER_FILL_HITS = 9
MARK_WRITE_BACK_IN_DEPTH = 10
MARK_DROPPED_THEN_MISS = 11
RELATION_MARKS = {"aw": MARK_AR_WITH_AW, "last_r": MARK_AR_WITH_LAST_R, "b": MARK_AR_WITH_B,
                  "other_ar": MARK_AR_WITH_OTHER_SLICE_AR}
WEIGHT_MARKS = {-1: MARK_WEIGHT_BEFORE_LAST_R, 0: MARK_WEIGHT_ON_LAST_R, 1: MARK_WEIGHT_AFTER_LAST_R}


class Marks:
    """Pulses bits of tb_qdepth_mark for one cycle each."""

    def __init__(self, env):
        self.signal = env.dut.tb_qdepth_mark
        self.pending = 0
        self.shown = 0
        self.hits = defaultdict(int)
        env.cycle_hooks.append(self._tick)

    def hit(self, bit):
        self.pending |= 1 << bit
        self.hits[bit] += 1

    def _tick(self, cycle):
        value, self.pending = self.pending, 0
        if value != self.shown:
            self.signal.value = value
            self.shown = value


class DepthMonitor:
    """Requests in flight on every memory port, followed from the pins under the waiting windows.

    A read is in flight from the cycle after its AR handshake up to the cycle of its second taken R beat. A
    write is in flight from the cycle after its AW handshake up to the cycle of its taken B. An R beat is taken
    when its read waits for data, and a B when the AW and both W beats of its write came in earlier cycles.
    Every other response is dropped and changes no count.
    """

    def __init__(self, env):
        self.env = env
        self.slices = env.slices
        self.listeners = []
        self.reset()
        env.event_hooks.append(self._event)

    def reset(self):
        self.reads = [{} for _ in range(self.slices)]
        self.writes = [{} for _ in range(self.slices)]
        self.data_queue = [deque() for _ in range(self.slices)]
        self.early_w = [deque() for _ in range(self.slices)]
        self.entries = [[] for _ in range(self.slices)]
        self.handshakes = defaultdict(set)
        self.ar_log = []
        self.dropped = []
        self.largest = [0] * self.slices

    def count(self, s, cycle):
        return sum(1 for start, end in self.entries[s] if start < cycle and (end is None or end >= cycle))

    def _start(self, s, cycle):
        entries = self.entries[s]
        entries[:] = [entry for entry in entries if entry[1] is None or entry[1] >= cycle - 64]
        entry = [cycle, None]
        entries.append(entry)
        return entry

    def relations(self, ar):
        """Handshakes of the cycle of an AR, other than the AR itself."""
        kinds = set(self.handshakes.get((ar["slice"], ar["cycle"]), ()))
        kinds.discard("ar")
        if any("ar" in self.handshakes.get((s, ar["cycle"]), ()) for s in range(self.slices) if s != ar["slice"]):
            kinds.add("other_ar")
        return kinds

    def _event(self, name, *args):
        handler = getattr(self, "_" + name, None)
        if handler is not None:
            handler(*args)

    def _mem_ar(self, hs, s, ident, addr, *rest):
        depth = self.count(s, hs)
        ar = {"slice": s, "id": ident, "addr": addr, "cycle": hs, "depth": depth, "last": None}
        ar["entry"] = self._start(s, hs)
        self.reads[s][ident] = ar
        self.ar_log.append(ar)
        del self.ar_log[:-4096]
        self.handshakes[(s, hs)].add("ar")
        self.largest[s] = max(self.largest[s], depth)
        for listener in list(self.listeners):
            listener(ar)

    def _mem_r(self, hs, s, ident, *rest):
        ar = self.reads[s].get(ident)
        if ar is None or ar["cycle"] >= hs:
            self.dropped.append(("R", s, ident, hs))
            return
        ar.setdefault("beats", 0)
        ar["beats"] += 1
        if ar["beats"] == 2:
            ar["entry"][1] = hs
            ar["last"] = hs
            del self.reads[s][ident]
            self.handshakes[(s, hs)].add("last_r")

    def _mem_aw(self, hs, s, ident, *rest):
        write = {"id": ident, "cycle": hs, "beats": 0, "data": None, "entry": self._start(s, hs)}
        self.writes[s][ident] = write
        self.data_queue[s].append(write)
        self.handshakes[(s, hs)].add("aw")
        while self.early_w[s] and self.data_queue[s]:
            self._data(s, self.early_w[s].popleft())

    def _mem_w(self, hs, s, *rest):
        if self.data_queue[s]:
            self._data(s, hs)
        else:
            self.early_w[s].append(hs)

    def _data(self, s, cycle):
        write = self.data_queue[s][0]
        write["beats"] += 1
        if write["beats"] == 2:
            write["data"] = cycle
            self.data_queue[s].popleft()

    def _mem_b(self, hs, s, ident, *rest):
        write = self.writes[s].get(ident)
        if write is None or write["data"] is None or max(write["cycle"], write["data"]) >= hs:
            self.dropped.append(("B", s, ident, hs))
            return
        write["entry"][1] = hs
        del self.writes[s][ident]
        self.handshakes[(s, hs)].add("b")
        for key in [key for key in self.handshakes if key[1] < hs - 256]:
            del self.handshakes[key]


class Weights:
    """QDEPTH_WEIGHT as the slices see it, from the effect cycles of the writes."""

    def __init__(self):
        self.changes = [(-(1 << 62), 0)]

    def note(self, effect, value):
        self.changes.append((effect, value & 0xFF))

    def at(self, cycle):
        value = 0
        for effect, written in self.changes:
            if effect <= cycle:
                value = written
        return value


class Probe:
    """A core read miss whose issued delta is set at its memory AR from the depth it met there."""

    def __init__(self, txn, core, mode, line, slice_index):
        self.txn = txn
        self.core = core
        self.mode = mode
        self.line = line
        self.slice = slice_index
        self.ar = None
        self.raw = None
        self.snapshot = None
        self.weight = None
        self.expected = None

    def describe(self):
        depth = self.ar["depth"] if self.ar else None
        return (f"probe line {self.line:#x} core {self.core} mode {self.mode} depth {depth} raw {self.raw} "
                f"weight {self.weight}")


class Bench:
    def __init__(self, env, seed_salt):
        self.env = env
        self.rng = random.Random(env.seed + seed_salt)
        self.stim = Stimulus(env, self.rng)
        self.monitor = DepthMonitor(env)
        self.weights = Weights()
        self.marks = Marks(env)
        self.threshold = THRESHOLD
        self.planned_weight = 0
        self.probes = []
        self.waiting = {}
        self.busy_cores = set()
        self.next_tag = 0x40
        self.expected_high = defaultdict(int)
        self.monitor.listeners.append(self._ar)

    # Lines and registers

    def line(self, s, set_index=None):
        self.next_tag += 1
        if set_index is None:
            set_index = self.rng.randrange(self.env.build.sets)
        return self.env.addr_for(s, set_index % self.env.build.sets, self.next_tag) // LINE_BYTES

    async def apb_write(self, addr, value):
        env = self.env
        request = env.apb.submit(True, addr, value)
        if env.scoreboard is not None:
            request["on_done"] = env._write_done
        await env._apb_wait(request)
        if request.get("mismatch"):
            raise TestbenchError(request["mismatch"])
        if request["pslverr"]:
            raise TestbenchError(f"APB write {addr:#06x} = {value:#x} refused")
        return request

    async def set_weight(self, value, settle=4):
        request = await self.apb_write(REG_QDEPTH_WEIGHT, value)
        self.weights.note(request["cycle"] + 2, value)
        self.planned_weight = value
        await self.env.cycles(settle)
        return request

    async def quiet(self, limit=20000):
        """Wait until no slice has committed for QUIET_CYCLES cycles, so that the counters are predicted."""
        env = self.env
        start = env.cycle
        while True:
            last = env.commits[-1]["cycle"] if env.commits else -1
            if env.cycle - last > QUIET_CYCLES:
                return
            if env.cycle - start > limit:
                raise TestbenchError(f"no quiet spell within {limit} cycles")
            await env.cycles(4)

    async def counter(self, part, offset):
        await self.quiet()
        return await self.env.reg_read(REG_PART_CNT_BASE + part * PART_CNT_STRIDE + offset)

    async def in_flight_field(self, s):
        value = await self.env.reg_read(REG_SLICE_STATUS_BASE + 4 * s)
        return value >> STATUS_IN_FLIGHT_SHIFT & STATUS_IN_FLIGHT_MASK

    # Probes

    def free_core(self):
        for core in range(1, 32):
            if core not in self.busy_cores:
                return core
        return None

    def probe(self, port, s, mode, line=None, core=None, ident=None, part=0):
        core = core if core is not None else self.free_core()
        if core is None or core in self.busy_cores:
            raise TestbenchError("no free core for a probe")
        line = line if line is not None else self.line(s)
        txn = self.env.send(port, self.stim.full_line_read(line, ident=core if ident is None else ident, user=core))
        probe = Probe(txn, core, mode, line, s)
        probe.part = part
        self.busy_cores.add(core)
        self.waiting[line * LINE_BYTES] = probe
        self.probes.append(probe)
        return probe

    def raw_for(self, probe, depth):
        weight = self.planned_weight
        if isinstance(probe.mode, int):
            return probe.mode
        if probe.mode == "at":
            return self.threshold + depth * weight
        if probe.mode == "under":
            return self.threshold - 1 if depth == 0 or weight == 0 else self.threshold + (depth - 1) * weight
        if probe.mode == "saturate":
            return max(0, depth * weight - 1 - self.rng.randrange(max(1, min(depth * weight, 64))))
        raise TestbenchError(f"unknown probe mode {probe.mode}")

    def _ar(self, ar):
        probe = self.waiting.pop(ar["addr"], None)
        if probe is None:
            return
        env = self.env
        if probe.txn.accept_cycle is None:
            raise TestbenchError(f"{probe.describe()}: memory AR before the slave AR handshake")
        probe.ar = ar
        probe.snapshot = env.cores.at(probe.txn.accept_cycle)[probe.core]
        probe.raw = self.raw_for(probe, ar["depth"])
        if not 0 <= probe.raw < 1 << 16:
            raise TestbenchError(f"{probe.describe()}: issued delta out of range")
        env.cores.jump(probe.core, env.cycle + 2, probe.snapshot + probe.raw)

    def settle_probes(self):
        """Judge every probe whose fill data has arrived; returns those judged."""
        judged = []
        for probe in self.probes:
            if probe.expected is not None or probe.ar is None or probe.ar["last"] is None:
                continue
            if probe.txn.done_cycle is None:
                continue
            probe.weight = self.weights.at(probe.ar["last"])
            discount = probe.ar["depth"] * probe.weight
            weighted = max(probe.raw - discount, 0)
            probe.expected = weighted < self.threshold
            if discount > probe.raw:
                self.marks.hit(MARK_DISCOUNT_ABOVE_DELTA)
            if probe.ar["depth"] == self.env.build.mshrs - 1 + WRITE_BACK_ENTRIES:
                self.marks.hit(MARK_LARGEST_DEPTH)
            self.expected_high[probe.part] += int(probe.expected)
            self.busy_cores.discard(probe.core)
            judged.append(probe)
        return judged

    async def check_hcf(self, what, part=0):
        """HCF of a partition against the probes judged so far."""
        env = self.env
        await env.drain()
        await self.quiet()
        judged = self.settle_probes()
        missing = [probe for probe in self.probes if probe.expected is None]
        if missing:
            raise TestbenchError(f"{what}: {len(missing)} probes without a fill, first {missing[0].describe()}")
        value = await self.counter(part, HCF_OFFSET)
        expected = self.hcf_base[part] + self.expected_high[part]
        env.log.info("%s: HCF of partition %d %d, expected %d, %d probes judged (%s)", what, part, value, expected,
                     len(judged), ", ".join(f"d{probe.ar['depth']} {'high' if probe.expected else 'low'}"
                                            for probe in judged[:8]))
        if value != expected:
            raise TestbenchError(f"{what}: HCF of partition {part} is {value}, expected {expected}; probes "
                                 + "; ".join(probe.describe() + f" expected {'high' if probe.expected else 'low'}"
                                             for probe in judged))
        return judged

    async def start_counts(self, parts=(0,)):
        self.hcf_base = {}
        for part in parts:
            self.hcf_base[part] = await self.counter(part, HCF_OFFSET)


async def setup(dut, seed_salt, weight=0, watchdog=6000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    for core in range(32):
        env.cores.configure(core, rate=0.0)
    bench = Bench(env, seed_salt)
    if weight:
        await bench.set_weight(weight)
    await bench.start_counts()
    return env, bench


def background_writes(bench, s, count, sets=(1, 2), port_base=0):
    """Eight-byte write misses into a few sets, which fetch their lines and later write them back."""
    env = bench.env
    for index in range(count):
        line = bench.line(s, bench.rng.choice(sets))
        env.send((port_base + index) % 4, word_write(line, bench.rng.randrange(8), bench.rng.getrandbits(64),
                                                    ident=32 + index % 16, user=0))


@cocotb.test()
async def same_cycle_handshakes_at_a_miss_ar(dut):
    env, bench = await setup(dut, 601)
    rng = bench.rng
    monitor = bench.monitor
    slices = [0, env.slices - 1] if env.slices > 1 else [0]
    needed = {"aw", "last_r", "b"} | ({"other_ar"} if env.slices > 1 else set())
    seen = defaultdict(set)

    # Fill two sets of each slice with dirty lines, so that later misses there write back
    for s in slices:
        for index in range(2 * env.build.ways):
            env.send(index % 4, bench.stim.full_line_write(bench.line(s, 1 + index % 2), ident=index % 8))
    await env.drain()

    rounds = scaled(80)
    for round_index in range(rounds):
        weight = rng.choice((1, 3, 16, 64, 255))
        await bench.set_weight(weight)
        for mem in env.mems:
            mem.read_latency = rng.randrange(12, 40)
            mem.read_jitter = rng.randrange(0, 24)
            mem.interleave = rng.random() < 0.5
            mem.ar_ready_prob = rng.choice((1.0, 0.7, 0.5))
            mem.aw_ready_prob = rng.choice((1.0, 0.6))
            mem.w_ready_prob = rng.choice((1.0, 0.6))
            mem.write_latency = rng.randrange(2, 30)

        # Write misses that fetch and write back, and probes spread over the time their answers return
        for s in slices:
            background_writes(bench, s, rng.randrange(4, 9), port_base=s)
        sent = 0
        for step in range(PROBES_PER_ROUND):
            await env.cycles(rng.randrange(2, 16))
            for s in slices:
                bench.probe((step + s) % 4, s, ("at", "under")[(round_index + step + s) % 2])
                sent += 1
        await bench.check_hcf(f"round {round_index + 1}")

        # Note the handshakes met at each probe's AR
        for probe in bench.probes[-sent:]:
            for kind in monitor.relations(probe.ar):
                seen[kind].add(probe.mode)
                if kind in RELATION_MARKS:
                    bench.marks.hit(RELATION_MARKS[kind])
        missing = [kind for kind in needed if seen[kind] != {"at", "under"}]
        if round_index % 10 == 9 or not missing:
            env.log.info("after %d rounds: %s", round_index + 1,
                         ", ".join(f"{kind} with {sorted(seen[kind])}" for kind in sorted(needed)))
        if not missing:
            break
    if missing:
        raise TestbenchError(f"after {rounds} rounds no probe in both modes met {missing} in its AR cycle")
    await env.end()


@cocotb.test()
async def raw_above_and_weighted_below_the_threshold(dut):
    env, bench = await setup(dut, 603, weight=50)
    s = env.slices - 1
    mem = env.mems[s]
    mem.read_latency = 300

    # Keep three write misses in flight, then probe one at a time behind them
    cases = [("under", "raw above the threshold, weighted below"), ("at", "weighted delta equal to the threshold"),
             ("saturate", "discount larger than the delta"), (THRESHOLD + 400, "raw far above, weighted above")]
    for mode, what in cases:
        background_writes(bench, s, 3, sets=(5, 6, 7))
        await env.cycles(40)
        mem.read_latency = 60
        probe = bench.probe(0, s, mode)
        await env.drain()
        mem.read_latency = 300
        judged = await bench.check_hcf(what)
        env.log.info("%s: %s, %s", what, probe.describe(), "high" if probe.expected else "low")
        if probe.ar["depth"] < 1 and mode != THRESHOLD + 400:
            raise TestbenchError(f"{what}: the probe met no request in flight")
        assert judged == [probe]
    await env.end()


@cocotb.test()
async def largest_depth_at_weight_255(dut):
    env, bench = await setup(dut, 605, weight=255, watchdog=8000)
    s = 0
    mem = env.mems[s]
    ways = env.build.ways
    mshrs = env.build.mshrs
    largest = mshrs - 1 + WRITE_BACK_ENTRIES

    # Dirty sets enough for one eviction per write-back entry
    dirty_sets = [8 + index for index in range(-(-WRITE_BACK_ENTRIES // ways))]
    for set_index in dirty_sets:
        for index in range(ways):
            env.send(index % 4, bench.stim.full_line_write(bench.line(s, set_index), ident=index % 8))
    await env.drain()
    await env.drain_memory()

    # Hold every memory AR and B, take the write-backs, and fill every MSHR: clean misses, then evictions
    mem.ar_ready_prob = 0.0
    mem.hold_b_until = env.cycle + 1000000
    mem.read_latency = 400
    clean = mshrs - WRITE_BACK_ENTRIES
    reads = []
    cores = [1 + index % 31 for index in range(mshrs)]
    start = env.cycle

    # Send the clean misses first, because a miss waits at admission while every write-back entry is taken
    for group in (range(clean), range(clean, mshrs)):
        for index in group:
            set_index = (dirty_sets[(index - clean) // ways] if index >= clean
                         else 32 + index % max(1, env.build.sets - 32))
            line = bench.line(s, set_index % env.build.sets)
            reads.append((line, cores[index]))
            env.send(index % 4, bench.stim.full_line_read(line, ident=index % 64, user=cores[index]))
        while sum(1 for record in env.commits if record["slice"] == s and record["outcome_name"] == "miss"
                  and record["cycle"] >= start) < group.stop:
            if env.cycle - start > 6000:
                raise TestbenchError(f"only some of the first {group.stop} misses committed")
            await env.cycles(8)
    while len(monitor_writes(bench, s)) < WRITE_BACK_ENTRIES:
        if env.cycle - start > 6000:
            raise TestbenchError(f"only {len(monitor_writes(bench, s))} write-backs in flight")
        await env.cycles(8)
    env.log.info("%d misses allocated and %d write-backs in flight in slice %d", mshrs,
                 len(monitor_writes(bench, s)), s)

    # Let the reads go one per cycle; choose each core's count once the depths are known
    ars = []
    bench.monitor.listeners.append(ars.append)
    mem.ar_ready_prob = 1.0
    while len(ars) < mshrs:
        if env.cycle - start > 12000:
            raise TestbenchError(f"only {len(ars)} of {mshrs} memory reads issued")
        await env.cycles(1)
    by_addr = {ar["addr"]: ar for ar in ars}
    deepest = {}
    for line, core in reads:
        ar = by_addr[line * LINE_BYTES]
        if core not in deepest or ar["depth"] > deepest[core]["depth"]:
            deepest[core] = ar
    expected_high = 0
    for index, (core, ar) in enumerate(sorted(deepest.items())):
        snapshot = env.cores.counts[core]
        depth = ar["depth"]
        raw = THRESHOLD + depth * 255 - (255 if index % 2 else 0)
        env.cores.jump(core, env.cycle + 2, snapshot + raw)
        for line, other in reads:
            if other == core:
                weighted = max(raw - by_addr[line * LINE_BYTES]["depth"] * 255, 0)
                expected_high += int(weighted < THRESHOLD)
    top = max(ar["depth"] for ar in ars)
    env.log.info("depths at the memory ARs from %d to %d, largest possible %d", min(ar["depth"] for ar in ars), top,
                 largest)
    if top != largest:
        raise TestbenchError(f"deepest memory AR met {top} requests in flight, expected {largest}")
    bench.marks.hit(MARK_LARGEST_DEPTH)

    # Read the in-flight field at its largest, then let everything complete
    await env.cycles(4)
    field = await bench.in_flight_field(s)
    env.log.info("SLICE_STATUS[%d] in-flight field %d with every read and write-back in flight", s, field)
    if field != mshrs + WRITE_BACK_ENTRIES:
        raise TestbenchError(f"in-flight field {field}, expected {mshrs + WRITE_BACK_ENTRIES}")
    mem.hold_b_until = env.cycle + 600
    await env.drain()
    await bench.quiet()
    value = await bench.counter(0, HCF_OFFSET)
    expected = bench.hcf_base[0] + expected_high
    env.log.info("HCF %d, expected %d from %d misses", value, expected, mshrs)
    if value != expected:
        raise TestbenchError(f"HCF {value} after the deepest misses, expected {expected}")
    await env.end()


def monitor_writes(bench, s):
    return bench.monitor.writes[s]


@cocotb.test()
async def write_back_in_flight_counts_in_depth(dut):
    env, bench = await setup(dut, 607, weight=40)
    s = env.slices - 1
    mem = env.mems[s]
    set_index = 12
    for index in range(env.build.ways):
        env.send(index % 4, bench.stim.full_line_write(bench.line(s, set_index), ident=index % 8))
    await env.drain()
    await env.drain_memory()

    for held in ("W", "B"):
        # One eviction whose write waits for its data or for its B, then probes behind it
        if held == "W":
            mem.w_ready_prob = 0.0
        mem.hold_b_until = env.cycle + 100000
        env.send(0, bench.stim.full_line_write(bench.line(s, set_index), ident=9))
        start = env.cycle
        while not monitor_writes(bench, s):
            if env.cycle - start > 2000:
                raise TestbenchError("write-back AW not seen")
            await env.cycles(1)
        if held == "B":
            while any(write["data"] is None for write in monitor_writes(bench, s).values()):
                await env.cycles(1)
        for mode in ("at", "under"):
            probe = bench.probe(1, s, mode)
            await env.drain()
            judged = await bench.check_hcf(f"write-back waiting for its {held}, probe {mode}")
            if probe.ar["depth"] != 1:
                raise TestbenchError(f"{probe.describe()}: expected depth 1 from the write-back alone")
            bench.marks.hit(MARK_WRITE_BACK_IN_DEPTH)
            assert judged == [probe]
        mem.w_ready_prob = 1.0
        mem.hold_b_until = None
        await env.drain_memory()
    await env.end()


@cocotb.test()
async def dropped_responses_keep_the_depth(dut):
    env, bench = await setup(dut, 609, weight=30)
    responder = StrayResponder(env, random.Random(env.seed + 610))
    s = 0
    mem = env.mems[s]

    # An R beat before the AR handshake of a miss, then a probe while that miss is in flight
    mem.read_latency = 200
    mem.ar_ready_prob = 0.0
    background_writes(bench, s, 1, sets=(20,))
    start = env.cycle
    while not mem.pins.get("arvalid"):
        if env.cycle - start > 2000:
            raise TestbenchError("memory AR not offered")
        await env.cycles(1)
    stray = responder.send(Stray(s, CHANNEL_R, mem.pins.get("arid"), R_AR_PENDING, data=(1 << 256) - 1, last=1))
    await until(env, lambda: stray.cycle is not None, "R before the AR handshake")
    mem.ar_ready_prob = 1.0
    await env.cycles(30)
    for mode in ("at", "under"):
        bench.probe(1, s, mode)
        await env.cycles(4)
    await bench.check_hcf(f"after {stray.describe()}")
    bench.marks.hit(MARK_DROPPED_THEN_MISS)

    # A third beat with rlast high right after the last beat of a fill, then probes
    mem.read_latency = 30
    line = bench.line(s)
    env.send(2, read(line * LINE_BYTES, 1, 5, ident=5, user=IO_REQUESTER))
    ar = await ar_of(env, bench, line)
    await until(env, lambda: ar["last"] is not None, "last beat of the read")
    stray = responder.send(Stray(s, CHANNEL_R, ar["id"], R_EXTRA, data=(1 << 256) - 1, last=1))
    await until(env, lambda: stray.cycle is not None, "third R beat")
    env.log.info("%s, %d cycles after the last beat", stray.describe(), stray.cycle - ar["last"])
    mem.read_latency = 200
    background_writes(bench, s, 2, sets=(21,))
    await env.cycles(20)
    for mode in ("at", "under"):
        bench.probe(1, s, mode)
        await env.cycles(4)
    await bench.check_hcf("after a third R beat")
    bench.marks.hit(MARK_DROPPED_THEN_MISS)

    # A B before the second W beat of a write-back, then probes while the write still waits
    set_index = 22
    for index in range(env.build.ways):
        env.send(index % 4, bench.stim.full_line_write(bench.line(s, set_index), ident=6))
    await env.drain()
    await env.drain_memory()
    mem.w_ready_prob = 0.0
    env.send(2, bench.stim.full_line_write(bench.line(s, set_index), ident=6))
    await until(env, lambda: responder.writes_without_data(s), "write-back AW")
    stray = responder.send(Stray(s, CHANNEL_B, responder.writes_without_data(s)[0], B_DATA_WAIT))
    await until(env, lambda: stray.cycle is not None, "B before the write data")
    for mode in ("at", "under"):
        probe = bench.probe(1, s, mode)
        await env.cycles(4)
    await bench.check_hcf(f"after {stray.describe()}")
    if probe.ar["depth"] < 1:
        raise TestbenchError(f"{probe.describe()}: the write-back waiting for its data was not counted")
    bench.marks.hit(MARK_DROPPED_THEN_MISS)
    mem.w_ready_prob = 1.0
    await env.drain_memory()
    env.log.info("%s, %d dropped by the testbench's windows", responder.summary(), len(bench.monitor.dropped))
    await env.end()


async def until(env, condition, what, limit=3000):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise TestbenchError(f"{what}: not within {limit} cycles")
        await env.cycles(1)


@cocotb.test()
async def weight_written_around_a_last_r_beat(dut):
    env, bench = await setup(dut, 611)
    s = 0
    mem = env.mems[s]
    mem.read_latency = 80
    mem.interleave = False
    new_weight = 90

    # Measure on an idle slice the cycles from the memory AR to the last beat, and from a submit to the access phase
    probe = bench.probe(0, s, 0)
    await env.drain()
    gap = probe.ar["last"] - probe.ar["cycle"]
    submitted = env.cycle
    request = await bench.apb_write(REG_QDEPTH_WEIGHT, 0)
    lead = request["cycle"] - submitted
    env.log.info("memory AR to last beat %d cycles, APB submit to access phase %d", gap, lead)
    await bench.check_hcf("idle probe")

    correction = 0
    for offset in (-1, 0, 1):
        for attempt in range(AIM_ATTEMPTS):
            # Keep one write miss in flight so that the probe meets a depth of at least one
            mem.read_latency = 400
            background_writes(bench, s, 1, sets=(30,))
            await env.cycles(24)
            mem.read_latency = 80
            bench.planned_weight = new_weight
            probe = bench.probe(0, s, "under")
            await until(env, lambda: probe.ar is not None, "probe AR")
            target = probe.ar["cycle"] + gap + offset - 2 - lead - correction
            await until(env, lambda: env.cycle >= target, "aim cycle", limit=400)
            request = await bench.apb_write(REG_QDEPTH_WEIGHT, new_weight)
            bench.weights.note(request["cycle"] + 2, new_weight)
            await env.drain()
            achieved = request["cycle"] + 2 - probe.ar["last"]
            await bench.check_hcf(f"weight in force at offset {achieved} from the last beat")
            env.log.info("offset %d, attempt %d: effect cycle %d, last beat %d, %s", offset, attempt + 1,
                         request["cycle"] + 2, probe.ar["last"], "high" if probe.expected else "low")
            if probe.ar["depth"] >= 1 and probe.expected != (achieved <= 0):
                raise TestbenchError(f"testbench: {probe.describe()} judged against the wrong weight")
            await bench.set_weight(0)
            correction += achieved - offset
            if achieved == offset and probe.ar["depth"] >= 1:
                bench.marks.hit(WEIGHT_MARKS[offset])
                break
        else:
            raise TestbenchError(f"weight effect at offset {offset} from a last beat not reached in {AIM_ATTEMPTS} "
                                 "attempts")
    await env.end()


@cocotb.test()
async def issued_count_wraps_with_a_discount(dut):
    env, bench = await setup(dut, 613, weight=25)
    s = 0
    mem = env.mems[s]
    mem.read_latency = 400
    for mode in ("under", "at", "under", "at"):
        # Snapshot just below the wrap, with two write misses in flight ahead of the probe
        core = bench.free_core()
        env.cores.jump(core, env.cycle + 2, 0xFFF0)
        background_writes(bench, s, 2, sets=(40, 41))
        await env.cycles(20)
        probe = bench.probe(0, s, mode, core=core)
        await env.drain()
        await bench.check_hcf(f"wrapped count, probe {mode}")
        if probe.snapshot != 0xFFF0 or probe.snapshot + probe.raw < 1 << 16:
            raise TestbenchError(f"{probe.describe()}: the count did not wrap from snapshot {probe.snapshot:#x}")
        if probe.ar["depth"] < 1:
            raise TestbenchError(f"{probe.describe()}: no discount")
    await env.end()


@cocotb.test()
async def reset_in_mid_traffic_then_miss_in_first_cycle(dut):
    env, bench = await setup(dut, 615, weight=255)
    s = 0
    mem = env.mems[s]
    mem.read_latency = 300

    # Reads and write misses in flight, and their count in SLICE_STATUS
    background_writes(bench, s, 4, sets=(50,))
    for index in range(4):
        env.send(index % 4, read(bench.line(s) * LINE_BYTES, 1, 5, ident=index, user=0))
    await env.cycles(60)
    field = await bench.in_flight_field(s)
    env.log.info("in-flight field %d before the reset, testbench count %d", field, bench.monitor.count(s, env.cycle))
    if field < 4:
        raise TestbenchError(f"in-flight field {field} with at least four reads in flight")

    # Reset with everything in flight; a probe miss is offered from cycle 0 and the weight written again
    core = 3
    box = {}

    def on_release():
        bench.monitor.reset()
        bench.probes.clear()
        bench.waiting.clear()
        bench.busy_cores.clear()
        bench.weights = Weights()
        line = bench.line(s)
        probe = bench.probe(0, s, "at", line=line, core=core)
        box["probe"] = probe
        request = env.apb.submit(True, REG_QDEPTH_WEIGHT, 255)
        if env.scoreboard is not None:
            request["on_done"] = env._write_done
        box["request"] = request

    await env.reset(8, on_release=on_release)
    request = box["request"]
    bench.weights.note(request["cycle"] + 2, 255)
    bench.planned_weight = 255
    probe = box["probe"]
    bench.hcf_base = {0: 0}
    bench.expected_high = defaultdict(int)
    await env.drain()
    field = await bench.in_flight_field(s)
    await bench.check_hcf("probe accepted in the first cycle after the reset")
    env.log.info("%s accepted in cycle %d, in-flight field %d after it", probe.describe(), probe.txn.accept_cycle,
                 field)
    if probe.ar["depth"] != 0 or probe.expected:
        raise TestbenchError(f"{probe.describe()}: expected depth 0 and low cost after the reset")
    await env.end()


@cocotb.test()
async def partition_scope_thresholds_diverge(dut):
    env, bench = await setup(dut, 617, weight=100)
    parts = env.build.parts
    deep, shallow = (1, 2) if parts >= 3 else (0, 0)
    if parts < 3:
        env.log.info("one partition only: both groups of misses train controller 0")

    # Map core 1 to the deep partition and core 2 to the shallow one, then partition scope
    for register in range(64 // PART_MAP_PER_REG):
        value = 0
        for field in range(PART_MAP_PER_REG):
            user = register * PART_MAP_PER_REG + field
            part = deep if user == 1 else shallow if user == 2 else 0
            value |= part << 4 * field
        await bench.apb_write(REG_PART_MAP_BASE + 4 * register, value)
    await bench.apb_write(REG_THRESH_SCOPE, 1)
    await bench.apb_write(REG_PERIOD, 4)
    await bench.apb_write(REG_BAND, 1 | 4 << 16)
    await env.cycles(4)
    env.cores.configure(1, rate=4.0)
    env.cores.configure(2, rate=4.0)
    s = 0
    for mem in env.mems:
        mem.read_latency = 100

    # Deep misses go in bursts of eight, shallow ones one at a time, one period each
    for burst in range(2):
        for index in range(8):
            env.send(index % 4, bench.stim.full_line_read(bench.line(s), ident=index, user=1))
        await env.drain()
    for index in range(16):
        env.send(index % 4, bench.stim.full_line_read(bench.line(s), ident=index, user=2))
        await env.drain()
    await bench.quiet()
    thresholds = {}
    for part in sorted({deep, shallow}):
        await bench.apb_write(REG_THRESH_SELECT, part)
        await env.cycles(4)
        thresholds[part] = (await env.reg_read(REG_SLICE_STATUS_BASE + 4 * s)) & 0xFFFF
    env.log.info("thresholds after one period each: %s", thresholds)
    if parts >= 3 and not thresholds[deep] < THRESHOLD < thresholds[shallow]:
        raise TestbenchError(f"thresholds {thresholds}: the deep partition should step down and the shallow one up")
    await env.end()


@cocotb.test()
async def in_flight_field_read_under_traffic(dut):
    env, bench = await setup(dut, 619, weight=8)
    rng = bench.rng
    for mem in env.mems:
        mem.read_latency = 60
        mem.read_jitter = 40
        mem.interleave = True
        mem.write_latency = 20
    seen = defaultdict(set)
    for round_index in range(scaled(6)):
        for s in range(env.slices):
            background_writes(bench, s, 10, sets=(60, 61))
            for index in range(6):
                env.send(index % 4, read(bench.line(s) * LINE_BYTES, 1, 5, ident=index, user=0))
        for _ in range(40):
            s = rng.randrange(env.slices)
            seen[s].add(await bench.in_flight_field(s))
        await env.drain()
    env.log.info("in-flight fields read: %s", {s: sorted(values)[-4:] for s, values in sorted(seen.items())})
    if not any(max(values) >= 4 for values in seen.values()):
        raise TestbenchError("no read of the in-flight field saw four or more requests")
    await env.end()


@cocotb.test()
async def weight_zero_read_after_fill_hits(dut):
    env, bench = await setup(dut, 621)
    s = 0
    mem = env.mems[s]
    mem.read_latency = 60
    mem.interleave = False
    hits = await bench.counter(0, HIT_OFFSET)
    fills = {}
    env.commit_hooks.append(lambda record: fills.__setitem__((record["slice"], record["line"]), record)
                            if record["kind_name"] == "fill" else None)

    # Calibrate: memory AR to last beat, and slave send to AR handshake, on an idle slice
    probe = bench.probe(0, s, 0)
    await env.drain()
    gap = probe.ar["last"] - probe.ar["cycle"]
    reached = {}
    expected_hits = 0
    lag = 2
    for offset in (-1, 0, 1, 2):
        for attempt in range(AIM_ATTEMPTS):
            line = bench.line(s, 70)
            env.send(0, bench.stim.full_line_read(line, ident=1, user=5))
            ar = await ar_of(env, bench, line)
            target = ar["cycle"] + gap + offset
            await until(env, lambda: env.cycle >= target - lag, "aim cycle", limit=400)
            second = env.send(1, bench.stim.full_line_read(line, ident=2, user=6))
            await env.drain()
            fill = fills[(s, line)]
            last = ar["last"]
            if fill["cycle"] - last != FILL_COMMIT_DELAY:
                raise TestbenchError(f"fill of line {line:#x} committed {fill['cycle'] - last} cycles after its last "
                                     f"beat, {FILL_COMMIT_DELAY} in release 1.3")
            outcome = second.commits[-1]["outcome_name"]
            commit_cycle = second.commits[-1]["cycle"]
            achieved = second.accept_cycle - last
            env.log.info("offset %d attempt %d: second read accepted %d cycles after the last beat, committed %d "
                         "cycles after the fill, %s", offset, attempt + 1, achieved, commit_cycle - fill["cycle"],
                         outcome)
            if commit_cycle > fill["cycle"] and outcome != "hit":
                raise TestbenchError(f"read of line {line:#x} committed after its fill and did not hit ({outcome})")
            expected_hits += int(outcome == "hit")
            if commit_cycle == fill["cycle"] + 1:
                bench.marks.hit(MARK_READ_AFTER_FILL_HITS)
            lag += achieved - offset
            if achieved == offset:
                reached[offset] = outcome
                break
        else:
            raise TestbenchError(f"second read at offset {offset} from the last beat not reached")
    value = await bench.counter(0, HIT_OFFSET)
    env.log.info("outcomes by offset %s, HIT %d, expected %d", reached, value, hits + expected_hits)
    if value != hits + expected_hits:
        raise TestbenchError(f"HIT of partition 0 {value}, expected {hits + expected_hits}")
    if not bench.marks.hits[MARK_READ_AFTER_FILL_HITS]:
        raise TestbenchError("no read committed in the cycle after its line's fill")

    # Misses into the set take victims by the costs that the hits raised
    for index in range(env.build.ways + 2):
        env.send(index % 4, bench.stim.full_line_read(bench.line(s, 70), ident=8 + index, user=7))
    await env.end()


async def ar_of(env, bench, line, limit=3000):
    found = {}

    def listener(ar):
        if ar["addr"] == line * LINE_BYTES:
            found["ar"] = ar

    bench.monitor.listeners.append(listener)
    await until(env, lambda: "ar" in found, f"memory AR of line {line:#x}", limit)
    bench.monitor.listeners.remove(listener)
    return found["ar"]


@cocotb.test()
async def random_traffic_with_weights(dut):
    env, bench = await setup(dut, 623)
    rng = bench.rng
    env.progress_every = 5000
    pool = [bench.line(s, set_index) for s in range(env.slices) for set_index in (80, 81)
            for _ in range(env.build.ways + 3)]
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.7
        mem.aw_ready_prob = 0.7
        mem.w_ready_prob = 0.6
    for core in range(32):
        env.cores.configure(core, rate=rng.choice((0.0, 1.0, 4.0, 20.0)), stall_on_miss=rng.random() < 0.5)

    # Random shapes, with weight writes and status reads between them
    total = scaled(1500)
    for index in range(total):
        env.send(rng.randrange(4), bench.stim.burst(rng.choice(pool), rng.random() < 0.4, ident=rng.randrange(8),
                                                    user=rng.randrange(64)))
        if index % 50 == 49:
            await bench.apb_write(REG_QDEPTH_WEIGHT, rng.choice((0, 1, 2, 7, 30, 128, 255)))
            await bench.in_flight_field(rng.randrange(env.slices))
        if index % 250 == 249:
            await env.drain()
            env.log.info("%d of %d requests done", index + 1, total)
    await env.end()


@cocotb.test()
async def weight_reads_back(dut):
    env, bench = await setup(dut, 631)

    # Read the reset value, then each written weight, through the scoreboard
    expected = 0
    for value in (None, 0x5A, 0xFF, 0x01):
        if value is not None:
            await bench.set_weight(value)
            expected = value
        seen = await env.reg_read(REG_QDEPTH_WEIGHT)
        env.log.info("QDEPTH_WEIGHT reads %#x, expected %#x", seen, expected)
        if seen != expected:
            raise TestbenchError(f"QDEPTH_WEIGHT read {seen:#x}, expected {expected:#x}")
    await env.end()
