"""Supply faults of way power-down at the top level."""

from collections import defaultdict

import cocotb

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES, REGS
from model_power import (
    EXPECTED_FALL_DRAINED,
    EXPECTED_RISE_WAKING,
    FAULT_FALL_DRAINING,
    FAULT_FALL_ON,
    FAULT_FALL_WAKING,
    FAULT_RISE_OFF,
    FAULT_KINDS,
)
from top_maint import check_model_memory, final_outcome
from top_waypower import (
    IRQ_STATUS,
    IRQ_WAYS,
    STATE_LETTERS,
    STATE_OFF,
    STATE_ON,
    WAY_ENABLE,
    WAY_STATE,
    Stream,
    check_drained,
    check_memory_holds,
    decode_states,
    finish,
    load_lines,
    read_back,
    settle,
    setup,
    traffic_pool,
    way_list,
)

WAY_FAULT = REGS.get("way_fault", 0x0194)
IRQ_FAULT = 0x40
WAKE = 40


class Faults:
    """Supply faults and register transfers aimed at chosen cycles.

    ``fall`` and ``rise`` take the cycle ``c`` in which the synchronized power-good changes, so the pin
    changes in cycle ``c - 2``. ``aim`` puts the setup phase of an APB transfer in a chosen cycle,
    which needs the APB port idle then. Every transfer is checked against the scoreboard as it completes.
    """

    def __init__(self, env, ways):
        self.env = env
        self.ways = ways
        self.power = env.power
        self.board = env.scoreboard
        self.actions = defaultdict(list)
        env.cycle_hooks.append(self._run)

    def _run(self, cycle):
        for action in self.actions.pop(cycle, ()):
            action(cycle)

    def at(self, cycle, action):
        if cycle <= self.env.cycle:
            raise TestbenchError(f"an action aimed at cycle {cycle} comes in cycle {self.env.cycle}")
        self.actions[cycle].append(action)

    def fall(self, way, cycle):
        self._aim(cycle)
        self.power.fault(way, 0, cycle - 2)
        self.env.log.info("way %d: power-good falls in cycle %d as the logic sees it", way, cycle)

    def rise(self, way, cycle):
        self._aim(cycle)
        self.power.fault(way, 1, cycle - 2)
        self.env.log.info("way %d: power-good rises in cycle %d as the logic sees it", way, cycle)

    def restore(self, way, cycle=None):
        """Let power-good follow the supply switch again, from the pin of ``cycle - 2`` on."""
        if cycle is not None:
            self._aim(cycle)
        self.power.restore(way, None if cycle is None else cycle - 2)

    def _aim(self, cycle):
        if cycle - 2 <= self.env.cycle:
            raise TestbenchError(f"a power-good change aimed at cycle {cycle} comes in cycle {self.env.cycle}")

    def aim(self, setup_cycle, write, addr, data=0, strb=0xF, expect=None):
        """Queue an APB transfer whose setup phase is cycle ``setup_cycle``, for ``done`` to wait on."""
        box = {"setup": setup_cycle, "write": write, "addr": addr}
        self.at(setup_cycle, lambda cycle: box.setdefault(
            "request", self.ways.access(write, addr, data, strb, expect)))
        return box

    async def done(self, box):
        while "request" not in box:
            await self.env.cycles(1)
        request = box["request"]
        await self.env._apb_wait(request)
        if request["cycle"] != box["setup"] + 1:
            raise TestbenchError(f"APB transfer to {box['addr']:#06x} aimed at setup cycle {box['setup']} was set "
                                 f"up in cycle {request['cycle'] - 1}")
        if not box["write"] and request["pslverr"]:
            raise TestbenchError(f"APB read {box['addr']:#06x} answered PSLVERR")
        return request

    async def expect_fault_bits(self, *reads):
        """Read WAY_FAULT with the setup phase of each read in its cycle: (cycle, expected value, reason)."""
        boxes = [(self.aim(setup_cycle, False, WAY_FAULT), want, why) for setup_cycle, want, why in reads]
        for box, want, why in boxes:
            seen = (await self.done(box))["rdata"]
            if seen != want:
                raise TestbenchError(f"WAY_FAULT in cycle {box['setup']} reads {seen:#x}, expected {want:#x}: {why}")
            self.env.log.info("WAY_FAULT in cycle %d reads %#x: %s", box["setup"], seen, why)

    async def expect_clear(self, want, why):
        await self.expect_fault_bits((self.env.cycle + 4, want, why))

    async def expect_irq_bit(self, want, why):
        seen = await self.ways.read(IRQ_STATUS)
        if bool(seen & IRQ_FAULT) != want:
            raise TestbenchError(f"IRQ_STATUS {seen:#x} in cycle {self.env.cycle}, bit 6 expected {int(want)}: {why}")

    async def clear(self, bits):
        assert not await self.ways.write(WAY_FAULT, bits, expect=False)

    async def clear_irq(self):
        assert not await self.ways.write(IRQ_STATUS, IRQ_FAULT, expect=False)

    def check_changes(self, expected):
        """The model sorted the power-good changes of the test as the test meant them."""
        seen = [change for change in self.board.power.faults.changes if change[1] in {way for _, way, _ in expected}]
        missing = [change for change in expected if change not in seen]
        extra = [change for change in seen if change[2] in FAULT_KINDS and change not in expected]
        if missing or extra:
            raise TestbenchError(f"power-good changes sorted by the model {seen}, the test aimed at {expected}")
        self.env.log.info("power-good changes as aimed: %s", "; ".join(f"way {way} in cycle {cycle}: {kind}"
                                                                      for cycle, way, kind in expected))

    def restore_all(self):
        for way in way_list(self.power.faulty):
            self.power.restore(way)


