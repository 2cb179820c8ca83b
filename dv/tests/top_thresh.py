"""Threshold controllers per partition."""

import random

import cocotb

from llc_agents import TestbenchError
from llc_cores import Core, StallPolicy
from llc_env import MODE_AUTO, MODE_FORCE_OFF, MODE_FORCE_ON, PART_MAP_PER_REG, LlcEnv, Registers, WatchdogError
from llc_stimulus import Stimulus, scaled
from model_defs import hist_index
from model_registers import (
    PART_CNT_STRIDE,
    REG_PART_CNT_BASE,
    REG_PART_MAP_BASE,
    REG_POLICY_MODE,
    REG_SLICE_STATUS_BASE,
    REG_THRESH_INIT,
    REG_THRESH_LIMITS,
    REG_THRESH_SCOPE,
    REG_THRESH_SELECT,
)

SLICE = 0
PERIOD_LOG2 = 4
PERIOD = 1 << PERIOD_LOG2
SLICE_SCOPE = 0
PARTITION_SCOPE = 1
HIT_OFFSET = 0x00
MISS_OFFSET = 0x08
HCF_OFFSET = 0x10
WAITING_OFFSETS = (-2, -1, 0)
FAST_RATE = 20.0
AIM_ATTEMPTS = 6
PHASE_CYCLE_LIMIT = 150000

# Bits of tb_thresh_mark, one per cover point of the testbench
MARK_SLICE_SCOPE = 0
MARK_PARTITION_SCOPE = 1
MARK_END_E_MINUS_2 = 2
MARK_END_E_MINUS_1 = 3
MARK_END_E = 4
MARK_NO_END_NEARBY = 5
MARK_ADJACENT_ENDS = 6
MARK_SELECT_REFUSED = 7


class Marks:
    """Finds the cover cases in the model's fill trace and restart notes and pulses tb_thresh_mark."""

    def __init__(self, env):
        self.env = env
        self.signal = env.dut.tb_thresh_mark
        self.pending = 0
        self.shown = 0
        self.hits = [0] * 8
        self.model = None
        env.cycle_hooks.append(self._tick)

    def hit(self, bit):
        self.pending |= 1 << bit
        self.hits[bit] += 1

    def _attach(self, model):
        # A reset gives the scoreboard a new model, so trace the new one from its start
        self.model = model
        model.fill_trace = []
        self.kept = []
        self.notes_seen = 0
        self.recent = {}
        self.ends_seen = {}
        self.waiting = []

    def _scan(self):
        model = self.env.scoreboard.model
        if model is not self.model:
            self._attach(model)
        trace = model.fill_trace
        for note in trace:
            if not note.counted:
                continue
            if not note.scope:
                self.hit(MARK_SLICE_SCOPE)
            elif note.part or self.env.build.parts == 1:
                self.hit(MARK_PARTITION_SCOPE)
            self.recent.setdefault(note.slice, []).append(note)
        self.kept += [note for note in trace if note.counted]
        del self.kept[:-4096]
        trace.clear()
        for notes in self.recent.values():
            del notes[:-64]

        # Period ends of two controllers of one slice whose last misses committed in adjacent cycles
        for slice_model in model.slices:
            for controller in slice_model.cost.controllers:
                key = (slice_model.index, controller.index)
                count = len(controller.period_results)
                for result in controller.period_results[self.ends_seen.get(key, 0):]:
                    self._end(slice_model.index, controller.index, result.commit_cycle)
                self.ends_seen[key] = count

        # Restarts are judged once the fills of their effect cycle have been traced
        self.waiting += model.restart_notes[self.notes_seen:]
        self.notes_seen = len(model.restart_notes)
        done = self.env.scoreboard.cycle or 0
        groups = {}
        keep = []
        for note in self.waiting:
            if note.cycle >= done - 1:
                keep.append(note)
            else:
                groups.setdefault((note.slice, note.cycle), []).append(note)
        self.waiting = keep
        for notes in groups.values():
            self._restart(notes)

    def _end(self, slice_index, controller, cycle):
        ends = self.recent.setdefault(("ends", slice_index), [])
        for other, other_cycle in ends:
            if other != controller and abs(other_cycle - cycle) == 1:
                self.hit(MARK_ADJACENT_ENDS)
        ends.append((controller, cycle))
        del ends[:-32]

    def _restart(self, notes):
        """Judge the restart of every controller of one slice in one effect cycle."""
        first = notes[0]
        fills = [fill for fill in self.recent.get(first.slice, ()) if first.cycle - 2 <= fill.cycle <= first.cycle]
        dropped = set()
        for note in notes:
            dropped.update(note.dropped)
            if note.count_before == note.period - 1 and any(
                    fill.cycle == note.cycle and fill.controller == note.controller for fill in fills):
                self.hit(MARK_END_E)
        if 2 in dropped:
            self.hit(MARK_END_E_MINUS_2)
        if 1 in dropped:
            self.hit(MARK_END_E_MINUS_1)
        if not fills and not dropped:
            self.hit(MARK_NO_END_NEARBY)

    def _tick(self, cycle):
        if cycle % 4 == 0 and self.env.scoreboard is not None:
            self._scan()
        value, self.pending = self.pending, 0
        if value != self.shown:
            self.signal.value = value
            self.shown = value


