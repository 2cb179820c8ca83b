"""Way power transition cycles at the top level."""

from collections import defaultdict

import cocotb

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES, REGS, resolve_bits
from llc_env import WatchdogError
from top_maint import CLEAN, CLEAN_INVALIDATE, IRQ_MAINT, RANGE, command
from top_waypower import (
    BUSY,
    DONE,
    IRQ_STATUS,
    IRQ_WAYS,
    MAINT_CMD,
    WAY_ENABLE,
    WAY_STATUS,
    WAY_WAKE,
    finish,
    load_lines,
    setup,
)

IRQ_ENABLE = REGS["irq_enable"]
MAINT_STATUS = REGS["maint_status"]
ALL_CAUSES = 0x7F
ATTEMPTS = 3
DRAIN_LEAD = 6


class Timeline:
    """Actions run at exact cycles, before the testbench drives the inputs of that cycle.

    An APB transfer submitted by an action has its setup phase in that cycle when the bus is idle, and a
    read sent by an action reaches the slice after a latency that ``calibrate`` measures.
    """

    def __init__(self, env):
        self.env = env
        self.actions = defaultdict(list)
        env.cycle_hooks.append(self._run)

    def at(self, cycle, action):
        if cycle <= self.env.cycle:
            raise TestbenchError(f"an action planned for cycle {cycle} came in cycle {self.env.cycle}")
        self.actions[cycle].append(action)

    def _run(self, cycle):
        for action in self.actions.pop(cycle, ()):
            action()

    async def until(self, cycle):
        while self.env.cycle < cycle:
            await self.env.cycles(1)


class Ports:
    """Commit records, memory B handshakes and pins as the tests see them, for their own cycle checks."""

    def __init__(self, env):
        self.env = env
        self.maint = []
        self.maint_replays = []
        self.evicts = []
        self.bs = []
        self.irq = {}
        self.req = {}
        env.commit_hooks.append(self._commit)
        env.event_hooks.append(self._event)
        env.cycle_hooks.append(self._pins)

    def _commit(self, record):
        if record["kind_name"] == "maint" and record["outcome_name"] == "maint":
            self.maint.append(record)
        if record["kind_name"] == "maint" and record["outcome_name"] == "replay":
            self.maint_replays.append(record)
        if record["evict"] and record["outcome_name"] in ("miss", "maint"):
            self.evicts.append(record)

    def _event(self, name, *args):
        if name == "mem_b":
            self.bs.append(args[0])

    def _pins(self, cycle):
        # Outputs read at an edge hold the values of the cycle that the edge ends
        # Unknown bits read as low here, because the scoreboard reports them from cycle 1 on
        self.irq[cycle - 1] = resolve_bits(str(self.env.dut.irq.value))[0]
        self.req[cycle - 1] = resolve_bits(str(self.env.dut.way_power_req.value))[0]

    def ops_after(self, start):
        return [record for record in self.maint if record["cycle"] > start]

    def done_rule(self, start, ops=None):
        """Done cycle of the maintenance commits after ``start`` by the rule of the specification.

        It is ``C + 2``, or the cycle after the last B of a write-back evicted by cycle ``C`` when that is
        later, where ``C`` is the last commit. The tests run no traffic meanwhile and start with idle memory,
        so every B after ``start`` belongs to such a write-back. Returns (done, C, last B) or None while
        an op or a B is still to come.
        """
        records = self.ops_after(start)
        if not records or (ops is not None and len(records) < ops):
            return None
        last = max(record["cycle"] for record in records)
        evicted = [record for record in self.evicts if start < record["cycle"] <= last]
        bs = [cycle for cycle in self.bs if cycle > start]
        if len(bs) < len(evicted):
            return None
        if len(bs) > len(evicted):
            raise TestbenchError(f"{len(bs)} memory Bs after cycle {start} for {len(evicted)} write-backs")
        last_b = max(bs, default=None)
        done = max(last + 2, last_b + 1) if last_b is not None else last + 2
        return done, last, last_b

    def first_low(self, bit, start):
        """First cycle from ``start`` in which a request bit is low, or None so far."""
        cycle = start
        while cycle in self.req:
            if not self.req[cycle] >> bit & 1:
                return cycle
            cycle += 1
        return None


class MaintDone:
    """Finds the done cycle of a maintenance operation from the ports, and tells the scoreboard.

    It runs after the monitors of each cycle, so that the commits and the Bs of the cycle before are in.
    """

    def __init__(self, env, ports, start, ops):
        self.env = env
        self.ports = ports
        self.start = start
        self.ops = ops
        self.done = None
        self.last = None
        self.last_b = None
        env.drive_hooks.append(self._step)

    def _step(self, cycle, fired):
        if self.done is not None:
            return
        found = self.ports.done_rule(self.start, self.ops)
        if found is None or found[0] > cycle:
            return
        if found[0] < cycle:
            raise TestbenchError(f"maintenance done cycle {found[0]} found only in cycle {cycle}")
        self.done, self.last, self.last_b = found
        self.env.scoreboard.maint_done(cycle, "done rule from the ports")

    async def wait(self, limit=4000):
        begin = self.env.cycle
        while self.done is None:
            await self.env.cycles(1)
            if self.env.cycle - begin > limit:
                raise WatchdogError(f"maintenance started in cycle {self.start} not done by the rule in {limit} cycles")
        return self.done