async def start(dut, offset):
    """Environment, the way power helpers, bits 5 and 6 of IRQ_ENABLE, WAY_WAKE and read traffic."""
    env, ways, supply, stim, rng = await setup(dut, offset, watchdog=8000)
    supply.delays(rise=(1, 8), fall=(1, 8))
    assert not await ways.write(REGS["irq_enable"], IRQ_WAYS | IRQ_FAULT, expect=False)
    assert not await ways.write(REGS["way_wake"], WAKE, expect=False)
    faults = Faults(env, ways)
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 20
    return env, ways, faults, stim, rng


def reads_only(env, stim, rng, sets, tag_base):
    """Reads of a few lines per slice, more lines than ways, so that they miss too."""
    pool = traffic_pool(env, sets, tag_base)
    return Stream(env, stim, rng, pool, [0], gap=(4, 16), batch=(1, 2),
                  make=lambda: stim.burst(rng.choice(pool), False, ident=rng.randrange(8)))


def mixed(env, stim, rng, sets, tag_base):
    """Random reads, writes and partial writes."""
    return Stream(env, stim, rng, traffic_pool(env, sets, tag_base), list(range(64)), gap=(4, 16), batch=(1, 2))


async def expect_outcomes(env, stim, lines, expected):
    """Read lines and wait for those reads alone, so that traffic may go on."""
    reads = {line: env.send(index % 4, stim.full_line_read(line, ident=8 + index % 8))
             for index, line in enumerate(lines)}
    while not all(txn.done for txn in reads.values()):
        await env.cycles(4)
    for line, txn in reads.items():
        seen = final_outcome(txn)
        if seen not in expected:
            raise TestbenchError(f"read of line {line:#x} was a {seen}, expected {sorted(expected)}")


async def wait_settled(env, ways):
    await ways.wait_done(8 * env.build.sets + 64 * env.build.ways + 6000)


async def end(env, ways, faults, stream):
    faults.restore_all()
    await stream.stop()
    await env.cycles(40)
    await finish(env, ways)


