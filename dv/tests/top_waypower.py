"""Way power-down at the top level."""

import random
from collections import Counter, defaultdict

import cocotb

from llc_agents import TestbenchError, make_write, ready_pattern
from llc_defs import BURST_INCR, LINE_BYTES, REGS, resolve_bits
from llc_env import LlcEnv, WatchdogError
from llc_errors import word_write
from llc_stimulus import Stimulus, scaled
from top_maint import (
    ALL,
    CLEAN,
    CLEAN_INVALIDATE,
    IRQ_MAINT,
    RANGE,
    Maint,
    check_model_memory,
    command,
    final_outcome,
    memory_bytes,
    shadow_bytes,
)

WAY_ENABLE = REGS["way_enable"]
WAY_STATUS = REGS["way_status"]
WAY_STATE = REGS["way_state"]
WAY_POWER = REGS["way_power"]
WAY_WAKE = REGS["way_wake"]
WAY_MASK = REGS["way_mask_base"]
MAINT_CMD = REGS["maint_cmd"]
IRQ_STATUS = REGS["irq_status"]
INIT_STATUS = REGS["init_status"]
BUSY = 0x1
DONE = 0x2
IRQ_WAYS = 0x20
WAKE_RESET = 64
STATE_OFF, STATE_WAKING, STATE_DRAINING, STATE_ON = range(4)
STATE_NAMES = {STATE_OFF: "off", STATE_WAKING: "waking", STATE_DRAINING: "draining", STATE_ON: "on"}
STATE_LETTERS = {STATE_OFF: "-", STATE_WAKING: "w", STATE_DRAINING: "d", STATE_ON: "o"}


