"""Edge cycles and cases of the specification."""

from collections import defaultdict

import cocotb

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES
from llc_env import LlcEnv, Registers
from model_power import (
    EXPECTED_RISE_WAKING,
    FAULT_FALL_DRAINING,
    FAULT_FALL_ON,
    FAULT_FALL_WAKING,
    IGNORED_RISE,
    STATE_DRAINING,
    STATE_WAKING,
)
from model_registers import REG_SLICE_STATUS_BASE, REG_THRESH_INIT, REG_THRESH_SCOPE
from top_cost import Misses
from top_wayfault import WAKE, end, reads_only, start, wait_settled
from top_waypower import STATE_LETTERS, WAY_STATE, decode_states, load_lines

PERIOD_LOG2 = 4
PERIOD = 1 << PERIOD_LOG2
THRESH_MASK = 0xFFFF


class Aimed:
    """APB transfers whose setup phase falls in a chosen cycle, each checked by the scoreboard."""

    def __init__(self, env):
        self.env = env
        self.board = env.scoreboard
        self.due = defaultdict(list)
        env.cycle_hooks.append(self._run)

    def _run(self, cycle):
        for request in self.due.pop(cycle, ()):
            submitted = self.env.apb.submit(request["write"], request["addr"], request["data"])
            submitted["on_done"] = self.env._write_done if request["write"] else self._read_done
            request["apb"] = submitted

    def _read_done(self, request):
        predicted, bits = self.board.reg_read_bits(request["cycle"], request["addr"])
        if (predicted ^ request["rdata"]) & bits:
            request["mismatch"] = (f"APB read {request['addr']:#06x} in cycle {request['cycle']}: "
                                   f"{request['rdata']:#x}, the model expects {predicted:#x} in the bits {bits:#x}")

    def at(self, setup, write, addr, data=0):
        if setup <= self.env.cycle:
            raise TestbenchError(f"a transfer aimed at setup cycle {setup} comes in cycle {self.env.cycle}")
        request = {"setup": setup, "write": write, "addr": addr, "data": data}
        self.due[setup].append(request)
        return request

    async def done(self, request):
        while "apb" not in request:
            await self.env.cycles(1)
        submitted = request["apb"]
        await self.env._apb_wait(submitted)
        if submitted["cycle"] != request["setup"] + 1:
            raise TestbenchError(f"APB transfer to {request['addr']:#06x} aimed at setup cycle {request['setup']} "
                                 f"was set up in cycle {submitted['cycle'] - 1}")
        if submitted.get("mismatch"):
            raise TestbenchError(submitted["mismatch"])
        if submitted["pslverr"]:
            raise TestbenchError(f"APB transfer to {request['addr']:#06x} answered PSLVERR")
        return submitted["rdata"]


async def status_around(env, aimed, addr, data, s, reads):
    """Write a register and read SLICE_STATUS[s] at offsets from the write's effect cycle.

    reads: (offset, expected threshold, reason). Returns the effect cycle.
    """
    setup = env.cycle + 10
    effect = setup + 3
    write = aimed.at(setup, True, addr, data)
    boxes = [(aimed.at(effect + offset, False, REG_SLICE_STATUS_BASE + 4 * s), offset, want, why)
             for offset, want, why in reads]
    await aimed.done(write)
    for box, offset, want, why in boxes:
        seen = await aimed.done(box) & THRESH_MASK
        place = f"e{offset:+d}" if offset else "e"
        if seen != want:
            raise TestbenchError(f"write {addr:#06x} = {data} with effect cycle {effect}: SLICE_STATUS[{s}] set "
                                 f"up in {place} shows threshold {seen}, expected {want} ({why})")
        env.log.info("write %#x = %d, effect cycle %d: SLICE_STATUS[%d] set up in %s shows %d (%s)", addr, data,
                     effect, s, place, seen, why)
    return effect


async def expect_threshold(env, regs, s, want, why):
    seen = (await regs.slice_status(s))["thresh"]
    if seen != want:
        raise TestbenchError(f"slice {s} threshold {seen}, expected {want}: {why}")
    env.log.info("slice %d threshold %d: %s", s, seen, why)