@cocotb.test()
async def fall_while_on_sets_its_bit_and_clears(dut):
    env, ways, faults, stim, rng = await start(dut, 501)
    stream = mixed(env, stim, rng, (2, 7), 0x600)
    stream.start()
    await env.cycles(200)
    first, second, third, fourth = 1, 2, ways.ways - 2, ways.ways - 1

    # Drop two ways one cycle apart and read in the first cycle of the first bit
    c = env.cycle + 20
    faults.fall(first, c)
    faults.fall(second, c + 1)
    await faults.expect_fault_bits((c + 2, 1 << first, "first way set from c + 2, second not yet"),
                                   (c + 4, 1 << first | 1 << second, "both ways set"))
    await faults.expect_irq_bit(True, "two faults")

    # Clear one bit, then the interrupt
    await faults.clear(1 << first)
    await faults.expect_clear(1 << second, "first bit cleared by a write of 1")
    await faults.clear_irq()
    await faults.expect_irq_bit(False, "bit 6 cleared")

    # Clear a bit in the cycle in which a new fault sets it
    a_third = env.cycle + 30
    faults.fall(third, a_third - 1)
    write = faults.aim(a_third - 1, True, WAY_FAULT, 1 << second | 1 << third, expect=False)
    await faults.expect_fault_bits((a_third + 1, 1 << third, f"fault and clear of way {third} met in this cycle"))
    await faults.done(write)

    # Clear IRQ_STATUS bit 6 in the cycle in which a new fault sets it
    a_fourth = env.cycle + 30
    faults.fall(fourth, a_fourth - 1)
    await faults.done(faults.aim(a_fourth - 1, True, IRQ_STATUS, IRQ_FAULT, expect=False))
    await faults.expect_irq_bit(True, f"fault and clear of bit 6 met in cycle {a_fourth + 1}")
    await faults.expect_clear(1 << third | 1 << fourth, "both new faults kept")

    # Write ones with every byte strobe low, which clears nothing
    assert not await ways.write(WAY_FAULT, ways.all, strb=0, expect=False)
    await faults.expect_clear(1 << third | 1 << fourth, "a write without strobes keeps every bit")

    # Check the ways stay on, then restore the supply without a report
    states = decode_states(await ways.read(WAY_STATE), ways.ways)
    if any(state != STATE_ON for state in states):
        raise TestbenchError(f"a fault changed the way states to {states}")
    for way in (first, second, third, fourth):
        faults.restore(way, env.cycle + 10)
    await env.cycles(40)
    await faults.clear(ways.all)
    await faults.clear_irq()
    await faults.expect_clear(0, "rises while on report nothing")
    faults.check_changes([(c, first, FAULT_FALL_ON), (c + 1, second, FAULT_FALL_ON),
                          (a_third - 1, third, FAULT_FALL_ON), (a_fourth - 1, fourth, FAULT_FALL_ON)])
    await end(env, ways, faults, stream)