def merged(old, data, strb):
    value = old
    for lane in range(4):
        if strb >> lane & 1:
            value = (value & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
    return value & 0xFFFFFFFF


def way_list(mask):
    return [way for way in range(16) if mask >> way & 1]


def decode_states(value, ways):
    return [value >> (2 * way) & 3 for way in range(ways)]


class Ways:
    """Register access that the scoreboard sees in its cycle, and the testbench's own view of the way states.

    Victims are checked here apart from the model: a miss that commits from cycle t + 2 of a write never
    takes a way that the write cleared, and a joining way takes no miss before P + 2 + WAKE, with P read
    off the power-good pins.
    """

    def __init__(self, env):
        if env.scoreboard is None:
            raise TestbenchError("the way power tests need the scoreboard (BW_TB_SCOREBOARD=1)")
        self.env = env
        self.dut = env.dut
        self.board = env.scoreboard
        self.ways = env.build.ways
        self.all = (1 << self.ways) - 1
        self.acks = {}
        self.reqs = {}
        self.req_watchers = []
        self.allocations = defaultdict(list)
        self.hits = defaultdict(list)
        self.forget()
        env.cycle_hooks.append(self._sample)
        env.commit_hooks.append(self._commit)

    def forget(self):
        """Reset values, as after a reset of the block."""
        self.enable = self.all
        self.on = self.all
        self.masks = {part: self.all for part in range(self.env.build.parts)}
        self.wake_writes = [(-(1 << 40), WAKE_RESET)]
        self.barred = defaultdict(list)
        self.joining = {}
        self.transitions = []
        self.busy = False
        self.acks.clear()
        self.reqs.clear()

    # Pins and commits

    def _sample(self, cycle):
        # An input read at the edge that starts this cycle is the value that edge samples
        self.acks[cycle] = resolve_bits(str(self.dut.way_power_ack.value))[0]
        self.reqs[cycle] = resolve_bits(str(self.dut.way_power_req.value))[0]
        self.acks.pop(cycle - 50000, None)
        self.reqs.pop(cycle - 50000, None)
        # Outputs read at an edge hold the values of the cycle that the edge ends
        previous = self.reqs.get(cycle - 1)
        if previous is not None and previous != self.reqs[cycle]:
            for watcher in list(self.req_watchers):
                watcher(cycle - 1, previous, self.reqs[cycle])
        for way, start in list(self.joining.items()):
            self._resolve(way, start)

    def synchronized_power_good(self, way, cycle):
        """Power-good of a way as the logic sees it in a cycle, or None before the testbench saw it."""
        ack = self.acks.get(cycle - 1)
        return None if ack is None else ack >> way & 1

    def wake_at(self, cycle):
        """Smallest WAY_WAKE that the controller may use in a cycle.

        The register holds a written value from the cycle after the access phase and the slices see a
        write one cycle later, so both values count in that first cycle.
        """
        settled = [value for first, value in self.wake_writes if first < cycle]
        fresh = [value for first, value in self.wake_writes if first == cycle]
        return min(settled[-1:] + fresh)

    def _resolve(self, way, start):
        # Wait until P has passed, so that a WAY_WAKE write whose access phase ended in P - 1 is known
        for cycle in range(start + 1, self.env.cycle):
            if self.synchronized_power_good(way, cycle):
                eligible = cycle + 2 + self.wake_at(cycle)
                self.env.log.info("way %d: power-good seen in cycle %d, eligible for commits from cycle %d",
                                  way, cycle, eligible)
                for interval in self.barred[way]:
                    if interval[1] is None:
                        interval[1] = eligible
                del self.joining[way]
                return

    def _commit(self, record):
        if record["kind_name"] not in ("read", "write"):
            return
        way = record["way"]
        cycle = record["cycle"]
        if record["outcome_name"] in ("hit", "self_fill"):
            self.hits[way].append(record)
            return
        if record["outcome_name"] != "miss":
            return
        self.allocations[way].append(record)
        for first, last in self.barred[way]:
            if first <= cycle and (last is None or cycle < last):
                raise TestbenchError(f"slice {record['slice']}: miss of line {record['line']:#x} in cycle {cycle} "
                                     f"took way {way}, which may take no miss from cycle {first} to "
                                     f"{'its wake' if last is None else last - 1}")

    # Register access

    def access(self, write, addr, data=0, strb=0xF, expect=None):
        """Submit an APB transfer, checked against the scoreboard and the expected refusal as it completes."""
        request = self.env.apb.submit(write, addr, data, strb)

        def check(request):
            cycle = request["cycle"]
            refused = bool(request["pslverr"])
            if not write:
                predicted, bits = self.board.reg_read_bits(cycle, addr)
                if (predicted ^ request["rdata"]) & bits:
                    raise TestbenchError(f"APB read {addr:#06x} in cycle {cycle}: {request['rdata']:#x}, "
                                         f"expected {predicted:#x} in the bits {bits:#x}")
                return
            predicted = self.board.reg_write(cycle, addr, data, strb, pslverr=refused)
            if predicted is not None and bool(predicted) != refused:
                raise TestbenchError(f"APB write {addr:#06x} = {data:#x} in cycle {cycle}: PSLVERR {int(refused)}, "
                                     f"the model expects {int(bool(predicted))}")
            if expect is not None and expect != refused:
                raise TestbenchError(f"APB write {addr:#06x} = {data:#x} in cycle {cycle}: PSLVERR {int(refused)}, "
                                     f"expected {int(expect)}")
            if refused:
                return
            if addr == WAY_ENABLE:
                self._started(cycle, merged(self.enable, data, strb) & self.all)
            elif addr == WAY_WAKE:
                self.wake_writes.append((cycle + 1, merged(self.wake_writes[-1][1], data, strb) & 0xFFFF))
            elif WAY_MASK <= addr < WAY_MASK + 64:
                part = (addr - WAY_MASK) // 4
                self.masks[part] = merged(self.masks[part], data, strb) & self.all

        request["on_done"] = check
        return request

    def _started(self, cycle, value):
        leaving = self.enable & ~value
        joining = value & ~self.enable
        self.on = self.enable
        self.enable = value
        self.busy = True
        self.transitions.append({"cycle": cycle, "value": value, "leaving": leaving, "joining": joining})
        self.env.log.info("WAY_ENABLE %#x accepted in cycle %d: leaving ways %s, joining ways %s", value, cycle,
                          way_list(leaving), way_list(joining))
        for way in way_list(leaving):
            self.barred[way].append([cycle + 2, None])
        for way in way_list(joining):
            self.joining[way] = cycle
            self._resolve(way, cycle)

    async def transfer(self, write, addr, data=0, strb=0xF, expect=None):
        request = self.access(write, addr, data, strb, expect)
        await self.env._apb_wait(request)
        return request

    async def write(self, addr, data, strb=0xF, expect=None):
        return (await self.transfer(True, addr, data, strb, expect))["pslverr"]

    async def read(self, addr):
        request = await self.transfer(False, addr)
        if request["pslverr"]:
            raise TestbenchError(f"APB read {addr:#06x} answered PSLVERR")
        return request["rdata"]

    async def states(self):
        return decode_states(await self.read(WAY_STATE), self.ways)

    async def set_enable(self, value, expect=False, strb=0xF):
        """Write WAY_ENABLE and return the access-phase cycle."""
        request = await self.transfer(True, WAY_ENABLE, value, strb, expect)
        return request["cycle"]

    async def set_mask(self, part, mask, expect=False):
        return await self.write(WAY_MASK + 4 * part, mask, expect=expect)

    async def set_wake(self, value):
        assert not await self.write(WAY_WAKE, value, expect=False)

    async def wait_done(self, limit, poll=12):
        """Poll WAY_STATUS until BUSY is clear, then check the states, the pins' view and the interrupt bit."""
        env = self.env
        begin = env.cycle
        last_states = None
        while True:
            status = await self.read(WAY_STATUS)
            if not status & BUSY:
                break
            states = await self.states()
            if states != last_states:
                env.log.info("cycle %d: way states %s", env.cycle, "".join(STATE_LETTERS[state] for state in states))
                last_states = states
            if env.cycle - begin > limit:
                raise WatchdogError(f"way power transition not done {limit} cycles after cycle {begin}, "
                                    f"states {states}")
            await env.cycles(poll)
        if not status & DONE:
            raise TestbenchError(f"WAY_STATUS {status:#x} after BUSY fell, expected DONE")
        await self.check_settled()
        irq_status = await self.read(IRQ_STATUS)
        if not irq_status & IRQ_WAYS:
            raise TestbenchError(f"IRQ_STATUS {irq_status:#x} after a transition lacks bit 5")
        assert not await self.write(IRQ_STATUS, IRQ_WAYS, expect=False)
        self.on = self.enable
        self.busy = False
        env.log.info("transition to %#x done, seen in cycle %d", self.enable, env.cycle)

    async def check_settled(self):
        """Every way is on or off as WAY_ENABLE says, and the pins agree."""
        states = await self.states()
        expected = [STATE_ON if self.enable >> way & 1 else STATE_OFF for way in range(self.ways)]
        if states != expected:
            raise TestbenchError(f"way states {states} with WAY_ENABLE {self.enable:#x}, expected {expected}")
        power = await self.read(WAY_POWER)
        if power & 0xFFFF != self.enable or power >> 16 != self.enable:
            raise TestbenchError(f"WAY_POWER {power:#x} with WAY_ENABLE {self.enable:#x}")
        enable = await self.read(WAY_ENABLE)
        if enable != self.enable:
            raise TestbenchError(f"WAY_ENABLE reads {enable:#x}, expected {self.enable:#x}")

    async def change(self, value, limit=20000):
        """A transition from idle to the value, waited for."""
        cycle = await self.set_enable(value, expect=False)
        await self.wait_done(limit)
        return cycle

    def watch_req_fall(self, callback):
        """Call callback(cycle, ways) with the first cycle in which way_power_req bits are low after a fall."""
        def watcher(cycle, before, after):
            fallen = before & ~after
            if fallen:
                callback(cycle, fallen)
        self.req_watchers.append(watcher)
        return watcher


class Supply:
    """The testbench's supply switches, with holds that end by themselves."""

    def __init__(self, env):
        self.env = env
        self.power = env.power
        self.releases = {}
        env.cycle_hooks.append(self._release_due)

    def delays(self, rise, fall):
        self.power.configure(rise=rise, fall=fall)

    def hold(self, way, value, cycles=None):
        """Hold power-good of a way at a value, for a number of cycles or until released."""
        self.power.hold(way, value)
        if cycles is None:
            self.releases.pop(way, None)
        else:
            self.releases[way] = self.env.cycle + cycles

    def release(self, way):
        self.releases.pop(way, None)
        self.power.release(way)

    def _release_due(self, cycle):
        for way, due in list(self.releases.items()):
            if cycle >= due:
                self.release(way)


async def setup(dut, offset, watchdog=6000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    ways = Ways(env)

    # Enable the way power interrupt alone
    # The scoreboard compares irq in every cycle only while bit 5 is the sole enable, which then fixes the
    # completion cycle Q + 1 of every transition. A test that enables another cause gives up that check.
    assert not await ways.write(REGS["irq_enable"], IRQ_WAYS, expect=False)
    rng = random.Random(env.seed + offset)
    return env, ways, Supply(env), Stimulus(env, random.Random(env.seed + offset + 1)), rng


def busy_memory(env):
    """Random memory latency and stalls, random R and B ready on the slave ports."""
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.8
        mem.aw_ready_prob = 0.6
        mem.w_ready_prob = 0.7
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.8)
        port.bready_fn = ready_pattern(port.rng, 0.8)
        port.ar_gap = 0.2
        port.aw_gap = 0.2


def traffic_pool(env, sets, tag_base, extra=3):
    build = env.build
    return [env.addr_for(s, set_index % build.sets, tag_base + tag) // LINE_BYTES for s in range(env.slices)
            for set_index in sets for tag in range(build.ways + extra)]


def random_request(stim, rng, pool, users):
    line = rng.choice(pool)
    choice = rng.random()
    user = rng.choice(users)
    ident = rng.randrange(8)
    if choice < 0.4:
        return stim.burst(line, False, ident=ident, user=user)
    if choice < 0.55:
        return stim.full_line_write(line, ident=ident, user=user)
    if choice < 0.75:
        return partial_write(stim, rng, line, ident=ident, user=user)
    return stim.burst(line, True, ident=ident, user=user, density=rng.choice([1.0, 0.5]))


def partial_write(stim, rng, line, ident=0, user=0):
    """A few bytes inside one 64-bit word, so that a hit starts a self-fill."""
    addr = line * LINE_BYTES + 8 * rng.randrange(8) + rng.randrange(5)
    values = {addr + index: rng.randrange(256) for index in range(3)}
    return make_write(addr & ~31, values, 0, 5, BURST_INCR, id=ident, user=user)


class Stream:
    """Random requests sent from a background task until stopped."""

    def __init__(self, env, stim, rng, pool, users, gap=(2, 12), batch=(1, 4), make=None):
        self.env = env
        self.rng = rng
        self.pool = pool
        self.make = make or (lambda: random_request(stim, rng, pool, users))
        self.gap = gap
        self.batch = batch
        self.running = False
        self.sent = 0
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while self.running:
            for _ in range(self.rng.randint(*self.batch)):
                self.env.send(self.rng.randrange(4), self.make())
                self.sent += 1
            await self.env.cycles(self.rng.randint(*self.gap))

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task
        self.task = None


async def hold_walk(env, stim, latency, sets=6):
    """Leave a slow miss pending in each of the first sets of every slice.

    A set op waits while a way of its set is pending, and maintenance ops hold at most four replay slots,
    so a set walk that starts now stays in the first sets until these fills arrive.
    """
    for mem in env.mems:
        mem.read_latency = latency
    lines = [env.addr_for(s, set_index, 0x300 + set_index) // LINE_BYTES for s in range(env.slices)
             for set_index in range(sets)]
    reads = [env.send(index % 4, stim.full_line_read(line, ident=index % 8)) for index, line in enumerate(lines)]
    while any(not txn.commits for txn in reads):
        await env.cycles(1)

    # Restore the latency once every fetch has passed its AR handshake
    await env.cycles(30)
    for mem in env.mems:
        mem.read_latency = 40
    return reads


def outcome_record(txn):
    records = [record for record in txn.commits if record["outcome_name"] != "replay"]
    if len(records) != 1:
        raise TestbenchError(f"{txn.describe()} has {len(records)} commits other than replay")
    return records[0]


async def load_lines(env, stim, lines, write=True, user=0):
    """Allocate lines by full-line writes (dirty) or reads (clean) and return the way of each."""
    txns = {}
    for index, line in enumerate(lines):
        maker = stim.full_line_write if write else stim.full_line_read
        txns[line] = env.send(index % 4, maker(line, ident=index % 8, user=user))
    await env.drain()
    ways_of = {}
    for line, txn in txns.items():
        record = outcome_record(txn)
        if record["outcome_name"] != "miss":
            raise TestbenchError(f"load of line {line:#x} was a {record['outcome_name']}, expected a miss")
        ways_of[line] = record["way"]
    return ways_of


async def settle(env, limit=20000):
    """Wait for every response and every fill."""
    await env.drain()
    start = env.cycle
    while env.pending_fills:
        await env.cycles(1)
        if env.cycle - start > limit:
            raise WatchdogError(f"{len(env.pending_fills)} fills outstanding after {limit} cycles")


def check_drained(env, lines, what):
    """Every line left the cache through a write-back of the drain."""
    drained = set(env.scoreboard.drained_lines())
    missed = [line for line in lines if line not in drained]
    if missed:
        raise TestbenchError(f"{len(missed)} lines {what} were not written back by the drain, first {missed[0]:#x}")


def check_memory_holds(env, lines, what):
    """Memory holds the newest written data of every line."""
    for line in lines:
        if memory_bytes(env, line) != shadow_bytes(env, line):
            raise TestbenchError(f"{what}: memory of line {line:#x} misses its written data")


async def read_back(env, stim, lines, expected, user=0):
    """Read lines once more and check each outcome against the expected set of outcomes."""
    reads = {line: env.send(index % 4, stim.full_line_read(line, ident=8 + index % 8, user=user))
             for index, line in enumerate(lines)}
    await env.drain()
    for line, txn in reads.items():
        seen = final_outcome(txn)
        if seen not in expected:
            raise TestbenchError(f"read of line {line:#x} was a {seen}, expected {sorted(expected)}")


async def finish(env, ways):
    """Every way back on, the memory against the model, and the end-of-test checks."""
    await settle(env)
    if ways.enable != ways.all:
        await ways.change(ways.all)
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


def kind_possible(ways, kind):
    on = len(way_list(ways.enable))
    off = len(way_list(ways.all & ~ways.enable))
    return {"shrink": on >= 2, "grow": off >= 1, "both": on >= 2 and off >= 1}[kind]


def transition_value(ways, rng, kind):
    """A WAY_ENABLE value that shrinks, grows or does both, or any change when kind is None or cannot be had.

    A shrink keeps two ways on where it can, so that a later write can set and clear ways at once.
    """
    on = way_list(ways.enable)
    off = way_list(ways.all & ~ways.enable)
    possible = kind is not None and kind_possible(ways, kind)
    if possible and kind == "shrink":
        leaving = rng.sample(on, rng.randint(1, max(1, len(on) - 2)))
        joining = []
    elif possible and kind == "grow":
        leaving = []
        joining = rng.sample(off, rng.randint(1, len(off)))
    elif possible and kind == "both":
        leaving = rng.sample(on, rng.randint(1, len(on) - 1))
        joining = rng.sample(off, rng.randint(1, len(off)))
    else:
        leaving = rng.sample(on, rng.randrange(len(on)))
        joining = rng.sample(off, rng.randrange(len(off) + 1))
    leaving = sum(1 << way for way in leaving)
    joining = sum(1 << way for way in joining)
    return (ways.enable & ~leaving) | joining


async def random_transition(env, ways, stim, rng, pool, users, kinds, kind):
    """One WAY_ENABLE write with traffic before and after it, a write while busy at random, and the wait."""
    value = transition_value(ways, rng, kind)
    leaving = ways.enable & ~value
    joining = value & ~ways.enable
    refused = any(not mask & ways.enable & value for mask in ways.masks.values())
    seen = "none" if not leaving and not joining else "shrink" if not joining else "grow" if not leaving else "both"
    kinds[("refused " if refused else "accepted ") + seen] += 1
    await ways.set_enable(value, expect=refused)
    for _ in range(rng.randrange(40, 120)):
        env.send(rng.randrange(4), random_request(stim, rng, pool, users))
    if rng.random() < 0.3:
        await ways.write(WAY_ENABLE, ways.all, expect=None)
    if ways.busy:
        await ways.wait_done(8 * env.build.sets + 64 * env.build.ways + 6000)


@cocotb.test()
async def shrink_and_grow_under_random_traffic(dut):
    env, ways, supply, stim, rng = await setup(dut, 401, watchdog=8000)
    env.progress_every = 4000
    busy_memory(env)
    supply.delays(rise=(0, 120), fall=(0, 60))
    pool = traffic_pool(env, (2, 9, 22), 0x90)
    users = list(range(64))
    for index in range(8):
        value = 0
        for slot in range(8):
            value |= rng.randrange(env.build.parts) << (4 * slot)
        assert not await ways.write(REGS["part_map_base"] + 4 * index, value, expect=False)

    # Shrink, grow or do both under traffic
    # A random mask may leave a partition without a stable way, and the write is then refused.
    kinds = Counter()
    plan = ["shrink", "both", "grow"]
    rounds = max(scaled(4), len(plan))
    for round_index in range(rounds):
        for _ in range(rng.randrange(60, 160)):
            env.send(rng.randrange(4), random_request(stim, rng, pool, users))
        await env.cycles(rng.randrange(10, 80))
        if rng.random() < 0.4:
            await ways.set_wake(rng.choice([0, 1, 7, 30]))
        if rng.random() < 0.3:
            part = rng.randrange(env.build.parts)
            mask = rng.randrange(1, ways.all + 1)
            await ways.set_mask(part, mask, expect=not mask & ways.enable)
        await random_transition(env, ways, stim, rng, pool, users, kinds,
                                plan[round_index] if round_index < len(plan) else None)
        env.log.info("round %d: ways %#x, %d reads and %d writes done, transitions %s", round_index,
                     ways.enable, env.counts["reads_done"], env.counts["writes_done"], dict(kinds))
    for part in range(env.build.parts):
        assert not await ways.set_mask(part, ways.all)

    # Make up each kind that the random masks refused every time
    # A kind that the present ways cannot give waits for a shrink or a grow that makes room for it.
    for _ in range(2 * len(plan)):
        missing = [kind for kind in plan if not kinds["accepted " + kind]]
        if not missing:
            break
        kind = next((kind for kind in missing if kind_possible(ways, kind)), None)
        if kind is None:
            kind = "grow" if len(way_list(ways.enable)) < 2 else "shrink"
        env.log.info("kinds not yet accepted %s, one more %s with every mask full", missing, kind)
        await random_transition(env, ways, stim, rng, pool, users, kinds, kind)
    missing = [kind for kind in plan if not kinds["accepted " + kind]]
    if missing:
        raise TestbenchError(f"no accepted transition of the kinds {missing} under traffic: {dict(kinds)}")
    allocated = {way: len(records) for way, records in ways.allocations.items()}
    env.log.info("allocations by way %s", dict(sorted(allocated.items())))
    await finish(env, ways)


@cocotb.test()
async def drop_to_one_way_and_back(dut):
    env, ways, supply, stim, rng = await setup(dut, 403, watchdog=8000)
    busy_memory(env)
    supply.delays(rise=(5, 80), fall=(5, 40))
    pool = traffic_pool(env, (1, 6, 13), 0xA0, extra=4)
    stream = Stream(env, stim, rng, pool, list(range(64)))
    stream.start()
    await env.cycles(300)

    # Drop every way but the last
    keep = ways.ways - 1
    start = await ways.set_enable(1 << keep)
    await ways.wait_done(8 * env.build.sets + 64 * env.build.ways + 6000)
    await env.cycles(400)
    after = [record for way, records in ways.allocations.items() for record in records
             if record["cycle"] >= start + 2]
    stray = [record for record in after if record["way"] != keep]
    env.log.info("%d misses with one way left, %d of them outside way %d", len(after), len(stray), keep)
    if not after or stray:
        raise TestbenchError(f"with way {keep} alone, {len(after)} misses seen and {len(stray)} took another way")

    # Return every way
    back = await ways.set_enable(ways.all)
    await ways.wait_done(20000)
    await env.cycles(600)
    await stream.stop()
    returned = {way for way, records in ways.allocations.items() for record in records
                if record["cycle"] > back and way != keep}
    env.log.info("after the return, misses took ways %s, %d requests sent", sorted(returned), stream.sent)
    if not returned:
        raise TestbenchError("no returning way took a miss after every way was on again")
    await finish(env, ways)


@cocotb.test()
async def dirty_lines_written_back_before_power_down(dut):
    env, ways, supply, stim, rng = await setup(dut, 405, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 20), fall=(1, 20))

    # Fill two sets per slice, one dirty and one mixed
    ways_of = {}
    for s in range(env.slices):
        dirty_set = [env.addr_for(s, 3 % build.sets, 0x40 + tag) // LINE_BYTES for tag in range(build.ways)]
        ways_of.update(await load_lines(env, stim, dirty_set, write=True))
        mixed_set = [env.addr_for(s, (build.sets - 2) % build.sets, 0x80 + tag) // LINE_BYTES
                     for tag in range(build.ways)]
        ways_of.update(await load_lines(env, stim, mixed_set, write=False))
        for index, line in enumerate(mixed_set[::2]):
            env.send(index % 4, word_write(line, rng.randrange(8), rng.getrandbits(64), ident=index % 8))
        await settle(env)
    dirty = {line for line in ways_of if shadow_bytes(env, line) != bytes(memory_bytes(env, line))}
    leaving = sum(1 << way for way in range(build.ways // 2, build.ways))
    in_leaving = [line for line, way in ways_of.items() if leaving >> way & 1]
    staying = [line for line, way in ways_of.items() if not leaving >> way & 1]
    env.log.info("%d lines in the leaving ways, %d of them dirty", len(in_leaving), len(dirty & set(in_leaving)))

    # Clear the upper half while memory stalls writes
    checked = []

    def on_fall(cycle, fallen):
        lines = [line for line in in_leaving if fallen >> ways_of[line] & 1]
        check_memory_holds(env, [line for line in lines if line in dirty], f"way_power_req fell in cycle {cycle}")
        checked.extend(lines)
        env.log.info("cycle %d: request of ways %s fell, memory holds their %d dirty lines", cycle,
                     way_list(fallen), sum(1 for line in lines if line in dirty))

    ways.watch_req_fall(on_fall)
    stall_end = env.cycle + 400
    for mem in env.mems:
        mem.stall_writes_until = stall_end
    start = await ways.set_enable(ways.all & ~leaving)
    await env.cycles(200)
    states = await ways.states()
    power = await ways.read(WAY_POWER)
    env.log.info("cycle %d, memory stalled: states %s, WAY_POWER %#x", env.cycle, states, power)
    if [states[way] for way in way_list(leaving)] != [STATE_DRAINING] * len(way_list(leaving)):
        raise TestbenchError(f"leaving ways {way_list(leaving)} not all draining while memory holds their "
                             f"write-backs: states {states}")
    if power & leaving != leaving:
        raise TestbenchError(f"way_power_req of a leaving way fell while its write-backs waited: {power:#x}")
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    if env.cycle <= stall_end or sorted(checked) != sorted(in_leaving):
        raise TestbenchError(f"transition of cycle {start} done in cycle {env.cycle}, memory stalled to "
                             f"{stall_end}, {len(checked)} of {len(in_leaving)} lines seen at the request fall")
    leaving_dirty = [line for line in in_leaving if line in dirty]
    if not leaving_dirty:
        raise TestbenchError("no dirty line in the leaving ways, the case was missed")
    check_drained(env, leaving_dirty, "dirty in a leaving way")

    # Read back both halves
    await read_back(env, stim, staying, {"hit"})
    await read_back(env, stim, in_leaving, {"miss_mem", "miss_wbuf"})
    await finish(env, ways)


@cocotb.test()
async def draining_way_hits_before_its_set_is_walked(dut):
    env, ways, supply, stim, rng = await setup(dut, 407, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 10), fall=(1, 10))
    last_set = build.sets - 1
    leaving = sum(1 << way for way in range(build.ways // 2, build.ways))

    # Fill the last set of every slice
    ways_of = {}
    for s in range(env.slices):
        lines = [env.addr_for(s, last_set, 0x200 + tag) // LINE_BYTES for tag in range(build.ways)]
        ways_of.update(await load_lines(env, stim, lines, write=False))
    targets = [line for line, way in ways_of.items() if leaving >> way & 1]

    # Hold the walk in the first sets
    await hold_walk(env, stim, 500)
    marks = {"maint": []}
    env.commit_hooks.append(lambda record: marks["maint"].append(record) if record["kind_name"] == "maint" else None)
    start = await ways.set_enable(ways.all & ~leaving)

    # Read and write the draining lines
    requests = []
    for index, line in enumerate(targets):
        kind = ("read", "word", "partial")[index % 3]
        if kind == "read":
            txn = stim.full_line_read(line, ident=index % 8)
        elif kind == "word":
            txn = word_write(line, rng.randrange(8), rng.getrandbits(64), ident=index % 8)
        else:
            txn = partial_write(stim, rng, line, ident=index % 8)
        requests.append((kind, line, env.send(index % 4, txn)))
    await env.drain()

    # Check hits before the walk reached the set
    reached = Counter()
    for kind, line, txn in requests:
        record = outcome_record(txn)
        slice_index = record["slice"]
        walked = [op["cycle"] for op in marks["maint"] if op["slice"] == slice_index and op["src"] == 1
                  and op["outcome_name"] == "maint" and op["line"] & (build.sets - 1) == last_set]
        first_op = min(walked) if walked else None
        expected = "self_fill" if kind == "partial" else "hit"
        if record["outcome_name"] != expected or record["way"] != ways_of[line]:
            raise TestbenchError(f"{kind} of line {line:#x} in draining way {ways_of[line]} committed as a "
                                 f"{record['outcome_name']} in way {record['way']}, expected a {expected}")
        if record["cycle"] < start + 2:
            continue
        if first_op is None or record["cycle"] < first_op:
            reached[kind] += 1
    env.log.info("before the walk reached set %d: %s", last_set, dict(reached))
    for kind in ("read", "word", "partial"):
        if not reached[kind]:
            raise TestbenchError(f"no {kind} of a draining way committed before the drain reached its set")
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    written = [line for kind, line, _ in requests if kind != "read"]
    check_memory_holds(env, written, "after the drain")
    check_drained(env, written, "written on a draining way")
    await read_back(env, stim, targets, {"miss_mem", "miss_wbuf"})
    await finish(env, ways)


@cocotb.test()
async def fill_in_flight_to_draining_way(dut):
    env, ways, supply, stim, rng = await setup(dut, 409, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 10), fall=(1, 10))
    stable, leaving = 0, build.ways - 1

    # Fill the stable way of each set
    # The leaving way is then the only invalid way of the mask, so the next miss takes it.
    assert not await ways.set_mask(0, 1 << stable)
    read_lines, write_lines = [], []
    for s in range(env.slices):
        for set_index, group in ((5, read_lines), (11, write_lines)):
            first = env.addr_for(s, set_index % build.sets, 0x500) // LINE_BYTES
            await load_lines(env, stim, [first], write=False)
            group.append(env.addr_for(s, set_index % build.sets, 0x501) // LINE_BYTES)
    assert not await ways.set_mask(0, 1 << stable | 1 << leaving)

    # Miss into the leaving way, fetches held back
    for mem in env.mems:
        mem.read_latency = 600
    misses = [env.send(index % 4, stim.full_line_read(line, ident=index % 8)) for index, line in enumerate(read_lines)]
    misses += [env.send(index % 4, partial_write(stim, rng, line, ident=8 + index % 8))
               for index, line in enumerate(write_lines)]
    while any(not txn.commits for txn in misses):
        await env.cycles(1)
    for txn in misses:
        record = outcome_record(txn)
        if record["outcome_name"] != "miss" or record["way"] != leaving:
            raise TestbenchError(f"{txn.describe()} committed as a {record['outcome_name']} in way {record['way']}, "
                                 f"expected a miss into way {leaving}")

    # Clear the leaving way with every fill in flight
    fills = {}
    env.commit_hooks.append(lambda record: fills.__setitem__((record["slice"], record["line"]), record)
                            if record["kind_name"] == "fill" else None)
    start = await ways.set_enable(ways.all & ~(1 << leaving))
    if fills:
        raise TestbenchError(f"{len(fills)} fills committed before the transition started, the case was missed")
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    late = [record for record in fills.values() if record["way"] == leaving and record["cycle"] > start + 1]
    env.log.info("%d fills into way %d committed during the drain", len(late), leaving)
    if len(late) != len(misses):
        raise TestbenchError(f"{len(late)} of {len(misses)} fills reached the draining way during the drain")
    check_memory_holds(env, write_lines, "after the drain")

    # Read both lines back
    for mem in env.mems:
        mem.read_latency = 40
    await read_back(env, stim, read_lines + write_lines, {"miss_mem", "miss_wbuf"})
    assert not await ways.set_mask(0, ways.all)
    await finish(env, ways)


@cocotb.test()
async def set_and_clear_at_once_with_traffic_to_leaving_way(dut):
    env, ways, supply, stim, rng = await setup(dut, 411, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 10), fall=(1, 10))
    joining, leaving = build.ways - 1, 1
    await ways.change(ways.all & ~(1 << joining))

    # Place lines in the leaving way
    assert not await ways.set_mask(0, 1 << leaving)
    dirty, clean = [], []
    for s in range(env.slices):
        dirty.append(env.addr_for(s, 2, 0x600) // LINE_BYTES)
        clean.append(env.addr_for(s, 7 % build.sets, 0x601) // LINE_BYTES)
    placed = await load_lines(env, stim, dirty, write=True)
    placed.update(await load_lines(env, stim, clean, write=False))
    if set(placed.values()) != {leaving}:
        raise TestbenchError(f"lines placed in ways {set(placed.values())}, expected way {leaving}")
    assert not await ways.set_mask(0, ways.all)

    # Hold the walk and the Bs
    await hold_walk(env, stim, 300)
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 500

    # Set and clear at once
    supply.delays(rise=(150, 200), fall=(1, 10))
    start = await ways.set_enable((ways.all & ~(1 << leaving)) | 1 << joining)
    states = await ways.states()
    if states[leaving] != STATE_DRAINING or states[joining] != STATE_WAKING:
        raise TestbenchError(f"after the write of cycle {start} way {leaving} is {STATE_NAMES[states[leaving]]} "
                             f"and way {joining} {STATE_NAMES[states[joining]]}, expected both halves at once")
    targets = dirty + clean
    stream = Stream(env, stim, rng, targets, [0], gap=(3, 9), batch=(1, 2),
                    make=lambda: rng.choice([
                        lambda line: stim.full_line_read(line, ident=rng.randrange(8)),
                        lambda line: word_write(line, rng.randrange(8), rng.getrandbits(64), ident=rng.randrange(8)),
                        lambda line: partial_write(stim, rng, line, ident=rng.randrange(8)),
                    ])(rng.choice(targets)))
    stream.start()
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    await env.cycles(100)
    await stream.stop()
    await settle(env)

    # Check read and write hits in the leaving way
    # A line of the leaving way is invalid once the drain has passed its set, so every hit came before that.
    hits = [record for record in ways.hits[leaving] if record["cycle"] >= start + 2]
    joined = [record for record in ways.allocations[joining] if record["cycle"] > start]
    kinds = Counter(record["kind_name"] for record in hits)
    env.log.info("%d requests to the leaving way's lines: hits in it during the drain %s, %d misses into the "
                 "joining way", stream.sent, dict(kinds), len(joined))
    if not kinds["read"] or not kinds["write"]:
        raise TestbenchError(f"leaving way {leaving} took {dict(kinds)} hits during the drain, expected reads "
                             f"and writes")
    await read_back(env, stim, targets, {"hit", "miss_mem", "miss_wbuf"})
    await finish(env, ways)


@cocotb.test()
async def partition_keeps_its_only_stable_way(dut):
    env, ways, supply, stim, rng = await setup(dut, 413, watchdog=8000)
    build = env.build
    supply.delays(rise=(60, 120), fall=(1, 20))
    part = build.parts - 1
    user = 9
    stable, leaving, joining = 2, 5, build.ways - 1
    addr = REGS["part_map_base"] + 4 * (user // 8)
    assert not await ways.write(addr, part << 4 * (user % 8), expect=False)
    await ways.change(ways.all & ~(1 << joining))
    mask = 1 << stable | 1 << leaving | 1 << joining
    assert not await ways.set_mask(part, mask, expect=False)

    # Clear one way of the mask under misses
    pool = traffic_pool(env, (4, 10), 0x700, extra=2)
    stream = Stream(env, stim, rng, pool, [user], gap=(4, 12))
    stream.start()
    await env.cycles(150)
    start = await ways.set_enable((ways.all & ~(1 << leaving)) | 1 << joining)
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    await env.cycles(300)
    await stream.stop()
    await settle(env)

    # Check misses took the stable way
    joined = min((record["cycle"] for record in ways.allocations[joining] if record["cycle"] > start), default=None)
    during = [record for way, records in ways.allocations.items() for record in records
              if start + 2 <= record["cycle"] < (joined or env.cycle)]
    stray = [record for record in during if record["way"] != stable]
    env.log.info("%d misses while way %d was the only stable way, %d elsewhere; joining way %d first taken in "
                 "cycle %s", len(during), stable, len(stray), joining, joined)
    if not during or stray:
        raise TestbenchError(f"{len(during)} misses of partition {part} during the transition, {len(stray)} "
                             f"outside its stable way {stable}")
    if joined is None:
        raise TestbenchError(f"joining way {joining} took no miss after it was on")
    assert not await ways.set_mask(part, ways.all, expect=False)
    await finish(env, ways)


@cocotb.test()
async def every_refused_write(dut):
    env, ways, supply, stim, rng = await setup(dut, 415, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 10), fall=(1, 10))
    maint = Maint(env)
    assert not await maint.write(REGS["irq_enable"], IRQ_MAINT)
    part = build.parts - 1
    lone, leaving = build.ways - 2, build.ways - 1
    high = ways.all << build.ways & 0xFFFFFFFF

    # Write values without a way
    await ways.set_enable(0, expect=True)
    await ways.set_enable(high, expect=True)
    await ways.set_enable(0, strb=0x3, expect=True)

    # Write the read-only registers
    await ways.write(WAY_STATE, 0, expect=True)
    await ways.write(WAY_POWER, 0, expect=True)
    await ways.check_settled()
    status = await ways.read(WAY_STATUS)
    if status:
        raise TestbenchError(f"WAY_STATUS {status:#x} after refused writes only, expected 0")

    # Leave a partition without a stable way
    assert not await ways.set_mask(part, 1 << lone)
    await ways.set_enable(ways.all & ~(1 << lone), expect=True)
    assert not await ways.set_mask(part, ways.all)

    # Follow a write that changes nothing
    # It completes in t + 1, so the next transfer's setup phase still sees it busy.
    await back_to_back(env, ways.access(True, WAY_ENABLE, 0, strb=0x4, expect=False),
                       ways.access(True, WAY_ENABLE, ways.all & ~(1 << leaving), expect=True))
    await ways.wait_done(100)

    # Follow a write with a draining way's mask
    await back_to_back(env, ways.access(True, WAY_ENABLE, ways.all & ~(1 << leaving), expect=False),
                       ways.access(True, WAY_MASK + 4 * part, 1 << leaving, expect=True))
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    await ways.set_mask(part, 1 << leaving, expect=True)

    # Follow a write with a maintenance start
    # The joining way's power-good is held, so the transition stays busy for the writes after it.
    supply.hold(leaving, 0, 400)
    await back_to_back(env, ways.access(True, WAY_ENABLE, ways.all, expect=False),
                       maint.access(True, MAINT_CMD, command(CLEAN, ALL)))
    await ways.set_enable(ways.all & ~2, expect=True)
    await ways.set_mask(part, 1 << leaving, expect=True)
    assert await maint.write(MAINT_CMD, command(CLEAN, ALL))
    status = await ways.read(WAY_STATUS)
    enable = await ways.read(WAY_ENABLE)
    mask = await ways.read(WAY_MASK + 4 * part)
    if status & BUSY != BUSY or enable != ways.all or mask != ways.all:
        raise TestbenchError(f"after refused writes while busy WAY_STATUS {status:#x}, WAY_ENABLE {enable:#x}, "
                             f"WAY_MASK[{part}] {mask:#x}")
    await ways.wait_done(1000)

    # Write during maintenance
    lines = list(range(0x1C0000, 0x1C0000 + 4 * env.slices))
    await load_lines(env, stim, lines, write=True)
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 300
    await maint.start(CLEAN_INVALIDATE, RANGE, lines=(lines[0], lines[-1]))
    await ways.set_enable(ways.all & ~1, expect=True)
    await maint.wait_done(maint.walk_limit() + 300)
    await env.drain_memory()
    check_model_memory(env)

    # Write in the first transfer after a reset
    env.in_reset = True
    env.dut.rst_n.value = 0
    env._abandon()
    maint.forget()
    ways.forget()
    env.shadow.bytes.clear()
    for mem in env.mems:
        mem.lines.clear()
        mem.hold_b_until = None
    await env.cycles(4)
    presented = {}

    def present():
        presented["enable"] = ways.access(True, WAY_ENABLE, ways.all & ~1, expect=True)

    await env.reset(cycles=0, wait_init=False, on_release=present)
    await env._apb_wait(presented["enable"])
    env.log.info("WAY_ENABLE write in cycle %d after reset refused", presented["enable"]["cycle"])
    await env.wait_init()
    await ways.check_settled()
    await env.end()


async def back_to_back(env, first, second):
    """Wait for two queued transfers and check that the second followed the first without a gap."""
    await env._apb_wait(first)
    await env._apb_wait(second)
    if second["cycle"] != first["cycle"] + 2:
        raise TestbenchError(f"transfers to {first['addr']:#06x} and {second['addr']:#06x} in cycles "
                             f"{first['cycle']} and {second['cycle']}, expected back to back")
    if not second["pslverr"]:
        raise TestbenchError(f"write to {second['addr']:#06x} in the transfer right after the WAY_ENABLE write "
                             f"of cycle {first['cycle']} was accepted")


@cocotb.test()
async def transition_and_maintenance_in_turn(dut):
    env, ways, supply, stim, rng = await setup(dut, 417, watchdog=8000)
    build = env.build
    supply.delays(rise=(20, 60), fall=(20, 60))
    maint = Maint(env)
    assert not await maint.write(REGS["irq_enable"], IRQ_MAINT)
    pool = traffic_pool(env, (3, 8), 0x900, extra=1)
    leaving = sum(1 << way for way in range(0, build.ways, 3))

    # Start a transition during maintenance
    block = list(range(0x1D0000, 0x1D0000 + 8 * env.slices))
    await load_lines(env, stim, block, write=True)
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 200
    await maint.start(CLEAN_INVALIDATE, ALL)
    await ways.set_enable(ways.all & ~leaving, expect=True)
    await maint.wait_done(maint.walk_limit() + 200)
    await env.drain_memory()
    check_model_memory(env)

    # Start maintenance during a transition
    await load_lines(env, stim, block, write=True)
    stream = Stream(env, stim, rng, pool, [0, 1, 2])
    stream.start()
    await ways.set_enable(ways.all & ~leaving)
    assert await maint.write(MAINT_CMD, command(CLEAN, RANGE))
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
    await maint.start(CLEAN, RANGE, lines=(block[0], block[-1]))
    await maint.wait_done(maint.walk_limit())
    check_memory_holds(env, block, "clean after the transition")
    await stream.stop()
    await finish(env, ways)


@cocotb.test()
async def drain_after_a_range_operation(dut):
    env, ways, supply, stim, rng = await setup(dut, 423, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 10), fall=(1, 10))
    maint = Maint(env)
    assert not await maint.write(REGS["irq_enable"], IRQ_MAINT)
    leaving = sum(1 << way for way in range(1, build.ways, 2))

    # Clean-invalidate a short range as line ops, with a transition refused meanwhile
    # Memory holds the Bs, so the operation stays busy for the refused write.
    block = list(range(0x1E0000, 0x1E0000 + 4 * env.slices))
    await load_lines(env, stim, block, write=True)
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 200
    await maint.start(CLEAN_INVALIDATE, RANGE, lines=(block[0], block[-1]))
    await ways.set_enable(ways.all & ~leaving, expect=True)
    await maint.wait_done(maint.walk_limit() + 200)
    check_memory_holds(env, block, "clean-invalidate of the range")

    # Drain half the ways, which must walk every set whatever the last software scope was
    ways_of = await load_lines(env, stim, [env.addr_for(s, set_index, 0xC00 + tag) // LINE_BYTES
                                           for s in range(env.slices) for set_index in (0, build.sets - 1)
                                           for tag in range(build.ways)], write=True)
    await ways.change(ways.all & ~leaving)
    drained = [line for line, way in ways_of.items() if leaving >> way & 1]
    check_memory_holds(env, drained, "drain after a range operation")
    await read_back(env, stim, drained, {"miss_mem", "miss_wbuf"})
    await finish(env, ways)


@cocotb.test()
async def late_power_good_and_wake_times(dut):
    env, ways, supply, stim, rng = await setup(dut, 419, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 4), fall=(1, 4))
    first, second, other = build.ways - 1, build.ways - 2, 0
    pair = 1 << first | 1 << second

    # Stream misses into one set
    # The returning ways are the only invalid ways of the mask, so the first miss after a wake takes one.
    assert not await ways.set_mask(0, pair | 1 << other)
    await ways.change(ways.all & ~pair)
    tags = iter(range(0xA00, 0x10000))
    pool_set = 6 % build.sets

    def newcomer():
        return stim.full_line_read(env.addr_for(0, pool_set, next(tags)) // LINE_BYTES, ident=rng.randrange(8))

    for mem in env.mems:
        mem.read_latency = 10
    stream = Stream(env, stim, rng, [], [0], gap=(6, 14), batch=(1, 1), make=newcomer)
    stream.start()

    def first_miss(way, start):
        return min((record["cycle"] for record in ways.allocations[way] if record["cycle"] > start), default=None)

    async def power_good_seen(way):
        while not ways.synchronized_power_good(way, env.cycle):
            await env.cycles(1)

    # Wake two ways late, with WAY_WAKE 64 and 0
    # The second way's power-good comes after the WAY_WAKE write, so that way waits zero cycles.
    await ways.set_wake(WAKE_RESET)
    supply.hold(first, 0)
    supply.hold(second, 0)
    start = await ways.set_enable(ways.all)
    await env.cycles(150)
    states = await ways.states()
    power = await ways.read(WAY_POWER)
    if [states[first], states[second]] != [STATE_WAKING] * 2 or power & pair != pair or power >> 16 & pair:
        raise TestbenchError(f"ways {first} and {second} {STATE_NAMES[states[first]]} and "
                             f"{STATE_NAMES[states[second]]}, WAY_POWER {power:#x} while power-good is held low")
    supply.release(first)
    await power_good_seen(first)
    await env.cycles(5)
    await ways.set_wake(0)
    supply.release(second)
    await ways.wait_done(4000)
    await env.cycles(200)
    env.log.info("power-good 150 cycles late: first miss into way %d in cycle %s, into way %d with WAY_WAKE 0 in "
                 "cycle %s", first, first_miss(first, start), second, first_miss(second, start))
    if first_miss(first, start) is None or first_miss(second, start) is None:
        raise TestbenchError("a returning way took no miss after it woke")

    # Hold a power-good fall
    supply.hold(first, 1)
    start = await ways.set_enable(ways.all & ~(1 << first))
    while ways.reqs.get(env.cycle, 1 << first) >> first & 1:
        await env.cycles(1)
    await env.cycles(200)
    status = await ways.read(WAY_STATUS)
    states = await ways.states()
    if not status & BUSY or states[first] != STATE_DRAINING:
        raise TestbenchError(f"late power-good fall: WAY_STATUS {status:#x}, way {first} "
                             f"{STATE_NAMES[states[first]]} 200 cycles after its request fell")
    supply.release(first)
    await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)

    # Wake with a large WAY_WAKE
    # The rewrite while the way counts must not shorten its wait.
    await ways.set_wake(1500)
    supply.hold(first, 0, 30)
    start = await ways.set_enable(ways.all)
    await power_good_seen(first)
    await env.cycles(10)
    await ways.set_wake(0)
    await ways.wait_done(4000)
    await env.cycles(200)
    env.log.info("WAY_WAKE 1500: first miss into way %d in cycle %s", first, first_miss(first, start))
    if first_miss(first, start) is None:
        raise TestbenchError(f"way {first} took no miss after it woke")
    await stream.stop()
    assert not await ways.set_mask(0, ways.all)
    await ways.set_wake(WAKE_RESET)
    await finish(env, ways)


def first_accept_cycle(build, ways):
    """The cycle in which a request held valid from cycle 0 is accepted, from the power-good pins."""
    on = []
    for way in range(build.ways):
        cycle = 1
        while not ways.synchronized_power_good(way, cycle):
            cycle += 1
            if cycle > 200000:
                raise TestbenchError(f"way {way} never saw power-good after the reset")
        on.append(cycle + 1 + WAKE_RESET)
    every_on = max(on)
    return max(max(build.sets, build.hist_entries // 32) + 3, every_on + 2), every_on


@cocotb.test()
async def reset_in_mid_transition(dut):
    env, ways, supply, stim, rng = await setup(dut, 421, watchdog=8000)
    build = env.build
    supply.delays(rise=(1, 10), fall=(1, 10))
    joining, leaving = build.ways - 1, 0
    await ways.change(ways.all & ~(1 << joining))

    # Start a transition that cannot end
    lines = [env.addr_for(s, set_index, 0xB00 + tag) // LINE_BYTES for s in range(env.slices)
             for set_index in (1, 2) for tag in range(build.ways - 1)]
    await load_lines(env, stim, lines, write=True)
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 3000
    late = max(build.sets, build.hist_entries // 32) + 40
    supply.hold(joining, 0)
    await ways.set_enable((ways.all & ~(1 << leaving)) | 1 << joining)
    await env.cycles(150)
    states = await ways.states()
    env.log.info("reset with way states %s", " ".join(STATE_NAMES[state] for state in states))
    if states[leaving] != STATE_DRAINING or states[joining] != STATE_WAKING:
        raise TestbenchError(f"the reset came with states {states}, expected way {leaving} draining and way "
                             f"{joining} waking")

    # Reset with requests from cycle 0
    env.in_reset = True
    env.dut.rst_n.value = 0
    env._abandon()
    ways.forget()
    env.shadow.bytes.clear()
    for mem in env.mems:
        mem.lines.clear()
        mem.hold_b_until = None
    await env.cycles(4)
    presented = {"txns": []}
    line = env.lines_in_slice(0, 1, start=0xC00000)[0]

    def present():
        for port in range(4):
            presented["txns"].append(env.send(port, stim.full_line_read(line + 2 * port, ident=port)))
            presented["txns"].append(env.send(port, stim.full_line_write(line + 2 * port + 1, ident=port)))
        presented["enable"] = ways.access(True, WAY_ENABLE, ways.all & ~1, expect=True)

    await env.reset(cycles=0, wait_init=False, on_release=present)
    await env._apb_wait(presented["enable"])

    # Give the late power-good
    # It comes late enough that the wake, not the reset walk, decides when the ports open.
    await env.cycles(late - env.cycle)
    supply.release(joining)
    await env.drain(limit=4000)
    expected, every_on = first_accept_cycle(build, ways)
    accepts = sorted({txn.accept_cycle for txn in presented["txns"]})
    env.log.info("every way on from cycle %d, requests held from cycle 0 accepted in cycles %s, expected %d",
                 every_on, accepts, expected)
    if accepts != [expected]:
        raise TestbenchError(f"requests held from cycle 0 accepted in cycles {accepts}, expected {expected}")

    # Check the state after the reset
    await env.wait_init()
    status = await ways.read(WAY_STATUS)
    irq_status = await ways.read(IRQ_STATUS)
    init = await ways.read(INIT_STATUS)
    if status != 0 or irq_status & IRQ_WAYS or not init & 2:
        raise TestbenchError(f"after the reset WAY_STATUS {status:#x}, IRQ_STATUS {irq_status:#x}, "
                             f"INIT_STATUS {init:#x}")
    await ways.check_settled()
    await read_back(env, stim, [line + 2 * port + 1 for port in range(4)], {"hit"})
    await finish(env, ways)