async def cost_setup(dut, band):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    regs = Registers(env)

    # Freeze the issued counts, so that every core read miss is high cost
    for core in range(32):
        env.cores.configure(core, rate=0.0)
    assert not await regs.write("period", PERIOD_LOG2)
    assert not await regs.set_band(*band)
    for mem in env.mems:
        mem.read_latency = 60
    return env, regs


@cocotb.test()
async def rises_while_on_draining_or_waking_are_ignored(dut):
    env, ways, faults, stim, rng = await start(dut, 521)
    build = env.build
    steady, leaving = 1, build.ways - 1
    bit = 1 << leaving
    changes = []

    # Place one dirty line per slice in the leaving way, so that its drain waits for the held B
    dirty_set = 4 % build.sets
    assert not await ways.set_mask(0, bit)
    dirty = [env.addr_for(s, dirty_set, 0x700) // LINE_BYTES for s in range(env.slices)]
    placed = await load_lines(env, stim, dirty, write=True)
    assert not await ways.set_mask(0, ways.all)
    if set(placed.values()) != {leaving}:
        raise TestbenchError(f"dirty lines landed in ways {placed}, expected way {leaving}")
    stream = reads_only(env, stim, rng, (1, 9), 0x680)
    stream.start()
    await env.cycles(100)

    async def fault_then_ignored_rise(way, fall, kind, rise, state):
        """A fault that is cleared, then a rise that must set nothing."""
        await faults.expect_fault_bits((fall + 2, 1 << way, f"{kind} in cycle {fall}"))
        await faults.clear(1 << way)
        await faults.clear_irq()
        await faults.expect_fault_bits((rise - 1, 0, "bit cleared before the rise"),
                                       (rise + 2, 0, f"rise in cycle {rise} while {state}"),
                                       (rise + 5, 0, f"rise in cycle {rise} while {state}"))
        await faults.expect_irq_bit(False, f"rise in cycle {rise} while {state}")
        changes.extend([(fall, way, kind), (rise, way, IGNORED_RISE)])

    # Drop and restore power-good of a way that is on
    fall = env.cycle + 20
    faults.fall(steady, fall)
    rise = fall + 40
    faults.restore(steady, rise)
    await fault_then_ignored_rise(steady, fall, FAULT_FALL_ON, rise, "on")

    # Do the same while the way drains, with every B held so that the drain cannot end
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 100000
    await ways.set_enable(ways.all & ~bit)
    drain = env.scoreboard.power.transitions[-1]
    fall = env.cycle + 20
    faults.fall(leaving, fall)
    rise = fall + 40
    faults.restore(leaving, rise)
    await fault_then_ignored_rise(leaving, fall, FAULT_FALL_DRAINING, rise, "draining")
    states = decode_states(await ways.read(WAY_STATE), ways.ways)
    if states[leaving] != STATE_DRAINING or drain.drain_done is not None:
        raise TestbenchError(f"way {leaving} is {STATE_LETTERS[states[leaving]]} with drain done "
                             f"{drain.drain_done}, expected draining with the drain open")
    for mem in env.mems:
        mem.hold_b_until = env.cycle
    await wait_settled(env, ways)
    if drain.off.get(leaving) is None:
        raise TestbenchError(f"way {leaving} not off after its drain")

    # Wake the way with power-good held low up to a chosen P, drop it in P + 2 and raise it while waking
    env.power.hold(leaving, 0)
    await ways.set_enable(ways.all)
    wake = env.scoreboard.power.transitions[-1]
    await env.cycles(40)
    if not env.power.switches[leaving].good:
        raise TestbenchError(f"the supply switch of way {leaving} did not turn on in 40 cycles")
    p = env.cycle + 20
    faults.at(p - 2, lambda cycle: env.power.release(leaving))
    faults.fall(leaving, p + 2)
    rise = p + 24
    faults.restore(leaving, rise)
    await fault_then_ignored_rise(leaving, p + 2, FAULT_FALL_WAKING, rise, "waking")
    states = decode_states(await ways.read(WAY_STATE), ways.ways)
    if states[leaving] != STATE_WAKING:
        raise TestbenchError(f"way {leaving} is {STATE_LETTERS[states[leaving]]} in cycle {env.cycle}, "
                             f"expected waking until P + 1 + WAKE = {p + 1 + WAKE}")
    if wake.power_good.get(leaving) != p or wake.on.get(leaving) != p + 1 + WAKE:
        raise TestbenchError(f"the model has P {wake.power_good.get(leaving)} and on {wake.on.get(leaving)}, "
                             f"the test aimed at P = {p}")
    await wait_settled(env, ways)
    changes.append((p, leaving, EXPECTED_RISE_WAKING))
    faults.check_changes(sorted(changes))
    await end(env, ways, faults, stream)


@cocotb.test()
async def slice_status_shows_a_load_from_the_cycle_after_its_effect(dut):
    env, regs = await cost_setup(dut, band=(1, 4))
    aimed = Aimed(env)
    last = env.slices - 1
    misses = Misses(env, 0, 0x1800000)

    # Load THRESH_INIT and read in the effect cycle e, then in e + 2
    await status_around(env, aimed, REG_THRESH_INIT, 300, last,
                        [(0, 128, "old value in the effect cycle"), (2, 300, "new value")])

    # Load again and read in e - 1, then in e + 1
    await status_around(env, aimed, REG_THRESH_INIT, 500, last,
                        [(-1, 300, "old value before the effect cycle"), (1, 500, "new value in e + 1")])

    # Step the threshold of slice 0 down, then restart with a THRESH_SCOPE write of the same scope
    await misses.run(PERIOD)
    await expect_threshold(env, regs, 0, 492, "one period of high-cost misses")
    await status_around(env, aimed, REG_THRESH_SCOPE, 0, 0,
                        [(0, 492, "stepped value in the effect cycle"), (2, 500, "THRESH_INIT after the restart")])
    await misses.run(PERIOD)
    await expect_threshold(env, regs, 0, 492, "a period after the restart")
    await status_around(env, aimed, REG_THRESH_SCOPE, 0, 0,
                        [(-1, 492, "stepped value before the effect cycle"),
                         (1, 500, "THRESH_INIT in e + 1")])
    await env.end()


@cocotb.test()
async def period_end_inside_the_band_stores_the_live_threshold(dut):
    env, regs = await cost_setup(dut, band=(0, PERIOD))
    misses = Misses(env, 0, 0x1900000)
    others = range(1, env.slices)

    # Hold T below the lower limit, and check that the limits alone do not move it
    assert not await regs.write("thresh_init", 100)
    assert not await regs.set_limits(300, 1024)
    await expect_threshold(env, regs, 0, 300, "T of 100 clamped to the lower limit")
    assert not await regs.set_limits(16, 1024)
    await expect_threshold(env, regs, 0, 100, "limits widened before any period end")
    assert not await regs.set_limits(300, 1024)

    # End a period inside the band, then widen the limits
    await misses.run(PERIOD)
    await env.cycles(8)
    assert not await regs.set_limits(16, 1024)
    await expect_threshold(env, regs, 0, 300, "a period end inside the band stored the live threshold")
    for s in others:
        await expect_threshold(env, regs, s, 100, "no period end in this slice")

    # Hold T above the upper limit and repeat
    assert not await regs.write("thresh_init", 2000)
    await expect_threshold(env, regs, 0, 1024, "T of 2000 clamped to the upper limit")
    assert not await regs.set_limits(16, 4000)
    await expect_threshold(env, regs, 0, 2000, "limits widened before any period end")
    assert not await regs.set_limits(16, 1024)
    await misses.run(PERIOD)
    await env.cycles(8)
    assert not await regs.set_limits(16, 4000)
    await expect_threshold(env, regs, 0, 1024, "a period end inside the band stored the live threshold")
    for s in others:
        await expect_threshold(env, regs, s, 2000, "no period end in this slice")
    await env.end()