@cocotb.test()
async def fall_while_draining_around_drain_done(dut):
    env, ways, faults, stim, rng = await start(dut, 503)
    build = env.build
    early, at_x, after_x = build.ways - 3, build.ways - 2, build.ways - 1
    leaving = 1 << early | 1 << at_x | 1 << after_x

    # Place one dirty line per slice in a leaving way, so that the drain's done waits for its B
    dirty_set = 4 % build.sets
    assert not await ways.set_mask(0, 1 << early)
    dirty = [env.addr_for(s, dirty_set, 0x700) // LINE_BYTES for s in range(env.slices)]
    ways_of = await load_lines(env, stim, dirty, write=True)
    assert not await ways.set_mask(0, ways.all)
    if set(ways_of.values()) != {early}:
        raise TestbenchError(f"dirty lines landed in ways {ways_of}, expected way {early}")

    # Send reads only from here, so that no other write-back is in flight when the drain ends
    stream = reads_only(env, stim, rng, (1, 9), 0x680)
    stream.start()
    await env.cycles(150)
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 100000
    t = await ways.set_enable(ways.all & ~leaving)
    transition = env.scoreboard.power.transitions[-1]

    # Wait for the last op of the drain, then give every B in one chosen cycle
    # The drain is then done in the cycle after that B, X, which the faults are aimed at.
    while True:
        drain = transition.drain
        if drain is not None and not drain.open and len(drain.closed) == env.slices * build.sets:
            break
        if env.cycle - t > 8 * build.sets + 4000:
            raise TestbenchError(f"the drain of cycle {t} did not reach its last set")
        await env.cycles(8)
    for _ in range(50):
        waiting = [len(mem.bs) for mem in env.mems]
        if waiting == [1] * env.slices:
            break
        await env.cycles(8)
    else:
        raise TestbenchError(f"Bs waiting per memory port {waiting}, expected one write-back of the drain each")
    b_cycle = env.cycle + 16
    x = b_cycle + 1
    for mem in env.mems:
        mem.hold_b_until = b_cycle
    env.log.info("last drain op committed in cycle %d, every B in cycle %d, so X is %d", drain.last_commit,
                 b_cycle, x)
    faults.fall(early, x - 1)
    faults.fall(at_x, x)
    faults.fall(after_x, x + 1)
    await faults.expect_fault_bits((x + 1, 1 << early, "fall in X - 1 set from X + 1, fall in X not yet"),
                                   (x + 3, 1 << early | 1 << at_x, "fall in X set, fall in X + 1 never"))
    if transition.drain_done != x:
        raise TestbenchError(f"the model puts the drain's done in cycle {transition.drain_done}, the faults "
                             f"were aimed at X = {x}")
    await faults.clear_irq()
    await wait_settled(env, ways)
    for way in way_list(leaving):
        if transition.off.get(way) != x + 2:
            raise TestbenchError(f"way {way} off in cycle {transition.off.get(way)}, expected X + 2 = {x + 2}")
    await faults.expect_clear(1 << early | 1 << at_x, "no fault from the fall in X + 1")
    faults.check_changes([(x - 1, early, FAULT_FALL_DRAINING), (x, at_x, FAULT_FALL_DRAINING),
                          (x + 1, after_x, EXPECTED_FALL_DRAINED)])
    check_drained(env, dirty, "dirty in a way whose power-good fell in the drain")
    check_memory_holds(env, dirty, "after the drain")

    # Restore the supply and return the ways
    faults.restore_all()
    await env.cycles(20)
    await faults.clear(leaving)
    await faults.clear_irq()
    await ways.change(ways.all)
    await faults.expect_clear(0, "the return reports nothing")
    await end(env, ways, faults, stream)


@cocotb.test()
async def fall_while_waking_during_wake_count(dut):
    env, ways, faults, stim, rng = await start(dut, 505)
    build = env.build
    first, second = build.ways - 2, build.ways - 1
    joining = 1 << first | 1 << second
    stream = mixed(env, stim, rng, (3, 11), 0x640)
    stream.start()
    await ways.change(ways.all & ~joining)
    await env.cycles(100)

    # Hold power-good low until a chosen cycle, so that P is known
    for way in (first, second):
        env.power.hold(way, 0)
    await ways.set_enable(ways.all)
    await env.cycles(40)
    if not all(env.power.switches[way].good for way in (first, second)):
        raise TestbenchError("the supply switches of the joining ways did not turn on in 40 cycles")
    p = env.cycle + 20
    for way in (first, second):
        faults.at(p - 2, lambda cycle, way=way: env.power.release(way))
    faults.fall(first, p + 1)
    faults.fall(second, p + 2)
    await faults.expect_fault_bits((p + 3, 1 << first, "fall in P + 1 set from P + 3, fall in P + 2 not yet"),
                                   (p + 5, joining, "both falls while waking out of shutdown"))
    await faults.clear_irq()

    # Check that the ways go on at P + 1 + WAKE all the same
    transition = env.scoreboard.power.transitions[-1]
    await env.cycles(p + WAKE + 10 - env.cycle)
    states = decode_states(await ways.read(WAY_STATE), ways.ways)
    env.log.info("cycle %d: way states %s", env.cycle, "".join(STATE_LETTERS[state] for state in states))
    if [states[first], states[second]] != [STATE_ON, STATE_ON]:
        raise TestbenchError(f"ways {first} and {second} not on after P + 1 + WAKE with power-good low: {states}")
    if transition.power_good.get(first) != p or transition.on.get(first) != p + 1 + WAKE:
        raise TestbenchError(f"the model has P {transition.power_good.get(first)} and on "
                             f"{transition.on.get(first)}, the test aimed at P = {p}")
    faults.restore_all()
    await wait_settled(env, ways)
    faults.check_changes([(p, first, EXPECTED_RISE_WAKING), (p + 1, first, FAULT_FALL_WAKING),
                          (p, second, EXPECTED_RISE_WAKING), (p + 2, second, FAULT_FALL_WAKING)])
    await faults.clear(joining)
    await faults.expect_clear(0, "bits cleared, the supply back while on")
    await end(env, ways, faults, stream)


@cocotb.test()
async def rise_while_off_and_join_with_power_good_high(dut):
    env, ways, faults, stim, rng = await start(dut, 507)
    build = env.build
    first, second = build.ways - 2, build.ways - 1
    off = 1 << first | 1 << second
    stream = mixed(env, stim, rng, (5, 12), 0x620)
    stream.start()
    await ways.change(ways.all & ~off)

    # Raise two ways one cycle apart while off, then drop them again
    c = env.cycle + 20
    faults.rise(first, c)
    faults.rise(second, c + 1)
    await faults.expect_fault_bits((c + 2, 1 << first, "first rise set from c + 2, second not yet"),
                                   (c + 4, off, "both rises while off"))
    states = decode_states(await ways.read(WAY_STATE), ways.ways)
    if [states[first], states[second]] != [STATE_OFF, STATE_OFF]:
        raise TestbenchError(f"a rise while off changed the way states to {states}")
    fall = env.cycle + 10
    faults.restore(first, fall)
    faults.restore(second, fall)
    await env.cycles(20)
    await faults.clear(off)
    await faults.clear_irq()
    await faults.expect_clear(0, "falls while off report nothing")

    # Join with power-good rising in cycle t (a fault) and in t + 1 (the way's P)
    t = env.cycle + 30
    faults.rise(first, t)
    faults.rise(second, t + 1)
    write = faults.aim(t - 1, True, WAY_ENABLE, ways.all, expect=False)
    await faults.expect_fault_bits((t + 1, 0, "rise in t not yet"), (t + 3, 1 << first, "rise in t set, rise in t + 1 never"))
    await faults.done(write)
    await faults.clear_irq()
    transition = env.scoreboard.power.transitions[-1]
    await env.cycles(40)
    faults.restore_all()
    await wait_settled(env, ways)
    for way in (first, second):
        if transition.power_good.get(way) != t + 1:
            raise TestbenchError(f"way {way}: P {transition.power_good.get(way)}, expected t + 1 = {t + 1}")
    await faults.expect_clear(1 << first, "the rise in t + 1 reports nothing")
    faults.check_changes([(c, first, FAULT_RISE_OFF), (c + 1, second, FAULT_RISE_OFF),
                          (t, first, FAULT_RISE_OFF), (t + 1, second, EXPECTED_RISE_WAKING)])
    await faults.clear(off)
    await end(env, ways, faults, stream)


@cocotb.test()
async def recovery_after_fall_while_on(dut):
    env, ways, faults, stim, rng = await start(dut, 509)
    build = env.build
    failed = build.ways - 1
    bit = 1 << failed

    # Load dirty and clean lines into the way whose supply will fail
    assert not await ways.set_mask(0, bit)
    dirty = [env.addr_for(s, set_index, 0x720) // LINE_BYTES for s in range(env.slices) for set_index in (6, 8)]
    clean = [env.addr_for(s, set_index, 0x720) // LINE_BYTES for s in range(env.slices) for set_index in (10, 13)]
    placed = await load_lines(env, stim, dirty, write=True)
    placed.update(await load_lines(env, stim, clean, write=False))
    assert not await ways.set_mask(0, ways.all)
    if set(placed.values()) != {failed}:
        raise TestbenchError(f"lines landed in ways {sorted(set(placed.values()))}, expected way {failed}")
    stream = mixed(env, stim, rng, (3, 15), 0x660)
    stream.start()
    await env.cycles(100)

    # Fail the supply while the way is on and hit its lines
    c = env.cycle + 20
    faults.fall(failed, c)
    await faults.expect_fault_bits((c + 1, 0, "the cycle before c + 2"), (c + 3, bit, "set from c + 2"))
    await expect_outcomes(env, stim, clean, {"hit"})
    await faults.clear_irq()

    # Take the way out: its drain writes back what the RAMs return, and it is off in X + 2
    t = await ways.set_enable(ways.all & ~bit)
    transition = env.scoreboard.power.transitions[-1]
    await wait_settled(env, ways)
    x = transition.drain_done
    if x is None or transition.off.get(failed) != x + 2:
        raise TestbenchError(f"way {failed} off in cycle {transition.off.get(failed)} with X {x}, expected X + 2")
    env.log.info("WAY_ENABLE in cycle %d, X %d, way %d off in %d", t, x, failed, x + 2)
    await stream.stop()
    await settle(env)
    await env.drain_memory()
    check_drained(env, dirty, "dirty in the way whose supply failed")
    check_memory_holds(env, dirty, "after the drain of the failed way")

    # Clear the bit, restore the supply and let the way join again with every line invalid
    await faults.clear(bit)
    await faults.expect_clear(0, "cleared after the way is off")
    faults.restore(failed)
    await env.cycles(20)
    await ways.change(ways.all)
    await read_back(env, stim, dirty + clean, {"miss_mem", "miss_wbuf"})
    assert not await ways.set_mask(0, bit)
    fresh = [env.addr_for(s, 6, 0x740) // LINE_BYTES for s in range(env.slices)]
    placed = await load_lines(env, stim, fresh, write=False)
    assert not await ways.set_mask(0, ways.all)
    if set(placed.values()) != {failed}:
        raise TestbenchError(f"misses after the wake took ways {sorted(set(placed.values()))}, expected {failed}")
    faults.check_changes([(c, failed, FAULT_FALL_ON)])
    await faults.expect_clear(0, "recovery reports nothing")
    await settle(env)
    check_model_memory(env)
    await end(env, ways, faults, stream)


@cocotb.test()
async def reset_clears_faults_and_reports_nothing(dut):
    env, ways, faults, stim, rng = await start(dut, 511)
    build = env.build
    through, inside = build.ways - 1, build.ways - 2

    # Set a fault before the reset
    c = env.cycle + 20
    faults.fall(through, c)
    await faults.expect_fault_bits((c + 2, 1 << through, "fault before the reset"))

    # Hold one way's power-good low through the reset up to cycle 40, another's in the reset only
    faults.fall(inside, env.cycle + 3)
    await env.cycles(2)

    def released():
        faults.power.restore(inside)
        faults.power.restore(through, 38)
        ways.forget()

    await env.reset(cycles=8, wait_init=True, on_release=released)
    for name, addr, want in (("WAY_FAULT", WAY_FAULT, 0), ("IRQ_STATUS", IRQ_STATUS, 0)):
        seen = await ways.read(addr)
        if seen != want:
            raise TestbenchError(f"{name} reads {seen:#x} after the reset, expected {want:#x}")
    power = env.scoreboard.power
    if power.transitions[0].power_good.get(through) != 40:
        raise TestbenchError(f"way {through}: P {power.transitions[0].power_good.get(through)} after the reset, "
                             f"expected 40")
    faults.check_changes([(40, through, EXPECTED_RISE_WAKING)])

    # Check a fault after the reset
    assert not await ways.write(REGS["irq_enable"], IRQ_WAYS | IRQ_FAULT, expect=False)
    c = env.cycle + 20
    faults.fall(inside, c)
    await faults.expect_fault_bits((c + 2, 1 << inside, "fault after the reset"))
    faults.restore_all()
    await env.cycles(20)
    await faults.clear(1 << inside)
    await faults.clear_irq()
    await finish(env, ways)