def checked_write(ways, addr, data, expect):
    """Submit a register write whose PSLVERR the model must predict, and the test expects."""
    request = ways.env.apb.submit(True, addr, data, 0xF)

    def check(request):
        cycle = request["cycle"]
        refused = bool(request["pslverr"])
        predicted = ways.board.reg_write(cycle, addr, data, 0xF, pslverr=refused)
        if predicted is None:
            raise TestbenchError(f"APB write {addr:#06x} = {data:#x} in cycle {cycle}: the model gives no PSLVERR")
        if bool(predicted) != refused or refused != expect:
            raise TestbenchError(f"APB write {addr:#06x} = {data:#x} in cycle {cycle}: PSLVERR {int(refused)}, the "
                                 f"model expects {int(bool(predicted))} and the test {int(expect)}")
        if not refused and addr == WAY_ENABLE:
            ways._started(cycle, data & ways.all)

    request["on_done"] = check
    return request


def pinned(ways, timeline, setup_cycle, submit):
    """Run ``submit`` so that its transfer has its setup phase in ``setup_cycle``."""
    holder = {"setup": setup_cycle}

    def go():
        if ways.env.apb.pending:
            raise TestbenchError(f"the APB bus is busy in cycle {setup_cycle}, planned for a setup phase")
        holder["request"] = submit()

    timeline.at(setup_cycle, go)
    return holder


async def finished(env, holder, limit=200):
    begin = env.cycle
    while "request" not in holder or not holder["request"]["event"].is_set():
        await env.cycles(1)
        if env.cycle - begin > limit:
            raise WatchdogError(f"the transfer planned for cycle {holder['setup']} did not complete")
    request = holder["request"]
    if request["cycle"] != holder["setup"] + 1:
        raise TestbenchError(f"transfer planned with its setup phase in cycle {holder['setup']} had its access "
                             f"phase in cycle {request['cycle']}")
    return request


def final_record(txn):
    records = [record for record in txn.commits if record["outcome_name"] != "replay"]
    return records[0] if records else None


async def committed(env, txns, limit=2000):
    begin = env.cycle
    while any(final_record(txn) is None for txn in txns):
        await env.cycles(1)
        if env.cycle - begin > limit:
            raise WatchdogError("an aimed read did not commit")
    return [final_record(txn) for txn in txns]


async def calibrate(env, timeline, stim, port, line):
    """Cycles from a read sent by a timeline action to its commit, measured twice on a line that hits."""
    seen = []
    for _ in range(2):
        holder = {}
        start = env.cycle + 4
        timeline.at(start, lambda: holder.__setitem__("txn", env.send(port, stim.full_line_read(line, ident=7))))
        await timeline.until(start + 1)
        record = (await committed(env, [holder["txn"]]))[0]
        if record["outcome_name"] != "hit":
            raise TestbenchError(f"calibration read of line {line:#x} was a {record['outcome_name']}, expected a hit")
        seen.append(record["cycle"] - start)
        await env.drain()
    if seen[0] != seen[1]:
        raise TestbenchError(f"read latency on port {port} changed from {seen[0]} to {seen[1]} cycles when idle")
    return seen[0]


def aim(env, timeline, stim, port, line, commit_cycle, latency, txns):
    """Send a read so that it commits in ``commit_cycle`` when the slice is idle."""
    timeline.at(commit_cycle - latency,
                lambda: txns.__setitem__(port, env.send(port, stim.full_line_read(line, ident=port))))


async def start_cycles(dut, offset, watchdog=8000):
    env, ways, supply, stim, rng = await setup(dut, offset, watchdog=watchdog)
    env.scoreboard.exact_done = True
    return env, ways, supply, stim, rng, Timeline(env), Ports(env)


async def resident(env, ways, stim, way, lines):
    """Place clean lines in one way through the mask of partition 0."""
    assert not await ways.set_mask(0, 1 << way)
    placed = await load_lines(env, stim, lines, write=False)
    if set(placed.values()) != {way}:
        raise TestbenchError(f"lines placed in ways {sorted(set(placed.values()))}, expected way {way}")