class FillAim:
    """Predicts the commit cycle of a memory fill from its memory AR and lands register writes around it.

    The delay from the memory AR handshake to the fill commit is measured once on an idle slice, with a
    fixed memory latency. Every aimed write is checked afterwards against the commit record.
    """

    def __init__(self, env):
        self.env = env
        self.delay = None
        self.ar = {}
        self.fills = {}
        self.due = {}
        original = env.event

        def event(name, *args):
            original(name, *args)
            if name == "mem_ar":
                hs, slice_index, ident = args[:3]
                self.ar[(slice_index, ident)] = hs

        env.event = event
        env.commit_hooks.append(self._commit)
        env.cycle_hooks.append(self._tick)

    def _commit(self, record):
        if record["kind_name"] == "fill":
            self.fills[(record["slice"], record["mshr"])] = record["cycle"]

    def _tick(self, cycle):
        for request in self.due.pop(cycle, ()):
            apb = self.env.apb
            if apb.pending:
                request["late"] = True
                continue
            submitted = apb.submit(True, request["addr"], request["data"])
            submitted["on_done"] = self.env._write_done
            request["apb"] = submitted

    async def _wait(self, what, ready, limit=3000):
        start = self.env.cycle
        while not ready():
            await self.env.cycles(1)
            if self.env.cycle - start > limit:
                raise WatchdogError(f"{what} not seen after {limit} cycles")

    async def miss_key(self, txn):
        """Slice and miss entry of a read that missed, once its memory AR was seen."""
        await self._wait(f"miss of {txn.describe()}", lambda: any(
            record["outcome_name"] == "miss" for record in txn.commits))
        record = next(record for record in txn.commits if record["outcome_name"] == "miss")
        key = (record["slice"], record["mshr"])
        await self._wait(f"memory AR of {txn.describe()}",
                         lambda: self.ar.get(key, -1) > record["cycle"])
        return key, record["cycle"]

    async def fill_cycle(self, key, after):
        await self._wait(f"fill of entry {key}", lambda: self.fills.get(key, -1) > after)
        return self.fills[key]

    async def calibrate(self, txn_factory):
        await self.env.drain()
        await self.env.cycles(16)
        txn = txn_factory()
        self.env.send(0, txn)
        key, _ = await self.miss_key(txn)
        ar = self.ar[key]
        commit = await self.fill_cycle(key, ar)
        self.delay = commit - ar
        await self.env.drain()
        self.env.log.info("fill commit %d cycles after its memory AR on an idle slice", self.delay)

    async def land(self, txn, offset, addr, data, port=0):
        """Send a read miss and land a write whose effect cycle is ``offset`` cycles after its fill commit.

        Returns the offset achieved (effect cycle minus the fill commit cycle), or None when the write
        could not be placed.
        """
        self.env.send(port, txn)
        key, commit = await self.miss_key(txn)
        predicted = self.ar[key] + self.delay
        submit = predicted + offset - 3
        request = {"addr": addr, "data": data}
        if submit <= self.env.cycle:
            self.env.log.info("write %#x for offset %d too late to place", addr, offset)
            await self.fill_cycle(key, commit)
            return None
        self.due.setdefault(submit, []).append(request)
        filled = await self.fill_cycle(key, commit)
        await self._wait("aimed write", lambda: request.get("late") or
                         (request.get("apb") is not None and request["apb"]["event"].is_set()))
        if request.get("late"):
            self.env.log.info("write %#x for offset %d found the APB busy", addr, offset)
            return None
        done = request["apb"]
        if done.get("mismatch"):
            raise TestbenchError(done["mismatch"])
        effect = done["cycle"] + 2
        self.env.log.info("write %#x = %#x: effect cycle %d, fill commit %d (predicted %d), offset %d", addr, data,
                          effect, filled, predicted, effect - filled)
        return effect - filled