@cocotb.test()
async def miss_commits_in_t_plus_one_and_t_plus_two(dut):
    """A miss that commits in t + 1 of a WAY_ENABLE write takes the leaving way, and one in t + 2 does not.

    The test pins t + 2, the first commit cycle in which a leaving way is no victim. Partition 0 holds way 0
    and the leaving way. Way 0 holds the only valid line of each target set, so the model's victim is the
    invalid leaving way in t + 1 and way 0 in t + 2. A design that drops the way one cycle early gives way 0
    to the miss of t + 1, and one that drops it a cycle late gives the leaving way to the miss of t + 2.
    The scoreboard and the test both fail either case.
    """
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, 431)
    build = env.build
    stable, leaving = 0, build.ways - 1
    supply.delays(rise=(1, 4), fall=(1, 4))
    first, second = 0, 1 % env.slices
    probes = {s: env.addr_for(s, 1, 0x7E0) // LINE_BYTES for s in {first, second}}
    await resident(env, ways, stim, stable, list(probes.values()))

    for attempt in range(ATTEMPTS):
        # Fill way 0 of both target sets
        set_a, set_b = 2 + 2 * attempt, 3 + 2 * attempt
        await resident(env, ways, stim, stable, [env.addr_for(first, set_a, 0x800) // LINE_BYTES,
                                                  env.addr_for(second, set_b, 0x800) // LINE_BYTES])
        assert not await ways.set_mask(0, 1 << stable | 1 << leaving)
        latency_a = await calibrate(env, timeline, stim, 0, probes[first])
        latency_b = await calibrate(env, timeline, stim, 1, probes[second])

        # Write WAY_ENABLE and aim the misses at t + 1 and t + 2
        setup_cycle = env.cycle + max(latency_a, latency_b) + 8
        t = setup_cycle + 1
        write = pinned(ways, timeline, setup_cycle,
                       lambda: checked_write(ways, WAY_ENABLE, ways.all & ~(1 << leaving), expect=False))
        txns = {}
        aim(env, timeline, stim, 0, env.addr_for(first, set_a, 0x900) // LINE_BYTES, t + 1, latency_a, txns)
        aim(env, timeline, stim, 1, env.addr_for(second, set_b, 0x901) // LINE_BYTES, t + 2, latency_b, txns)
        await finished(env, write)
        await timeline.until(t + 3)
        record_a, record_b = await committed(env, [txns[0], txns[1]])
        env.log.info("attempt %d: WAY_ENABLE in cycle %d, misses in cycles %d (way %d) and %d (way %d)", attempt, t,
                     record_a["cycle"], record_a["way"], record_b["cycle"], record_b["way"])
        await ways.wait_done(8 * build.sets + 64 * build.ways + 6000)
        if record_a["cycle"] == t + 1 and record_b["cycle"] == t + 2:
            break
        await ways.change(ways.all)
    else:
        raise TestbenchError(f"no miss committed exactly in t + 1 and t + 2 in {ATTEMPTS} attempts")

    # Check the victims
    if record_a["outcome_name"] != "miss" or record_a["way"] != leaving:
        raise TestbenchError(f"miss of cycle t + 1 = {t + 1} took way {record_a['way']}, expected leaving way {leaving}")
    if record_b["outcome_name"] != "miss" or record_b["way"] != stable:
        raise TestbenchError(f"miss of cycle t + 2 = {t + 2} took way {record_b['way']}, expected way {stable}")
    assert not await ways.set_mask(0, ways.all)
    await finish(env, ways)


@cocotb.test()
async def miss_commits_in_last_wake_cycle_and_after(dut):
    """A miss that commits in P + 1 + WAKE cannot take a joining way, and one in P + 2 + WAKE can.

    The test pins P + 2 + WAKE, the first commit cycle in which a joining way may be a victim, with WAY_WAKE
    29 for the last way and 0 for the way below it, which leave in one drain. Power-good is held low and given
    in a planned cycle, so P is known before the write. Partition 0 holds way 0 and the joining way, and way 0
    holds the only valid line of each target set. A design that counts WAKE one cycle short gives the joining
    way to the miss of P + 1 + WAKE, and one that counts a cycle long gives way 0 to the miss of P + 2 + WAKE.
    """
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, 433)
    build = env.build
    stable = 0
    supply.delays(rise=(1, 4), fall=(1, 4))
    first, second = 0, 1 % env.slices
    probes = {s: env.addr_for(s, 1, 0x7E1) // LINE_BYTES for s in {first, second}}
    await resident(env, ways, stim, stable, list(probes.values()))
    assert not await ways.set_mask(0, ways.all)
    await ways.change(ways.all & ~(3 << (build.ways - 2)))

    for index, (wake, joining) in enumerate(((29, build.ways - 1), (0, build.ways - 2))):
        for attempt in range(ATTEMPTS):
            # Fill way 0 of both target sets
            set_a, set_b = 2 + 2 * attempt, 3 + 2 * attempt
            tag = 0x810 + 0x10 * index
            await resident(env, ways, stim, stable, [env.addr_for(first, set_a, tag) // LINE_BYTES,
                                                      env.addr_for(second, set_b, tag) // LINE_BYTES])
            assert not await ways.set_mask(0, 1 << stable | 1 << joining)
            latency_a = await calibrate(env, timeline, stim, 0, probes[first])
            latency_b = await calibrate(env, timeline, stim, 1, probes[second])
            await ways.set_wake(wake)

            # Give power-good in a planned cycle and aim the misses around the end of the wake
            env.power.hold(joining, 0)
            setup_cycle = env.cycle + 6
            t = setup_cycle + 1
            release = t + 12 + max(latency_a, latency_b)
            power_good = release + 2
            write = pinned(ways, timeline, setup_cycle,
                           lambda: checked_write(ways, WAY_ENABLE, ways.enable | 1 << joining, expect=False))
            timeline.at(release, lambda: env.power.release(joining))
            txns = {}
            aim(env, timeline, stim, 0, env.addr_for(first, set_a, tag + 1) // LINE_BYTES,
                power_good + 1 + wake, latency_a, txns)
            aim(env, timeline, stim, 1, env.addr_for(second, set_b, tag + 1) // LINE_BYTES,
                power_good + 2 + wake, latency_b, txns)
            await finished(env, write)
            await timeline.until(power_good + 3 + wake)
            record_a, record_b = await committed(env, [txns[0], txns[1]])
            seen = next((cycle for cycle in range(t + 1, env.cycle) if ways.synchronized_power_good(joining, cycle)),
                        None)
            if seen != power_good:
                raise TestbenchError(f"power-good of way {joining} seen in cycle {seen}, planned for {power_good}")
            env.log.info("WAY_WAKE %d, attempt %d: P = %d, misses in cycles %d (way %d) and %d (way %d)", wake,
                         attempt, seen, record_a["cycle"], record_a["way"], record_b["cycle"], record_b["way"])
            await ways.wait_done(4000)
            if record_a["cycle"] == seen + 1 + wake and record_b["cycle"] == seen + 2 + wake:
                break
            await ways.change(ways.enable & ~(1 << joining))
        else:
            raise TestbenchError(f"no miss committed exactly in P + 1 + WAKE and P + 2 + WAKE in {ATTEMPTS} attempts")

        # Check the victims
        if record_a["outcome_name"] != "miss" or record_a["way"] != stable:
            raise TestbenchError(f"miss of cycle P + 1 + WAKE = {record_a['cycle']} took way {record_a['way']}, "
                                 f"expected way {stable}")
        if record_b["outcome_name"] != "miss" or record_b["way"] != joining:
            raise TestbenchError(f"miss of cycle P + 2 + WAKE = {record_b['cycle']} took way {record_b['way']}, "
                                 f"expected joining way {joining}")
        assert not await ways.set_mask(0, ways.all)
    await ways.set_wake(64)
    await finish(env, ways)


@cocotb.test()
async def way_wake_written_to_land_in_p(dut):
    """WAY_WAKE written so that the register first holds its new value in cycle P of a wake, or in P + 1.

    WAKE is the value of the register in P, and the register holds a written value from the cycle after
    the access phase. A write whose access phase is in P - 1 therefore sets WAKE, and one whose access
    phase is in P leaves the old value. Power-good is given in a planned cycle, and misses aimed at
    P + 1 + WAKE and P + 2 + WAKE show the value that the wake used: way 0 for the first and the joining way
    for the second. A register that holds the value one cycle late gives the old WAKE to the first wake, and
    one that holds it a cycle early gives the new WAKE to the second.
    """
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, 445)
    build = env.build
    stable = 0
    supply.delays(rise=(1, 4), fall=(1, 4))
    first, second = 0, 1 % env.slices
    probes = {s: env.addr_for(s, 1, 0x7E2) // LINE_BYTES for s in {first, second}}
    await resident(env, ways, stim, stable, list(probes.values()))
    assert not await ways.set_mask(0, ways.all)
    await ways.change(ways.all & ~(3 << (build.ways - 2)))

    # Pair each old value with the written one and the cycle after P in which the register first holds it
    cases = ((29, 3, 0, build.ways - 1), (3, 29, 1, build.ways - 2))
    for index, (old, new, late, joining) in enumerate(cases):
        wake = old if late else new
        for attempt in range(ATTEMPTS):
            # Fill way 0 of both target sets
            set_a, set_b = 2 + 2 * attempt, 3 + 2 * attempt
            tag = 0x910 + 0x10 * index
            await resident(env, ways, stim, stable, [env.addr_for(first, set_a, tag) // LINE_BYTES,
                                                      env.addr_for(second, set_b, tag) // LINE_BYTES])
            assert not await ways.set_mask(0, 1 << stable | 1 << joining)
            latency_a = await calibrate(env, timeline, stim, 0, probes[first])
            latency_b = await calibrate(env, timeline, stim, 1, probes[second])
            await ways.set_wake(old)

            # Give power-good in a planned cycle, with the WAY_WAKE write set up two cycles before P
            env.power.hold(joining, 0)
            setup_cycle = env.cycle + 6
            t = setup_cycle + 1
            release = t + 12 + max(latency_a, latency_b)
            power_good = release + 2
            write = pinned(ways, timeline, setup_cycle,
                           lambda: checked_write(ways, WAY_ENABLE, ways.enable | 1 << joining, expect=False))
            timeline.at(release, lambda: env.power.release(joining))
            wake_write = pinned(ways, timeline, power_good - 2 + late,
                                lambda: ways.access(True, WAY_WAKE, new, expect=False))
            txns = {}
            aim(env, timeline, stim, 0, env.addr_for(first, set_a, tag + 1) // LINE_BYTES,
                power_good + 1 + wake, latency_a, txns)
            aim(env, timeline, stim, 1, env.addr_for(second, set_b, tag + 1) // LINE_BYTES,
                power_good + 2 + wake, latency_b, txns)
            await finished(env, write)
            request = await finished(env, wake_write)
            await timeline.until(power_good + 3 + max(old, new))
            record_a, record_b = await committed(env, [txns[0], txns[1]])
            seen = next((cycle for cycle in range(t + 1, env.cycle) if ways.synchronized_power_good(joining, cycle)),
                        None)
            if seen != power_good:
                raise TestbenchError(f"power-good of way {joining} seen in cycle {seen}, planned for {power_good}")
            held = request["cycle"] + 1
            env.log.info("WAY_WAKE %d -> %d held from cycle %d, attempt %d: P = %d, WAKE %d, misses in cycles %d "
                         "(way %d) and %d (way %d)", old, new, held, attempt, seen, wake, record_a["cycle"],
                         record_a["way"], record_b["cycle"], record_b["way"])
            if held != seen + late:
                raise TestbenchError(f"WAY_WAKE holds {new} from cycle {held}, planned for P + {late} = {seen + late}")
            await ways.wait_done(4000)
            if record_a["cycle"] == seen + 1 + wake and record_b["cycle"] == seen + 2 + wake:
                break
            await ways.change(ways.enable & ~(1 << joining))
        else:
            raise TestbenchError(f"no miss committed exactly in P + 1 + WAKE and P + 2 + WAKE in {ATTEMPTS} attempts")

        # Check the victims
        if record_a["outcome_name"] != "miss" or record_a["way"] != stable:
            raise TestbenchError(f"WAY_WAKE {new} held from P + {late}: miss of cycle P + 1 + {wake} = "
                                 f"{record_a['cycle']} took way {record_a['way']}, expected way {stable}")
        if record_b["outcome_name"] != "miss" or record_b["way"] != joining:
            raise TestbenchError(f"WAY_WAKE {new} held from P + {late}: miss of cycle P + 2 + {wake} = "
                                 f"{record_b['cycle']} took way {record_b['way']}, expected joining way {joining}")
        assert not await ways.set_mask(0, ways.all)
    await ways.set_wake(64)
    await finish(env, ways)


async def range_op(env, ways, lines, op, hold_b=None):
    """Start a range operation of line ops and return its start cycle and the watch of its done."""
    first, last = lines[0] * LINE_BYTES, lines[-1] * LINE_BYTES
    for name, value in (("maint_addr_lo", first & 0xFFFFFFFF), ("maint_addr_hi", first >> 32),
                        ("maint_end_lo", last & 0xFFFFFFFF), ("maint_end_hi", last >> 32)):
        assert not await ways.write(REGS[name], value, expect=False)
    for mem in env.mems:
        mem.hold_b_until = hold_b
    request = await ways.transfer(True, MAINT_CMD, command(op, RANGE), expect=False)
    return request["cycle"]


async def clear_maint_done(ways):
    status = await ways.read(MAINT_STATUS)
    irq_status = await ways.read(IRQ_STATUS)
    if not status & DONE or not irq_status & IRQ_MAINT:
        raise TestbenchError(f"MAINT_STATUS {status:#x} and IRQ_STATUS {irq_status:#x} after done")
    assert not await ways.write(MAINT_STATUS, DONE, expect=False)
    assert not await ways.write(IRQ_STATUS, IRQ_MAINT, expect=False)


@cocotb.test()
async def way_enable_written_around_completion(dut):
    """WAY_ENABLE writes whose setup phase is in the completion cycle Q of a transition, or in Q + 1.

    BUSY is clear from Q + 1, and the refusal checks read the setup phase, so a write set up in Q is refused
    and one set up in Q + 1 is accepted. Q is planned through the power-good pins, as the cycle after the
    held fall of a leaving way is seen and as P + 1 + WAKE of a joining way. The model predicts each PSLVERR
    from the way states. A design that clears BUSY one cycle early accepts the first write, and one that
    clears it a cycle late refuses the second.
    """
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, 435)
    build = env.build
    leaving = build.ways - 1
    supply.delays(rise=(1, 2), fall=(0, 0))
    await ways.set_wake(10)

    # Refuse a write set up in Q of a shrink, with power-good held up to a planned fall
    env.power.hold(leaving, 1)
    t = await ways.set_enable(ways.all & ~(1 << leaving))
    while ports.first_low(leaving, t) is None:
        await env.cycles(1)
        if env.cycle - t > 8 * build.sets + 6000:
            raise WatchdogError(f"request of way {leaving} did not fall")
    release = env.cycle + 4
    complete = release + 3
    timeline.at(release, lambda: env.power.release(leaving))
    write = pinned(ways, timeline, complete, lambda: checked_write(ways, WAY_ENABLE, ways.all, expect=True))
    await finished(env, write)
    await ways.wait_done(200)
    if env.scoreboard.power.transitions[-1].complete != complete:
        raise TestbenchError(f"the model completes the shrink in cycle "
                             f"{env.scoreboard.power.transitions[-1].complete}, planned for {complete}")
    env.log.info("shrink of cycle %d complete in cycle %d, WAY_ENABLE set up then refused", t, complete)

    # Accept a write set up in Q + 1 of a grow, with power-good given in a planned cycle
    env.power.hold(leaving, 0)
    t = await ways.set_enable(ways.all)
    release = env.cycle + 6
    complete = release + 2 + 1 + 10
    timeline.at(release, lambda: env.power.release(leaving))
    write = pinned(ways, timeline, complete + 1, lambda: checked_write(ways, WAY_ENABLE, ways.all, expect=False))
    await finished(env, write)
    await ways.wait_done(200)
    if env.scoreboard.power.transitions[-2].complete != complete:
        raise TestbenchError(f"the model completes the grow in cycle "
                             f"{env.scoreboard.power.transitions[-2].complete}, planned for {complete}")
    env.log.info("grow of cycle %d complete in cycle %d, WAY_ENABLE set up in the next cycle accepted", t, complete)
    await ways.set_wake(64)
    await finish(env, ways)


@cocotb.test()
async def way_enable_written_around_maintenance_done(dut):
    """WAY_ENABLE writes whose setup phase is in the done cycle D of a maintenance operation, or in D + 1.

    MAINT_STATUS.BUSY reads clear from D + 1, and the refusal checks read the setup phase, so a write set up
    in D is refused and one set up in D + 1 is accepted. D is C + 2 for a clean range op, known from the
    commit record, and the cycle after the B of a dirty line's write-back, which memory holds to a planned
    cycle. The test works D out from the ports, and the model predicts each PSLVERR from the done rule. A
    design whose BUSY clears one cycle early accepts a write set up in D, and one whose BUSY clears a cycle
    late refuses a write set up in D + 1.
    """
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, 441)

    async def by_last_commit(expect):
        lines = env.lines_in_slice(0, 4, start=0x2A0000)
        await env.drain_memory()
        start = await range_op(env, ways, lines, CLEAN)
        done = MaintDone(env, ports, start, len(lines))
        holder = {"setup": None}

        def last_commit(record):
            if holder["setup"] is None and record["kind_name"] == "maint" and len(ports.ops_after(start)) == len(lines):
                # Set up the write in D = C + 2 (refused) or in D + 1 (accepted)
                holder["setup"] = record["cycle"] + 2 + int(not expect)
                timeline.at(holder["setup"], lambda: holder.__setitem__(
                    "request", checked_write(ways, WAY_ENABLE, ways.all, expect=expect)))

        env.commit_hooks.append(last_commit)
        await done.wait()
        request = await finished(env, holder)
        env.commit_hooks.remove(last_commit)
        if done.last_b is not None or done.done != done.last + 2:
            raise TestbenchError(f"clean range op: done in cycle {done.done}, last commit {done.last}, last B "
                                 f"{done.last_b}, expected C + 2 with no write-back")
        if request["cycle"] - 1 != done.done + int(not expect):
            raise TestbenchError(f"WAY_ENABLE set up in cycle {request['cycle'] - 1}, done in cycle {done.done}")
        env.log.info("range op done in cycle %d (C + 2), WAY_ENABLE set up in cycle %d %s", done.done,
                     request["cycle"] - 1, "refused" if expect else "accepted")

    async def by_held_b(expect, tag):
        line = env.lines_in_slice(0, 1, start=0x2B0000 + 0x100 * tag)[0]
        await load_lines(env, stim, [line], write=True)
        await env.drain_memory()
        hold = env.cycle + 150
        start = await range_op(env, ways, [line], CLEAN_INVALIDATE, hold_b=hold)
        done = MaintDone(env, ports, start, 1)
        write = pinned(ways, timeline, hold + 1 + int(not expect),
                       lambda: checked_write(ways, WAY_ENABLE, ways.all, expect=expect))
        await done.wait()
        request = await finished(env, write)
        for mem in env.mems:
            mem.hold_b_until = None
        if done.last_b != hold or done.done != hold + 1 or done.last + 2 >= done.done:
            raise TestbenchError(f"write-back range op: done in cycle {done.done}, last commit {done.last}, B in "
                                 f"cycle {done.last_b}, planned for {hold}")
        env.log.info("range op done in cycle %d (B in %d), WAY_ENABLE set up in cycle %d %s", done.done,
                     done.last_b, request["cycle"] - 1, "refused" if expect else "accepted")

    # Write in D, then in D + 1, of an op decided by its last commit and of one decided by a B
    for check in (by_last_commit(True), by_held_b(True, 0), by_held_b(False, 1), by_last_commit(False)):
        await check
        if ways.busy:
            await ways.wait_done(200)
        await clear_maint_done(ways)
    await finish(env, ways)


def irq_rises(ports, start, end):
    return [cycle for cycle in range(start, end) if ports.irq.get(cycle) and not ports.irq.get(cycle - 1)]


async def irq_setup(dut, offset):
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, offset)
    supply.delays(rise=(2, 9), fall=(2, 9))
    power = env.scoreboard.power
    used = {"operations": 0}

    async def operation(irq):
        """A clean range op of dirty lines, with irq rising in D + 1, high throughout or low throughout."""
        # Take lines that no earlier operation left resident, so that each load misses
        lines = env.lines_in_slice(0, 3, start=0x2C0000 + 0x1000 * used["operations"])
        used["operations"] += 1
        await load_lines(env, stim, lines, write=True)
        await env.drain_memory()
        start = await range_op(env, ways, lines, CLEAN)
        done = MaintDone(env, ports, start, len(lines))
        await done.wait()
        await env.cycles(4)
        check_irq(start, irq, [done.done + 1])
        return done.done

    async def transition(value, irq):
        """A WAY_ENABLE write, with irq rising in Q + 1, high throughout or low throughout."""
        compared = power.irq_compared
        begin = env.cycle
        t = await ways.set_enable(value)
        # Poll WAY_STATUS, because the model moves on only as the scoreboard takes the register accesses
        while power.transitions[-1].complete is None:
            await ways.read(WAY_STATUS)
            await env.cycles(2)
        complete = power.transitions[-1].complete
        await env.cycles(6)
        check_irq(t, irq, [complete + 1])
        if power.irq_compared - compared < env.cycle - begin - 8:
            raise TestbenchError(f"irq compared in {power.irq_compared - compared} of {env.cycle - begin} cycles")
        return complete

    def check_irq(start, irq, rise):
        levels = {ports.irq.get(cycle) for cycle in range(start, env.cycle)}
        rises = irq_rises(ports, start, env.cycle)
        if irq == "rise" and rises != rise:
            raise TestbenchError(f"irq rose in cycles {rises} from cycle {start}, expected {rise}")
        if irq != "rise" and levels != {int(irq == "high")}:
            raise TestbenchError(f"irq levels {levels} from cycle {start} to {env.cycle}, expected {irq} throughout")

    return env, ways, ports, operation, transition


@cocotb.test()
async def irq_follows_every_enable_value_in_transitions(dut):
    """irq compared in every cycle of transitions with IRQ_ENABLE at every cause, at bits 5 and 2, and at none.

    The scoreboard predicts IRQ_STATUS bit 5 from Q + 1, the other causes as low, and compares irq in every
    cycle of the test. The test also checks that irq rises exactly in Q + 1 of each transition and that the
    scoreboard compared it in every cycle. A completion interrupt one cycle early or late fails both.
    With no cause enabled irq stays low while bit 5 is set, and it rises in the cycle after the access
    phase of the IRQ_ENABLE write that enables the bit.
    """
    env, ways, ports, operation, transition = await irq_setup(dut, 437)
    build = env.build
    upper, top = build.ways - 2, build.ways - 1

    # Shrink with every cause enabled, and grow with bits 5 and 2
    assert not await ways.write(IRQ_ENABLE, ALL_CAUSES, expect=False)
    complete = await transition(ways.all & ~(1 << upper | 1 << top), irq="rise")
    await ways.wait_done(200)
    assert not await ways.write(IRQ_ENABLE, IRQ_WAYS | IRQ_MAINT, expect=False)
    grown = await transition(ways.all & ~(1 << top), irq="rise")
    await ways.wait_done(200)
    env.log.info("every cause enabled: shrink complete in cycle %d, bits 5 and 2: grow complete in cycle %d",
                 complete, grown)

    # Grow with nothing enabled, then enable bit 5 while it is set
    assert not await ways.write(IRQ_ENABLE, 0, expect=False)
    complete = await transition(ways.all, irq="low")
    request = await ways.transfer(True, IRQ_ENABLE, IRQ_WAYS, expect=False)
    await env.cycles(4)
    rises = irq_rises(ports, request["cycle"] - 2, env.cycle)
    if rises != [request["cycle"] + 1]:
        raise TestbenchError(f"IRQ_ENABLE written in cycle {request['cycle']}, irq rose in cycles {rises}")
    env.log.info("nothing enabled: grow complete in cycle %d with irq low, irq up in cycle %d once enabled",
                 complete, rises[0])
    await ways.wait_done(200)
    await finish(env, ways)


@cocotb.test()
async def irq_follows_every_enable_value_in_maintenance(dut):
    """irq compared in every cycle of maintenance with IRQ_ENABLE at bits 5 and 2, at every cause, and at none.

    The scoreboard predicts IRQ_STATUS bit 2 from the done cycle D of the specification's done rule, and the
    test works D out from the commit record and the memory Bs and checks that irq rises exactly in D + 1. An
    interrupt one cycle early or late fails both. With bits 5 and 2 enabled, both causes are set at once and
    irq stays high until both are cleared. With no cause enabled irq stays low through an operation and a
    transition, and rises in the cycle after the access phase of the IRQ_ENABLE write that enables them.
    """
    env, ways, ports, operation, transition = await irq_setup(dut, 443)
    build = env.build
    top = build.ways - 1

    # Enable bits 5 and 2, and set both at once
    assert not await ways.write(IRQ_ENABLE, IRQ_WAYS | IRQ_MAINT, expect=False)
    done = await operation(irq="rise")
    complete = await transition(ways.all & ~(1 << top), irq="high")
    status = await ways.read(IRQ_STATUS)
    if status & (IRQ_WAYS | IRQ_MAINT) != IRQ_WAYS | IRQ_MAINT or not ports.irq.get(env.cycle - 1):
        raise TestbenchError(f"IRQ_STATUS {status:#x} with both causes set, irq {ports.irq.get(env.cycle - 1)}")
    env.log.info("bits 5 and 2 enabled: done in cycle %d, shrink complete in cycle %d", done, complete)
    assert not await ways.write(IRQ_STATUS, IRQ_MAINT, expect=False)
    await env.cycles(3)
    if not ports.irq.get(env.cycle - 1):
        raise TestbenchError("irq fell with IRQ_STATUS bit 5 still set")
    await ways.wait_done(200)
    await env.cycles(3)
    if ports.irq.get(env.cycle - 1):
        raise TestbenchError("irq high after both causes were cleared")
    assert not await ways.write(MAINT_STATUS, DONE, expect=False)

    # Enable every cause
    assert not await ways.write(IRQ_ENABLE, ALL_CAUSES, expect=False)
    done = await operation(irq="rise")
    env.log.info("every cause enabled: operation done in cycle %d", done)
    await clear_maint_done(ways)

    # Enable nothing, then both bits while their causes are set
    assert not await ways.write(IRQ_ENABLE, 0, expect=False)
    begin = env.cycle
    done = await operation(irq="low")
    complete = await transition(ways.all, irq="low")
    request = await ways.transfer(True, IRQ_ENABLE, IRQ_WAYS | IRQ_MAINT, expect=False)
    await env.cycles(4)
    rises = irq_rises(ports, begin, env.cycle)
    if rises != [request["cycle"] + 1]:
        raise TestbenchError(f"IRQ_ENABLE written in cycle {request['cycle']}, irq rose in cycles {rises}")
    env.log.info("nothing enabled: done in cycle %d and grow complete in cycle %d with irq low, irq up in cycle %d "
                 "once enabled", done, complete, rises[0])
    await ways.wait_done(200)
    await clear_maint_done(ways)
    await finish(env, ways)


async def drain_with_cycles(env, ways, timeline, ports, leaving, late_b, read_at_complete):
    """Drain one way with its power-good fall held, and return X, C, the last B and Q as the test sees them."""
    build = env.build
    ops = env.slices * build.sets
    await env.drain_memory()
    env.power.hold(leaving, 1)
    if late_b:
        for mem in env.mems:
            mem.hold_b_until = 1 << 40
    state = {"ops": 0}

    def walked(record):
        if record["kind_name"] != "maint" or record["outcome_name"] != "maint":
            return
        state["ops"] += 1
        if late_b and state["ops"] == ops:
            # Let every held B go a few cycles after the last op of the drain
            for mem in env.mems:
                mem.hold_b_until = record["cycle"] + 12

    env.commit_hooks.append(walked)
    t = await ways.set_enable(ways.all & ~(1 << leaving))
    begin = env.cycle
    while ports.first_low(leaving, t) is None:
        await env.cycles(1)
        if env.cycle - begin > 8 * build.sets + 6000:
            raise WatchdogError(f"request of way {leaving} did not fall")
    env.commit_hooks.remove(walked)
    fall = ports.first_low(leaving, t)
    release = env.cycle + 4
    complete = release + 3
    timeline.at(release, lambda: env.power.release(leaving))
    holder = pinned(ways, timeline, complete + int(not read_at_complete),
                    lambda: ways.access(False, WAY_STATUS))
    request = await finished(env, holder)
    await ways.wait_done(200)
    for mem in env.mems:
        mem.hold_b_until = None

    # Work out X from the ports
    records = [record for record in ports.ops_after(t) if record["cycle"] < fall]
    starts = defaultdict(int)
    for record in records:
        if record["src"] == 1 and record["line"] >> build.sets.bit_length() - 1 == 0:
            starts[record["slice"]] += 1
    if len(records) != ops or any(starts[s] != build.sets for s in range(env.slices)):
        raise TestbenchError(f"drain of way {leaving}: {len(records)} ops, expected {ops}, one per set and slice")
    found = ports.done_rule(t, ops)
    if found is None:
        raise TestbenchError("the drain's done cycle cannot be worked out from the ports")
    drain_done, last, last_b = found
    model_done = env.scoreboard.power.transitions[-1].drain_done
    env.log.info("drain of way %d from cycle %d: last op in cycle %d, last B in cycle %s, X = %d, request low "
                 "from cycle %d, complete in cycle %d", leaving, t, last, last_b, drain_done, fall, complete)
    if model_done != drain_done:
        raise TestbenchError(f"the model's drain done cycle {model_done} differs from the ports' {drain_done}")
    if fall != drain_done + 2:
        raise TestbenchError(f"request of way {leaving} fell in cycle {fall}, expected X + 2 = {drain_done + 2}")

    # Bound the last op on idle ports, where every set takes one op that does not replay
    replays = [record for record in ports.maint_replays if t < record["cycle"] < fall]
    if replays:
        raise TestbenchError(f"drain of way {leaving}: {len(replays)} ops replayed, so the bound does not apply")
    bound = t + DRAIN_LEAD + build.sets
    firsts = {s: min(record["cycle"] for record in records if record["slice"] == s) for s in range(env.slices)}
    env.log.info("drain of way %d: first op of each slice in cycles %s, last op %d, bound t + %d + NUM_SETS = %d",
                 leaving, sorted(firsts.values()), last, DRAIN_LEAD, bound)
    if last > bound:
        raise TestbenchError(f"drain of way {leaving} from cycle {t}: last op in cycle {last}, later than "
                             f"t + {DRAIN_LEAD} + NUM_SETS = {bound}")
    status = request["rdata"]
    expected = BUSY if read_at_complete else DONE
    if status != expected:
        raise TestbenchError(f"WAY_STATUS set up in cycle {request['cycle'] - 1} reads {status:#x}, expected "
                             f"{expected:#x} with Q = {complete}")
    rises = irq_rises(ports, t, env.cycle)
    if rises[:1] != [complete + 1]:
        raise TestbenchError(f"irq rose in cycles {rises}, expected Q + 1 = {complete + 1}")
    return drain_done, last, last_b


@cocotb.test()
async def drain_done_from_the_ports(dut):
    """The drain's done cycle X worked out from the commit record and the memory Bs, and what follows it.

    X is C + 2, where C is the last drain op in the commit record, or the cycle after the last B of the
    write-backs evicted by then when that is later. The test works X out itself and checks the fall of the
    request in X + 2, WAY_STATUS set up in Q (busy) and in Q + 1 (done) and the rise of irq in Q + 1. The
    first drain holds clean lines only, so X is C + 2. The second drains a dirty line per slice whose B
    memory holds to 12 cycles after C, so X follows the B. A done one cycle early or late moves the request
    fall. The ports are idle and every set takes one op, so the last op must also commit by
    t + 6 + NUM_SETS, which a drain that is one cycle slow misses.
    """
    env, ways, supply, stim, rng, timeline, ports = await start_cycles(dut, 439)
    build = env.build
    leaving = build.ways - 1
    supply.delays(rise=(1, 3), fall=(0, 0))
    await ways.set_wake(8)

    # Drain clean lines only
    clean = [env.addr_for(s, set_index, 0x880) // LINE_BYTES for s in range(env.slices) for set_index in (0, 5)]
    await resident(env, ways, stim, leaving, clean)
    assert not await ways.set_mask(0, ways.all)
    drain_done, last, last_b = await drain_with_cycles(env, ways, timeline, ports, leaving, late_b=False,
                                                       read_at_complete=True)
    if last_b is not None or drain_done != last + 2:
        raise TestbenchError(f"clean drain done in cycle {drain_done}, last op {last}, last B {last_b}")
    await ways.change(ways.all)

    # Drain a dirty line per slice with its B held
    assert not await ways.set_mask(0, 1 << leaving)
    dirty = [env.addr_for(s, 3, 0x881) // LINE_BYTES for s in range(env.slices)]
    await load_lines(env, stim, dirty, write=True)
    assert not await ways.set_mask(0, ways.all)
    drain_done, last, last_b = await drain_with_cycles(env, ways, timeline, ports, leaving, late_b=True,
                                                       read_at_complete=False)
    if last_b is None or drain_done != last_b + 1 or drain_done <= last + 2:
        raise TestbenchError(f"dirty drain done in cycle {drain_done}, last op {last}, last B {last_b}, "
                             f"expected X to follow the B")
    await ways.set_wake(64)
    await finish(env, ways)