class Bench:
    def __init__(self, env):
        self.env = env
        self.regs = Registers(env)
        self.parts = env.build.parts
        self.select = 0
        self.marks = Marks(env)
        self.aim = FillAim(env)
        self.stim = Stimulus(env, random.Random(env.seed + 71))
        self.next_line = {}
        self.last_line = None
        self.recent = []
        self.set_tags = 0

    @property
    def model(self):
        return self.env.scoreboard.model

    def controllers(self, slice_index=SLICE):
        return self.model.slices[slice_index].cost.controllers

    def part_of(self, user):
        return (user & 0x1F) % self.parts

    def user_of(self, part, index=0):
        """A core requester of the partition."""
        users = [user for user in range(32) if self.part_of(user) == part]
        return users[index % len(users)]

    async def map_users(self, part_of=None):
        part_of = part_of or self.part_of
        for register in range(64 // PART_MAP_PER_REG):
            value = 0
            for field in range(PART_MAP_PER_REG):
                value |= part_of(register * PART_MAP_PER_REG + field) << 4 * field
            assert not await self.env.reg_write(REG_PART_MAP_BASE + 4 * register, value)

    async def set_scope(self, value):
        assert not await self.env.reg_write(REG_THRESH_SCOPE, value), f"THRESH_SCOPE {value} refused"

    async def status(self, part, slice_index=SLICE):
        """SLICE_STATUS of a slice with THRESH_SELECT at the partition; the scoreboard checks the read."""
        if part != self.select:
            assert not await self.env.reg_write(REG_THRESH_SELECT, part), f"THRESH_SELECT {part} refused"
            self.select = part
        value = await self.env.reg_read(REG_SLICE_STATUS_BASE + 4 * slice_index)
        return {"thresh": value & 0xFFFF, "cs_on": value >> 16 & 1}

    async def high_fills(self, part):
        """HCF_LO of a partition after a quiet spell, compared with the model's count."""
        await self.env.drain()
        await self.env.cycles(16)
        value = await self.env.reg_read(REG_PART_CNT_BASE + PART_CNT_STRIDE * part + HCF_OFFSET)
        expected = self.env.scoreboard.expected_counters()["high_fills"][part] & 0xFFFFFFFF
        if value != expected:
            raise TestbenchError(f"HCF_LO of partition {part} reads {value}, the model counts {expected}")
        return value

    def new_line(self, slice_index=SLICE, base=0x2000000):
        line = self.next_line.get(slice_index, base + slice_index * 0x100000)
        while True:
            if self.env.lines_in_slice(slice_index, 1, start=line)[0] == line:
                break
            line += 1
        self.next_line[slice_index] = line + 1
        return line

    def miss(self, user, slice_index=SLICE, ident=0):
        return self.stim.full_line_read(self.new_line(slice_index), ident=ident, user=user)

    async def settle(self, txns, limit=20000):
        """Wait for the responses of these requests only, so that other traffic may go on."""
        start = self.env.cycle
        while any(txn.done_cycle is None for txn in txns):
            await self.env.cycles(1)
            if self.env.cycle - start > limit:
                raise WatchdogError(f"{len(txns)} requests not answered after {limit} cycles")

    async def misses(self, user, count, slice_index=SLICE, port=None):
        txns = [self.env.send(index % 4 if port is None else port, self.miss(user, slice_index, ident=index % 8))
                for index in range(count)]
        self.recent = [txn.addr // 64 for txn in txns][-8:] or self.recent
        await self.settle(txns)

    async def count_to(self, part, count, user=None):
        """Bring the period count of a controller of slice 0 to ``count`` with misses of one partition."""
        unit = self.controllers()[part]
        if unit.period_count > count:
            await self.misses(user if user is not None else self.user_of(part),
                              (1 << self.model.config.period_log2) - unit.period_count)
        await self.misses(user if user is not None else self.user_of(part), count - unit.period_count)
        if unit.period_count != count:
            raise TestbenchError(f"controller {part} counts {unit.period_count} misses, expected {count}")

    def rates(self, rate):
        for core in range(32):
            self.env.cores.configure(core, rate=rate)


async def setup(dut, scope=PARTITION_SCOPE, period_log2=PERIOD_LOG2, band=(1, 4), latency=100, watchdog=4000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    if env.scoreboard is None:
        raise AssertionError("the threshold tests compare against the reference model, which is switched off")
    bench = Bench(env)
    bench.rates(0.0)

    # Read the reset values of the scope and the select, which the scoreboard compares
    for addr in (REG_THRESH_SCOPE, REG_THRESH_SELECT):
        await env.reg_read(addr)
    for mem in env.mems:
        mem.read_latency = latency
        mem.read_jitter = 0
    assert not await bench.regs.write("period", period_log2)
    assert not await bench.regs.set_band(*band)
    await bench.map_users()
    await bench.set_scope(scope)
    env.log.info("%d partitions, scope %s, period %d misses, band %d to %d", bench.parts,
                 "partition" if scope else "slice", 1 << period_log2, *band)
    return env, bench


def other_parts(bench):
    """Two partitions other than 0 where the build has them, else partition 0 twice."""
    first = min(1, bench.parts - 1)
    second = min(2, bench.parts - 1)
    return first, second


def note_shared(env, bench, what):
    if bench.parts == 1:
        env.log.info("one partition: %s share controller 0, so only its own state is checked", what)


STALL = StallPolicy(rate=1.0, window=0, depth=1)
COVER = StallPolicy(rate=8.0, window=None, depth=8)


@cocotb.test()
async def stalling_and_covering_partitions_diverge(dut):
    env, bench = await setup(dut, period_log2=8, band=(8, 16), latency=40, watchdog=6000)
    assert not await bench.regs.write("tolerance", 64)
    rng = random.Random(env.seed * 5 + 3)
    stalling, covering = other_parts(bench)
    note_shared(env, bench, "the stalling and covering cores")
    sets = list(range(min(max(1, 128 // env.build.ways), env.build.sets)))

    # Stalling cores in one partition, covering cores in another
    cores = []
    used = set()
    for part, policy in ((stalling, STALL), (covering, COVER)):
        numbers = [user for user in range(32) if bench.part_of(user) == part and user not in used][:3]
        used.update(numbers)
        for number in numbers:
            core = Core(env, number, policy, random.Random(rng.randrange(1 << 30)), slice_index=SLICE, sets=sets)
            core.active = True
            cores.append(core)
    env.log.info("stalling cores %s in partition %d, covering cores %s in partition %d",
                 [core.core for core in cores if core.policy is STALL], stalling,
                 [core.core for core in cores if core.policy is COVER], covering)

    # Read both controllers after each period end until each has ended two periods
    units = bench.controllers()
    seen = {stalling: [], covering: []}
    start = env.cycle
    while min(units[stalling].period_ends, units[covering].period_ends) < 2:
        await env.cycles(32)
        for part in (stalling, covering):
            ends = units[part].period_ends
            if ends and len(seen[part]) < ends:
                status = await bench.status(part)
                seen[part].append((ends, status["thresh"], status["cs_on"]))
                env.log.info("cycle %d: partition %d after %d periods, threshold %d, CS %d", env.cycle, part, ends,
                             status["thresh"], status["cs_on"])
        if env.cycle - start > PHASE_CYCLE_LIMIT:
            raise WatchdogError(f"periods not done after {PHASE_CYCLE_LIMIT} cycles: "
                                f"{units[stalling].period_ends} and {units[covering].period_ends}")
    for core in cores:
        core.active = False
    await env.drain()

    # The two controllers moved apart, and the readback shows each of them
    final = {part: await bench.status(part) for part in (stalling, covering)}
    for part in (stalling, covering):
        results = units[part].period_results
        env.log.info("partition %d: %s", part, [(r.high_count, r.average, r.threshold, int(r.cs_auto))
                                               for r in results])
    if stalling != covering:
        assert final[stalling]["thresh"] < 128 < final[covering]["thresh"], \
            f"thresholds did not diverge: stalling {final[stalling]}, covering {final[covering]}"
        first_stalling = units[stalling].period_results[0]
        first_covering = units[covering].period_results[0]
        assert first_stalling.cs_auto and not first_covering.cs_auto, \
            "after the first period CS should be on for the stalling partition and off for the covering one"
        for part, wanted in ((stalling, 1), (covering, 0)):
            first = [cs for ends, _, cs in seen[part] if ends == 1]
            if not first:
                env.log.info("partition %d: no read fell between its first and second period ends", part)
            assert all(cs == wanted for cs in first), f"partition {part} read CS {first} after its first period"
        others = [unit for unit in units if unit.index not in (stalling, covering)]
        assert all(unit.period_ends == 0 for unit in others), "a controller of another partition counted misses"
    await env.end()


async def restart_case(env, bench, part, offset, value=PARTITION_SCOPE):
    """Land a THRESH_SCOPE write at ``offset`` cycles after the fill that ends a period of ``part``."""
    period = 1 << bench.model.config.period_log2
    user = bench.user_of(part)
    for attempt in range(AIM_ATTEMPTS):
        await bench.count_to(part, period - 1)
        txn = bench.miss(user)
        achieved = await bench.aim.land(txn, offset, REG_THRESH_SCOPE, value)
        await bench.settle([txn])
        await env.cycles(8)
        status = await bench.status(part)
        env.log.info("restart at offset %s (wanted %d, attempt %d): partition %d threshold %d, CS %d", achieved,
                     offset, attempt + 1, part, status["thresh"], status["cs_on"])
        if achieved == offset:
            return True
    return False


@cocotb.test()
async def scope_write_lands_on_a_period_end(dut):
    env, bench = await setup(dut)
    part, other = other_parts(bench)
    rng = random.Random(env.seed * 7 + 1)
    assert not await bench.regs.write("thresh_init", 200)
    await bench.set_scope(PARTITION_SCOPE)

    # Writes to every slice from requesters of every partition keep the pipelines busy
    running = [True]

    async def traffic():
        stim = Stimulus(env, random.Random(env.seed + 5))
        while running[0]:
            s = rng.randrange(env.slices)
            line = env.lines_in_slice(s, 1, start=0x3000000 + rng.randrange(1 << 16))[0]
            env.send(rng.randrange(1, 4), stim.burst(line, True, ident=8 + rng.randrange(8),
                                                     user=rng.randrange(64)))
            await env.cycles(rng.randrange(2, 12))

    # A period of high-cost misses gives a step that a dropped end would leave behind
    await bench.aim.calibrate(lambda: bench.miss(bench.user_of(part)))
    task = cocotb.start_soon(traffic())
    missed = []
    for offset in (0, 1, 2, 3):
        if not await restart_case(env, bench, part, offset):
            missed.append(offset)

    # A restart with no fill near it, and one back to slice scope and out again
    running[0] = False
    await task
    await env.drain()
    await env.cycles(16)
    await bench.set_scope(PARTITION_SCOPE)
    await bench.set_scope(SLICE_SCOPE)
    await bench.misses(bench.user_of(other), PERIOD)
    await bench.set_scope(PARTITION_SCOPE)
    for check in range(bench.parts):
        await bench.status(check)
    await bench.misses(bench.user_of(part), PERIOD + 3)
    await bench.status(part)
    await env.end()
    assert not missed, f"no write landed at offsets {missed} of a period end after {AIM_ATTEMPTS} attempts"


@cocotb.test()
async def thresh_init_in_partition_scope(dut):
    env, bench = await setup(dut)
    low, high = other_parts(bench)

    # One partition steps down with high-cost misses, another steps up with low-cost ones
    await bench.misses(bench.user_of(low), PERIOD)
    env.cores.configure(bench.user_of(high), rate=FAST_RATE)
    await bench.misses(bench.user_of(high), PERIOD)
    for part in range(bench.parts):
        await bench.status(part)

    # THRESH_INIT loads every controller
    assert not await bench.regs.write("thresh_init", 300)
    for part in range(bench.parts):
        status = await bench.status(part)
        assert status["thresh"] == 300, f"partition {part} threshold {status['thresh']} after THRESH_INIT 300"

    # A load in the commit cycle of a period end, and in each of the two cycles after it
    await bench.aim.calibrate(lambda: bench.miss(bench.user_of(low)))
    period = PERIOD
    missed = []
    for offset, value in ((0, 400), (1, 500), (2, 600), (3, 700)):
        for attempt in range(AIM_ATTEMPTS):
            await bench.count_to(low, period - 1)
            achieved = await bench.aim.land(bench.miss(bench.user_of(low)), offset, REG_THRESH_INIT, value)
            await env.drain()
            status = await bench.status(low)
            env.log.info("THRESH_INIT %d at offset %s: partition %d threshold %d", value, achieved, low,
                         status["thresh"])
            if achieved == offset:
                break
        else:
            missed.append(offset)
    for part in range(bench.parts):
        await bench.status(part)
    await env.end()
    assert not missed, f"no THRESH_INIT write landed at offsets {missed} of a period end"


@cocotb.test()
async def period_ends_of_two_controllers_in_adjacent_cycles(dut):
    env, bench = await setup(dut)
    first, second = other_parts(bench)
    note_shared(env, bench, "both requesters")
    env.mems[SLICE].interleave = True
    env.cores.configure(bench.user_of(second), rate=FAST_RATE)
    units = bench.controllers()

    # Both controllers one miss short of a period end, then both last misses together
    achieved = False
    for attempt in range(3 * AIM_ATTEMPTS):
        if first == second:
            await bench.count_to(first, PERIOD - 2)
        else:
            await bench.count_to(first, PERIOD - 1)
            await bench.count_to(second, PERIOD - 1)
        ends = (units[first].period_ends, units[second].period_ends)
        env.send(0, bench.miss(bench.user_of(first)))
        env.send(1, bench.miss(bench.user_of(second)))
        await env.drain()
        await env.cycles(4)
        last = (units[first].period_results[-1].commit_cycle, units[second].period_results[-1].commit_cycle)
        env.log.info("attempt %d: period ends committed in cycles %s", attempt + 1, last)
        if first != second and (units[first].period_ends, units[second].period_ends) == (ends[0] + 1, ends[1] + 1) \
                and abs(last[0] - last[1]) == 1:
            achieved = True
            break
        if first == second:
            achieved = True
            break
    for part in (first, second):
        await bench.status(part)
    await env.end()
    assert achieved, "the last misses of two controllers never committed in adjacent cycles"


@cocotb.test()
async def period_boundary_while_another_controller_trains(dut):
    env, bench = await setup(dut, band=(6, 10))
    rng = random.Random(env.seed + 29)
    env.mems[SLICE].interleave = True
    parts = sorted({0, *other_parts(bench)})
    # The first requester of each partition gives high-cost misses, the second low-cost ones
    for part in parts:
        env.cores.configure(bench.user_of(part, 1), rate=FAST_RATE)
        env.cores.configure(bench.user_of(part, 0), rate=0.0)

    # Stream fills of several partitions across many period ends, in bursts that do not end with a period
    for burst in range(scaled(8)):
        for index in range(3 * PERIOD + rng.randrange(1, PERIOD)):
            part = rng.choice(parts)
            env.send(index % 4, bench.miss(bench.user_of(part, int(rng.random() < 0.3)), ident=index % 8))
        await env.drain()
        for part in parts:
            await bench.status(part)

    # Find a period end with a high-cost fill of its own controller right after it and another controller's fill
    await env.cycles(8)
    trace = [note for note in bench.marks.kept if note.slice == SLICE]
    found = 0
    for controller in parts:
        for result in bench.controllers()[controller].period_results:
            end = result.commit_cycle
            own = [note for note in trace if note.controller == controller and note.high
                   and end < note.cycle <= end + 2]
            other = [note for note in trace if note.controller != controller and end <= note.cycle <= end + 2]
            if own and (other or len(parts) == 1):
                found += 1
    ends = sum(len(bench.controllers()[controller].period_results) for controller in parts)

    env.log.info("%d counted fills, %d period ends, %d of them with a high-cost fill of their own controller in the "
                 "two cycles after them and a fill of another controller beside it", len(trace), ends, found)
    await env.end()
    assert found, "no period end met a high-cost fill of its own controller next to a fill of another one"


@cocotb.test()
async def issued_count_wraps_in_partition_scope(dut):
    env, bench = await setup(dut)
    part = bench.parts - 1
    core = bench.user_of(part)
    for mem in env.mems:
        mem.read_latency = 400

    # Snapshot just below the wrap, the fill sees a small count after it: (now - snapshot) mod 2^16 = 32
    for index in range(PERIOD):
        env.cores.jump(core, env.cycle + 2, 0xFFF0)
        await env.cycles(4)
        txn = env.send(0, bench.miss(core, ident=1))
        while txn.accept_cycle is None:
            await env.cycles(1)
        env.cores.jump(core, env.cycle + 100, 0x0010)
        await env.drain()
    status = await bench.status(part)
    assert status["thresh"] == 120, f"partition {part} threshold {status['thresh']} after wrapped high-cost misses"
    if part:
        assert (await bench.status(0))["thresh"] == 128, "controller 0 moved in partition scope"
    await env.end()


@cocotb.test()
async def requester_moved_while_miss_in_flight(dut):
    env, bench = await setup(dut)
    old, new = other_parts(bench)
    note_shared(env, bench, "the old and new partition")
    user = bench.user_of(old)
    for mem in env.mems:
        mem.read_latency = 300
    units = bench.controllers()

    # The last miss of a period of the old partition is in flight when the requester moves
    await bench.count_to(old, PERIOD - 1)
    txn = env.send(0, bench.miss(user))
    while txn.accept_cycle is None:
        await env.cycles(1)
    moved = dict((u, bench.part_of(u)) for u in range(64))
    moved[user] = new
    await bench.map_users(lambda u: moved[u])
    written = env.cycle
    await env.drain()
    fill = txn.done_cycle
    assert fill > written, f"the miss was answered in cycle {fill}, before the PART_MAP writes ended in {written}"
    env.log.info("requester %d moved from partition %d to %d while its miss was in flight, answered in cycle %d",
                 user, old, new, fill)
    assert units[old].period_ends == 1, "the fill did not end the period of the partition it was looked up in"
    for part in (old, new):
        await bench.status(part)

    # Later misses of the requester count toward its new partition
    before = units[new].period_count
    await bench.misses(user, 3)
    assert units[new].period_count == before + 3 or old == new
    await bench.status(new)
    await env.end()


@cocotb.test()
async def forced_modes_in_partition_scope(dut):
    env, bench = await setup(dut)
    steady, jumping = other_parts(bench)
    note_shared(env, bench, "the steady and jumping partitions")

    # One partition keeps its average, the other jumps, so their automatic CS states differ
    await bench.misses(bench.user_of(steady), PERIOD)
    env.cores.configure(bench.user_of(jumping), rate=FAST_RATE)
    await bench.misses(bench.user_of(jumping), PERIOD)
    auto = {part: await bench.status(part) for part in (steady, jumping)}
    env.log.info("automatic CS: partition %d %d, partition %d %d", steady, auto[steady]["cs_on"], jumping,
                 auto[jumping]["cs_on"])
    if steady != jumping:
        assert auto[steady]["cs_on"] == 1 and auto[jumping]["cs_on"] == 0

    # Forced modes override both, and fills take their cost from the forced state
    for mode in (MODE_FORCE_OFF, MODE_FORCE_ON):
        assert not await bench.regs.write("policy_mode", mode)
        for part in (steady, jumping):
            status = await bench.status(part)
            assert status["cs_on"] == int(mode == MODE_FORCE_ON), f"partition {part} CS {status['cs_on']} in mode {mode}"
        await bench.misses(bench.user_of(steady), PERIOD // 2)
        await bench.misses(bench.user_of(jumping), PERIOD // 2)

    # Learning went on, so automatic mode returns to the states as they stand
    assert not await bench.regs.write("policy_mode", MODE_AUTO)
    for part in (steady, jumping):
        await bench.status(part)
    await env.end()


async def waiting_fill_case(env, bench, part, kind, offset, stall, line=None):
    """A read miss with an issued delta of 50 whose fill meets a limits, mode or scope write.

    Returns the offset of the write's effect cycle from the fill commit, or None when it was not placed.
    """
    user = bench.user_of(part)
    txn = bench.miss(user, ident=3) if line is None else bench.stim.full_line_read(line, ident=3, user=user)
    if kind == "limits":
        addr, data = REG_THRESH_LIMITS, 100 | 1024 << 16
    elif kind == "mode":
        addr, data = REG_POLICY_MODE, MODE_FORCE_OFF
    else:
        addr, data = REG_THRESH_SCOPE, PARTITION_SCOPE
    port = env.ports[0]
    if stall:
        port.rready_fn = lambda cycle: False

    # Let the count move by 50 between the AR and the last memory beat
    base = env.cores.counts[user]
    resident = list(bench.recent)

    async def bump():
        while txn.accept_cycle is None:
            await env.cycles(1)
        env.cores.jump(user, env.cycle + 8, base + 50)
        if not stall:
            return

        # Reads behind the stalled R channel fill the response path before the memory data arrives
        for index in range(48):
            env.send(0, bench.stim.full_line_read(resident[index % len(resident)], ident=8 + index % 8,
                                                  user=bench.user_of(0)))
        await env.cycles(env.mems[SLICE].read_latency + 60)
        port.rready_fn = None

    task = cocotb.start_soon(bump())
    bench.last_line = txn.addr // 64
    achieved = await bench.aim.land(txn, offset, addr, data, port=0)
    await task
    await env.drain()
    return achieved


@cocotb.test()
async def config_write_while_fill_waits(dut):
    env, bench = await setup(dut, scope=SLICE_SCOPE)
    part = bench.parts - 1
    missed = []

    # A low threshold makes a delta of 50 low cost until the write raises the lower limit or restarts
    await bench.aim.calibrate(lambda: bench.miss(bench.user_of(part)))
    for kind in ("limits", "mode", "scope"):
        for offset, stall in ((-3, False), (-2, False), (-1, False), (0, False), (1, False), (-2, True)):
            for attempt in range(AIM_ATTEMPTS):
                assert not await bench.regs.write("thresh_init", 60)
                assert not await bench.regs.set_limits(16, 1024)
                assert not await bench.regs.write("policy_mode", MODE_AUTO)
                await bench.set_scope(SLICE_SCOPE)
                # Two periods of high-cost misses take controller 0 below the delta, the restart value stays 60
                await bench.misses(bench.user_of(0), 2 * PERIOD)
                before = await bench.high_fills(part)
                achieved = await waiting_fill_case(env, bench, part, kind, offset, stall)
                after = await bench.high_fills(part)
                env.log.info("%s write at offset %s (wanted %d%s): %d high-cost fills of partition %d", kind,
                             achieved, offset, ", R channel stalled" if stall else "", after - before, part)
                # Behind a stalled R channel the fill may wait, so any effect before its commit will do
                if achieved == offset or (stall and achieved is not None and achieved <= 0):
                    break
            else:
                missed.append((kind, offset, stall))

            # New lines of the same set then make the cost that the fill wrote decide victims
            set_index = bench.last_line % env.build.sets
            for tag in range(env.build.ways + 2):
                line = env.addr_for(SLICE, set_index, 0x700 + bench.set_tags) // 64
                bench.set_tags += 1
                env.send(tag % 4, bench.stim.full_line_read(line, ident=tag % 8, user=bench.user_of(0)))
            await env.drain()
    await env.end()
    assert not missed, f"writes not placed: {missed}"


def final_miss(txn):
    records = [record for record in txn.commits if record["outcome_name"] == "miss"]
    if not records:
        raise TestbenchError(f"{txn.describe()} did not miss")
    return records[0]


async def partition_counters(bench, part):
    """HIT_LO, MISS_LO and HCF_LO of a partition after a quiet spell, each compared with the model's count."""
    env = bench.env
    await env.drain()
    await env.cycles(16)
    expected = env.scoreboard.expected_counters()
    seen = {}
    for name, offset in (("hits", HIT_OFFSET), ("misses", MISS_OFFSET), ("high_fills", HCF_OFFSET)):
        value = await env.reg_read(REG_PART_CNT_BASE + PART_CNT_STRIDE * part + offset)
        want = expected[name][part] & 0xFFFFFFFF
        if value != want:
            raise TestbenchError(f"{name} counter of partition {part} reads {value}, the model counts {want}")
        seen[name] = value
    return seen


def twin_line(bench, line):
    """A line of slice 0 in another set whose history index equals that of ``line``."""
    env = bench.env
    bits = bench.model.slices[SLICE].cost.hist_bits
    set_mask = env.build.sets - 1
    for step in range(1, 1 << 12):
        # The index folds the line in pieces of its own width, so one change in two pieces keeps it
        other = line ^ step ^ step << bits
        if other & set_mask == line & set_mask or bench.env.lines_in_slice(SLICE, 1, start=other)[0] != other:
            continue
        if hist_index(other, bits) == hist_index(line, bits):
            return other
    raise TestbenchError(f"no line of slice {SLICE} shares the history index of line {line:#x}")


def fresh_set(bench, used):
    """A set of slice 0 that holds no valid line and no earlier case used."""
    ways = bench.model.slices[SLICE].sets
    for set_index in range(1, bench.env.build.sets):
        if set_index not in used and not any(way.valid for way in ways.get(set_index, ())):
            used.add(set_index)
            return set_index
    raise TestbenchError(f"no unused empty set left in slice {SLICE}")


async def mode_case(env, bench, part, offset, used):
    """A fill that must take cost 1 from a forced-off write, in a set where cost 3 would change the victim.

    The other ways of the set hold cost 2 (one way) and 3 (the rest), and the fill's history counter is 3
    after its own high-cost update. With cost 1 the next miss of the set evicts the fill. A fill costed
    with the mode of its pick (automatic, CS on) takes the counter, and that miss evicts the way of cost 2.
    Returns the offset achieved, and the fill's way when it was placed.
    """
    build = env.build
    slice_model = bench.model.slices[SLICE]
    assert not await bench.regs.write("thresh_init", 60)
    assert not await bench.regs.set_limits(16, 1024)
    assert not await bench.regs.write("policy_mode", MODE_FORCE_OFF)
    await bench.set_scope(SLICE_SCOPE)
    set_index = fresh_set(bench, used)

    def new_line():
        bench.set_tags += 1
        return env.addr_for(SLICE, set_index, 0xA00 + bench.set_tags) // 64

    # Fill every way but one at cost 1, then hit them up to 2 and 3
    others = [new_line() for _ in range(build.ways - 1)]
    for group in (others, others, others[1:]):
        txns = [env.send(index % 4, bench.stim.full_line_read(line, ident=index % 8, user=bench.user_of(0)))
                for index, line in enumerate(group)]
        await bench.settle(txns)
        await env.drain()
    costs = {way.line: way.cost for way in slice_model.sets.get(set_index, ()) if way.valid}
    planned = {line: 2 if line == others[0] else 3 for line in others}
    if costs != planned:
        raise TestbenchError(f"set {set_index} holds costs {costs}, planned {planned}")

    # Train the fill's history counter to 2 through a line of the same index
    assert not await bench.regs.write("policy_mode", MODE_AUTO)
    await bench.set_scope(SLICE_SCOPE)
    target = new_line()
    twin = twin_line(bench, target)
    await bench.settle([env.send(1, bench.stim.full_line_read(twin, ident=2, user=bench.user_of(part)))])
    await env.drain()
    if slice_model.cost.counter(target) < 2:
        raise TestbenchError(f"history counter of line {target:#x} is {slice_model.cost.counter(target)} after "
                             f"its twin {twin:#x}, expected 2 or more")

    achieved = await waiting_fill_case(env, bench, part, "mode", offset, False, line=target)
    if achieved != offset:
        return achieved, None
    way = next(number for number, entry in enumerate(slice_model.sets[set_index]) if entry.line == target)
    cost = slice_model.sets[set_index][way].cost
    env.log.info("fill of line %#x in way %d of set %d: cost %d in the model, history counter %d", target, way,
                 set_index, cost, slice_model.cost.counter(target))
    if cost != 1 or slice_model.cost.counter(target) != 3:
        raise TestbenchError(f"the model gives the fill cost {cost} and counter {slice_model.cost.counter(target)}, "
                             f"planned 1 and 3")

    # Miss into the set, which evicts the fill, then read the fill's line again
    txn = env.send(0, bench.stim.full_line_read(new_line(), ident=4, user=bench.user_of(0)))
    await bench.settle([txn])
    victim = final_miss(txn)["way"]
    if victim != way:
        raise TestbenchError(f"the next miss of set {set_index} took way {victim}, expected the fill's way {way}")
    txn = env.send(0, bench.stim.full_line_read(target, ident=5, user=bench.user_of(part)))
    await bench.settle([txn])
    final_miss(txn)
    return achieved, way


async def scope_case(env, bench, part, offset):
    """A fill that must count toward its partition's controller from a scope write, read back a period later.

    The write restarts every controller, so the fill is the first counted miss of a new period. Then
    ``PERIOD - 1`` misses of the fill's partition end the period of its controller, which steps down by 8,
    and ``PERIOD - 1`` misses of partition 0 leave controller 0 one short of its end. A fill that counts
    toward controller 0, as the scope of its pick says, swaps the two readbacks.
    """
    units = bench.controllers()
    assert not await bench.regs.write("thresh_init", 60)
    assert not await bench.regs.set_limits(16, 1024)
    assert not await bench.regs.write("policy_mode", MODE_AUTO)
    await bench.set_scope(SLICE_SCOPE)
    ends = [unit.period_ends for unit in units]
    achieved = await waiting_fill_case(env, bench, part, "scope", offset, False)
    if achieved != offset:
        return achieved, None
    await bench.misses(bench.user_of(part), PERIOD - 1)
    if part != 0:
        await bench.misses(bench.user_of(0), PERIOD - 1)
    status = {number: await bench.status(number) for number in sorted({part, 0})}
    stepped = [number for number, unit in enumerate(units) if unit.period_ends != ends[number]]
    if stepped != [part]:
        raise TestbenchError(f"controllers {stepped} ended a period in the model, planned only {part}")
    return achieved, status


@cocotb.test()
async def controller_state_after_the_waiting_fill(dut):
    env, bench = await setup(dut, scope=SLICE_SCOPE)
    part = bench.parts - 1
    used = set()
    missed = []
    if part == 0:
        env.log.info("one partition: the scope cases count every fill toward controller 0, so they cannot tell "
                     "the scopes apart")

    # Aim a forced-off write at the waiting fill, then miss into its set and read its line
    await bench.aim.calibrate(lambda: bench.miss(bench.user_of(part)))
    for offset in WAITING_OFFSETS:
        for attempt in range(AIM_ATTEMPTS):
            achieved, way = await mode_case(env, bench, part, offset, used)
            if achieved == offset:
                counters = [await partition_counters(bench, number) for number in sorted({part, 0})]
                env.log.info("mode write at offset %d: fill in way %d evicted by the next miss, counters %s",
                             offset, way, counters)
                break
        else:
            missed.append(("mode", offset))

    # Aim a scope write at the waiting fill, then read both controllers a period later
    for offset in WAITING_OFFSETS:
        for attempt in range(AIM_ATTEMPTS):
            achieved, status = await scope_case(env, bench, part, offset)
            if achieved == offset:
                counters = await partition_counters(bench, part)
                env.log.info("scope write at offset %d: SLICE_STATUS %s, counters of partition %d %s", offset,
                             status, part, counters)
                break
        else:
            missed.append(("scope", offset))
    assert not await bench.regs.write("policy_mode", MODE_AUTO)
    await env.end()
    assert not missed, f"writes not placed: {missed}"


async def around_write(env, bench, addr, value):
    """A write followed at once by two SLICE_STATUS reads, set up in a + 1 and a + 3."""

    def expect(request):
        request["expected"] = env.scoreboard.reg_read_value(request["cycle"], REG_SLICE_STATUS_BASE)

    requests = [env.apb.submit(True, addr, value),
                env.apb.submit(False, REG_SLICE_STATUS_BASE),
                env.apb.submit(False, REG_SLICE_STATUS_BASE)]
    requests[0]["on_done"] = env._write_done
    for request in requests[1:]:
        request["on_done"] = expect
    for request in requests:
        await bench.aim._wait("APB transfer", request["event"].is_set)
    if requests[0].get("mismatch"):
        raise TestbenchError(requests[0]["mismatch"])
    write_cycle = requests[0]["cycle"]
    for request in requests[1:]:
        env.log.info("write %#x = %d, SLICE_STATUS set up in a + %d: %#x (model %#x)", addr, value,
                     request["cycle"] - 1 - write_cycle, request["rdata"], request["expected"])
        assert request["rdata"] == request["expected"], "SLICE_STATUS differs from the model around the write"
    assert requests[1]["cycle"] - 1 == write_cycle + 1 and requests[2]["cycle"] - 1 == write_cycle + 3
    return [request["rdata"] for request in requests[1:]]


@cocotb.test()
async def thresh_select_readback_and_refusal(dut):
    env, bench = await setup(dut)
    parts = bench.parts
    low, high = other_parts(bench)
    await bench.misses(bench.user_of(low), PERIOD)
    env.cores.configure(bench.user_of(high), rate=FAST_RATE)
    await bench.misses(bench.user_of(high), PERIOD)

    # Every partition reads back, and a value at or above NUM_PARTS is refused
    for part in range(parts):
        await bench.status(part)
        assert await env.reg_read(REG_THRESH_SELECT) == part
    for value in sorted({parts, 15, parts + 3}):
        if not parts <= value < 16:
            continue
        refused = await env.reg_write(REG_THRESH_SELECT, value)
        assert refused, f"THRESH_SELECT {value} accepted with {parts} partitions"
        bench.marks.hit(MARK_SELECT_REFUSED)
        assert await env.reg_read(REG_THRESH_SELECT) == bench.select
    if parts == 16:
        env.log.info("16 partitions: every 4-bit THRESH_SELECT value is accepted, so none is refused")

    # The transfer right after a select write shows the old choice, a read set up in a + 3 the new one
    for part in (high, low):
        await around_write(env, bench, REG_THRESH_SELECT, part)
        bench.select = part
    await around_write(env, bench, REG_THRESH_SCOPE, PARTITION_SCOPE)
    await env.end()


async def scope_run(env, bench, scope, seed):
    """Fixed traffic after a scope write; returns the commit records and the model's way costs."""
    rng = random.Random(seed)
    records = []
    hook = lambda record: records.append((record["slice"], record["kind_name"], record["outcome_name"],
                                          record["way"], record["evict"], record["line"]))
    env.commit_hooks.append(hook)
    await bench.set_scope(scope)
    lines = [env.lines_in_slice(s, 24, start=0x5000000 + s * 0x1000)
             for s in range(env.slices)]
    statuses = []
    for round_index in range(6):
        for index in range(3 * PERIOD):
            s = rng.randrange(env.slices)
            line = rng.choice(lines[s])
            user = rng.randrange(32)
            txn = bench.stim.full_line_read(line, ident=index % 8, user=user) if rng.random() < 0.8 else \
                bench.stim.burst(line, True, (0, 0, 3, 1), ident=index % 8, user=user)
            env.send(index % 4, txn)
            if index % 4 == 3:
                await env.drain()
        await env.drain()
        statuses.append(await env.reg_read(REG_SLICE_STATUS_BASE))
    await env.drain_memory()
    env.commit_hooks.remove(hook)
    costs = sorted((slice_model.index, set_index, number, way.line, way.cost)
                   for slice_model in bench.model.slices for set_index, ways in slice_model.sets.items()
                   for number, way in enumerate(ways) if way.valid)
    return records, costs, statuses


@cocotb.test()
async def same_traffic_in_both_scopes_with_one_partition(dut):
    env, bench = await setup(dut, scope=SLICE_SCOPE)
    rates = {core: [0.0, 1.0, 2.0, 40.0][core % 4] for core in range(32)}
    for core, rate in rates.items():
        env.cores.configure(core, rate=rate)
    if bench.parts > 1:
        env.log.info("%d partitions: every requester is mapped to partition 0, which makes the scopes equal",
                     bench.parts)
        await bench.map_users(lambda user: 0)

    # The same requests after a reset, in slice scope and then in partition scope
    runs = []
    for scope in (SLICE_SCOPE, PARTITION_SCOPE):
        if runs:
            await env.reset()
            # Start memory again from its pattern, as the first run did, since the reset lost the dirty lines
            for mem in env.mems:
                mem.lines.clear()
            env.shadow.bytes.clear()
            env.shadow.reset_inflight()
            bench.select = 0
            assert not await bench.regs.write("period", PERIOD_LOG2)
            assert not await bench.regs.set_band(1, 4)
            if bench.parts > 1:
                await bench.map_users(lambda user: 0)
        runs.append(await scope_run(env, bench, scope, env.seed * 11 + 5))
        env.log.info("scope %d: %d commit records, %d resident lines, statuses %s", scope, len(runs[-1][0]),
                     len(runs[-1][1]), [hex(value) for value in runs[-1][2]])
    await env.end()
    for name, first, second in zip(("commit records", "way costs", "SLICE_STATUS reads"), runs[0], runs[1]):
        if first != second:
            diff = next(index for index, (a, b) in enumerate(zip(first, second)) if a != b) \
                if any(a != b for a, b in zip(first, second)) else min(len(first), len(second))
            raise AssertionError(f"{name} differ between the scopes from entry {diff}: "
                                 f"{first[diff:diff + 2]} against {second[diff:diff + 2]}")


@cocotb.test()
async def random_traffic_over_every_partition(dut):
    env, bench = await setup(dut, watchdog=6000)
    rng = random.Random(env.seed * 13 + 17)
    parts = bench.parts
    for core in range(32):
        env.cores.configure(core, rate=rng.choice([0.0, 0.25, 1.0, 3.0, FAST_RATE]))
    pool = [env.lines_in_slice(s, 64, start=0x6000000 + s * 0x4000) for s in range(env.slices)]
    for port in env.ports:
        port.rready_fn = lambda cycle, rng=port.rng: rng.random() < 0.85

    async def config_write():
        choice = rng.randrange(9)
        if choice == 0:
            await bench.set_scope(PARTITION_SCOPE if rng.random() < 0.8 else SLICE_SCOPE)
        elif choice == 1:
            await bench.regs.write("thresh_init", rng.randrange(16, 400))
        elif choice == 2:
            lower = rng.randrange(16, 200)
            await bench.regs.set_limits(lower, rng.randrange(lower, 1025))
        elif choice == 3:
            await bench.regs.write("policy_mode", rng.choice([MODE_AUTO, MODE_AUTO, MODE_FORCE_ON, MODE_FORCE_OFF]))
        elif choice == 4:
            await bench.regs.write("period", rng.choice([4, 4, 5]))
        elif choice == 5:
            low = rng.randrange(0, 8)
            await bench.regs.set_band(low, low + rng.randrange(0, 8))
        elif choice == 6:
            await bench.map_users(lambda user: rng.randrange(parts))
        elif choice == 7:
            await env.reg_write(REG_THRESH_SELECT, rng.randrange(16))
            bench.select = await env.reg_read(REG_THRESH_SELECT)
        else:
            await bench.status(rng.randrange(parts), rng.randrange(env.slices))

    # Random reads and writes from every requester, with register writes between the bursts
    rounds = scaled(12)
    for round_index in range(rounds):
        for index in range(scaled(40)):
            s = rng.randrange(env.slices)
            line = rng.choice(pool[s])
            user = rng.randrange(64)
            write = rng.random() < 0.25
            env.send(rng.randrange(4), bench.stim.burst(line, write, ident=rng.randrange(16), user=user))
            if rng.random() < 0.1:
                await config_write()
            if rng.random() < 0.3:
                await env.cycles(rng.randrange(1, 6))
        await env.drain()
        for s in range(env.slices):
            await bench.status(rng.randrange(parts), s)
        env.log.info("round %d of %d: %d reads and %d writes done", round_index + 1, rounds,
                     env.counts["reads_done"], env.counts["writes_done"])
    for port in env.ports:
        port.rready_fn = None
    await env.end()
