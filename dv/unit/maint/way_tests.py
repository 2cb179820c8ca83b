"""Way power registers and the engine's drain against the controller and slice stand-ins."""

import cocotb

from maint_env import (
    FILTER_WAYS,
    INIT_STATUS,
    IRQ_ENABLE,
    IRQ_MAINT_DONE,
    IRQ_STATUS,
    IRQ_WAY_DONE,
    IRQ_WAY_FAULT,
    MAINT_CMD,
    MAINT_STATUS,
    MAX_WAYS,
    OPS,
    SCOPE_ALL,
    WAY_ENABLE,
    WAY_FAULT,
    WAY_MASK_BASE,
    WAY_POWER,
    WAY_STATE,
    WAY_STATUS,
    WAY_WAKE,
    MaintEnv,
    WatchdogError,
    command,
    read_cfg,
)

WAKE_RESET = 64


def implemented(env):
    return (1 << env.ways) - 1


def way_mask(part):
    return WAY_MASK_BASE + 4 * part


def some_ways(env, count):
    return sum(1 << way for way in env.rng.sample(range(env.ways), count))


async def wait_transition(env, limit=20000):
    """Wait until the stand-in has completed the last transition and return its record."""
    for _ in range(limit):
        if env.controller.transitions and env.controller.current is None:
            return env.controller.transitions[-1]
        await env.cycles(1)
    raise WatchdogError(f"way power transition not complete after {limit} cycles")


async def start_transition(env, value, strb=0xF):
    """Write WAY_ENABLE, expect it accepted and return the access cycle."""
    request = await env.wait_request(env.submit(True, WAY_ENABLE, value, strb))
    assert not request["pslverr"], f"WAY_ENABLE write of {value:#x} refused"
    return request["cycle"]


def rows_between(env, first, last):
    return [row for row in env.history if first <= row["cycle"] <= last]


async def check_refused(env, addr, value, why, strb=0xF):
    """A refused write answers PSLVERR and leaves every way power register and the stand-in alone."""
    before = [await env.read(register) for register in (WAY_ENABLE, WAY_STATUS, WAY_WAKE, MAINT_CMD)]
    transitions = len(env.controller.transitions)
    assert await env.write(addr, value, strb), f"write of {value:#x} to {addr:#x} accepted ({why})"
    await env.cycles(2)
    after = [await env.read(register) for register in (WAY_ENABLE, WAY_STATUS, WAY_WAKE, MAINT_CMD)]
    assert after == before, f"refused write ({why}) changed the registers from {before} to {after}"
    assert len(env.controller.transitions) == transitions, f"refused write ({why}) started a transition"
    env.log.info("refused: %s", why)


def check_drain(env, record, leaving):
    """The drain walks every set of every slice for the leaving ways and ends by the engine's done rule."""
    t = record["t"]
    assert record["drain_done"], f"no drain done after the write in cycle {t}"
    assert len(record["drain_done"]) == 1, f"drain done in cycles {record['drain_done']}"
    done = record["drain_done"][0]
    cfg = read_cfg(env.dut)
    assert (cfg["op"], cfg["filter"], cfg["ways"]) == (OPS["clean_inv"], FILTER_WAYS, leaving), (
        f"drain settings {cfg}, expected clean-invalidate of ways {leaving:#x}")
    env.check_set_walk(t)
    env.check_done_rule(t, done + 1, level="active")
    rows = {row["cycle"]: row for row in env.history}
    assert not rows[t + 1]["active"], "engine running in the cycle of the drain start"
    assert rows[t + 2]["active"] and not rows[done + 1]["active"], "engine not running from t + 2 to the drain done"
    for row in rows_between(env, t, record["done"] + 1):
        assert not row["busy"], f"MAINT_STATUS.BUSY high in cycle {row['cycle']} during a drain"
        assert not row["maint_done_before"], f"software done in cycle {row['cycle'] - 1} during a drain"
    env.log.info("drain of ways %#x: write in %d, drain done in %d, complete in %d", leaving, t, done,
                 record["done"])


@cocotb.test()
async def drain_walks_leaving_ways(dut):
    env = MaintEnv(dut, seed=21, agains=[0, 0, 1, 2], replay=0.2)
    await env.start()
    full = implemented(env)
    assert not await env.write(IRQ_ENABLE, IRQ_WAY_DONE | IRQ_MAINT_DONE)

    # Shrink, then read the status in the very next transfers
    leaving = some_ways(env, max(1, env.ways // 4))
    value = full & ~leaving
    write = env.submit(True, WAY_ENABLE, value)
    status = env.submit(False, WAY_STATUS)
    enable = env.submit(False, WAY_ENABLE)
    await env.wait_request(enable)
    assert not write["pslverr"], "shrinking write refused"
    assert status["rdata"] == 0x1, f"WAY_STATUS reads {status['rdata']:#x} in the next transfer"
    assert enable["rdata"] == value, f"WAY_ENABLE reads {enable['rdata']:#x} after writing {value:#x}"

    # Walk and complete, with no software status
    record = await wait_transition(env)
    assert record["t"] == write["cycle"], f"way_start in cycle {record['t']}, access in {write['cycle']}"
    assert record["value"] == value
    check_drain(env, record, leaving)
    assert await env.read(WAY_STATUS) == 0x2
    assert await env.read(MAINT_STATUS) == 0, "the drain left MAINT_STATUS set"
    irq = await env.read(IRQ_STATUS)
    assert irq & IRQ_WAY_DONE and not irq & IRQ_MAINT_DONE, f"IRQ_STATUS {irq:#x} after a drain"
    assert int(dut.irq.value) == 1

    # Grow back, which runs no drain
    assert not await env.write(IRQ_STATUS, IRQ_WAY_DONE)
    t = await start_transition(env, full)
    record = await wait_transition(env)
    assert not record["drain_done"] and not any(env.takes_since(t).values()), "joining ways started a drain"
    assert await env.read(WAY_STATUS) == 0x2 and await env.read(IRQ_STATUS) == IRQ_WAY_DONE
    env.check()


@cocotb.test()
async def drains_under_traffic(dut):
    env = MaintEnv(dut, seed=22, agains=[0, 1, 2, 3], replay=0.3, write_back=0.6, wb_hold=(5, 120), traffic=0.1)
    await env.start()
    full = implemented(env)

    # Random transitions, with a software walk after each
    for index, kind in enumerate(("shrink", "mixed", "grow", "same", "shrink", "shrink", "mixed", "grow")):
        on = env.controller.on
        on_ways = [way for way in range(env.ways) if on >> way & 1]
        off_ways = [way for way in range(env.ways) if not on >> way & 1]
        value = on
        if kind in ("shrink", "mixed") and len(on_ways) > 1:
            value &= ~(1 << env.rng.choice(on_ways))
        if kind == "mixed" and off_ways:
            value |= 1 << env.rng.choice(off_ways)
        if kind == "grow":
            value = full
        leaving = on & ~value
        t = await start_transition(env, value)
        record = await wait_transition(env)
        if leaving:
            check_drain(env, record, leaving)
        else:
            assert not record["drain_done"], f"{kind} transition without leaving ways drained"
        if value == on:
            assert record["done"] == t + 1, f"unchanged ways completed in {record['done']}, write in {t}"
        start, done = await env.run_operation(command("clean", SCOPE_ALL))
        env.check_set_walk(start)
        env.check_done_rule(start, done)
        env.log.info("transition %d (%s) from %#x to %#x, then a software walk", index, kind, on, value)
    env.check()


@cocotb.test()
async def way_enable_refusals(dut):
    env = MaintEnv(dut, seed=23, write_back=0.5, wb_hold=(20, 80))
    await env.start()
    full = implemented(env)

    # No way of the build
    await check_refused(env, WAY_ENABLE, 0, "no way")
    await check_refused(env, WAY_ENABLE, 0xFFFF_FFFF & ~full, "only ways above the build")
    await check_refused(env, WAY_ENABLE, 0, "no way by merged strobes", strb=0x3)

    # Strobes merge with the held value, so a write with none repeats it
    t = await start_transition(env, 0, strb=0)
    record = await wait_transition(env)
    assert record["value"] == full and record["done"] == t + 1

    # A partition that would keep no way on before and after
    part = env.parts - 1
    kept = env.rng.randrange(env.ways)
    assert not await env.write(way_mask(part), 1 << kept)
    await check_refused(env, WAY_ENABLE, full & ~(1 << kept), "partition without a stable way")
    if env.ways > 1:
        other = (kept + 1) % env.ways
        await start_transition(env, full & ~(1 << other))
        await wait_transition(env)
        await start_transition(env, full)
        await wait_transition(env)
    assert not await env.write(way_mask(part), full)

    # A transition is busy, also in the transfer right after the write
    env.controller.hold = True
    leaving = some_ways(env, 1)
    first = env.submit(True, WAY_ENABLE, full & ~leaving)
    second = env.submit(True, WAY_ENABLE, full)
    await env.wait_request(second)
    assert not first["pslverr"] and second["pslverr"], "WAY_ENABLE write in the next transfer accepted"
    await env.cycles(5)
    await check_refused(env, WAY_ENABLE, full, "transition busy")
    env.controller.hold = False
    env.controller.release(env.cycle + 1)
    await wait_transition(env)

    # A maintenance operation is busy, slowed so that it outlasts the checks
    env.settings["ready"] = 0.05
    request = await env.wait_request(env.submit(True, MAINT_CMD, command("clean", SCOPE_ALL)))
    assert not request["pslverr"]
    await check_refused(env, WAY_ENABLE, full, "maintenance busy")
    assert int(dut.maint_busy.value), "operation finished before the refusal was checked"
    env.settings["ready"] = 0.7
    await env.wait_idle(request["cycle"])

    # INIT_STATUS bit 0 is clear, from a slice or from the ways
    dut.init_done.value = (1 << env.slices) - 2
    await env.cycles(3)
    await check_refused(env, WAY_ENABLE, full, "a slice not initialized")
    dut.init_done.value = (1 << env.slices) - 1
    dut.ways_ready.value = 0
    await env.cycles(3)
    assert await env.read(INIT_STATUS) & 0x3 == 0
    await check_refused(env, WAY_ENABLE, full, "ways not ready")
    dut.ways_ready.value = 1
    await env.cycles(3)
    t = await start_transition(env, full)
    await wait_transition(env)
    env.check()


@cocotb.test()
async def mask_and_maintenance_during_transition(dut):
    env = MaintEnv(dut, seed=24)
    await env.start()
    full = implemented(env)
    part = env.rng.randrange(env.parts)
    leaving = env.rng.randrange(env.ways)
    other = (leaving + 1) % env.ways

    # A draining way is no longer on for the mask check, from the next transfer
    write = env.submit(True, WAY_ENABLE, full & ~(1 << leaving))
    mask_alone = env.submit(True, way_mask(part), 1 << leaving)
    maint = env.submit(True, MAINT_CMD, command("clean", SCOPE_ALL))
    mask_pair = env.submit(True, way_mask(part), 1 << leaving | 1 << other)
    await env.wait_request(mask_pair)
    assert not write["pslverr"]
    assert mask_alone["pslverr"], "mask of a draining way alone accepted"
    assert maint["pslverr"], "maintenance start during a transition accepted"
    assert not mask_pair["pslverr"], "mask with a way that stays on refused"
    await wait_transition(env)
    assert await env.read(way_mask(part)) == 1 << leaving | 1 << other
    assert await env.read(MAINT_STATUS) == 0 and await env.read(MAINT_CMD) == 0

    # An off way is not on either
    await check_refused(env, way_mask(part), 1 << leaving, "mask of an off way")
    start, done = await env.run_operation(command("clean", SCOPE_ALL))
    env.check_set_walk(start)

    # A waking way is not on until the transition completes
    env.controller.hold = True
    write = env.submit(True, WAY_ENABLE, full)
    mask_alone = env.submit(True, way_mask(part), 1 << leaving)
    await env.wait_request(mask_alone)
    assert not write["pslverr"] and mask_alone["pslverr"], "mask of a waking way alone accepted"
    await env.cycles(20)
    await check_refused(env, MAINT_CMD, command("clean", SCOPE_ALL), "maintenance while ways wake")
    env.controller.hold = False
    env.controller.release(env.cycle + 1)
    await wait_transition(env)
    assert not await env.write(way_mask(part), 1 << leaving), "mask of a woken way refused"
    assert not await env.write(way_mask(part), full)
    env.check()


@cocotb.test()
async def status_follows_the_transition(dut):
    env = MaintEnv(dut, seed=25, write_back=0.5)
    await env.start()
    full = implemented(env)
    assert not await env.write(IRQ_ENABLE, IRQ_WAY_DONE)

    # Read WAY_STATUS and IRQ_STATUS back to back through shrinking and growing transitions
    for value in (full & ~some_ways(env, 1), full, full):
        count = len(env.controller.transitions)
        write = env.submit(True, WAY_ENABLE, value)
        reads = []
        for _ in range(5000):
            reads.append(env.submit(False, WAY_STATUS))
            reads.append(env.submit(False, IRQ_STATUS))
            await env.wait_request(reads[-1])
            transitions = env.controller.transitions
            if len(transitions) > count and transitions[-1]["done"] is not None and \
                    reads[-1]["cycle"] > transitions[-1]["done"] + 4:
                break
        else:
            raise WatchdogError(f"way power transition after the write in cycle {write['cycle']} not complete")
        record = env.controller.transitions[-1]
        t, complete = write["cycle"], record["done"]
        assert record["t"] == t
        for read in reads:
            setup = read["cycle"] - 1
            if read["addr"] == WAY_STATUS:
                expected = (0x1 if t + 1 <= setup <= complete else 0) | (0x2 if setup >= complete + 1 else 0)
            else:
                expected = IRQ_WAY_DONE if setup >= complete + 1 else 0
            assert read["rdata"] == expected, (
                f"{read['addr']:#x} read with setup in {setup} gives {read['rdata']:#x}, expected {expected:#x} "
                f"for a write in {t} that completed in {complete}")
        assert not await env.write(IRQ_STATUS, IRQ_WAY_DONE)
        env.log.info("status of %d reads matches a transition from %d to %d", len(reads), t, complete)

    # DONE stays set when a W1C meets the completion, and only an accepted write clears it otherwise
    env.controller.hold = True
    await start_transition(env, full)
    assert await env.read(WAY_STATUS) == 0x1
    assert not await env.write(WAY_STATUS, 0x3), "WAY_STATUS write refused"
    assert await env.read(WAY_STATUS) == 0x1, "a write changed BUSY"
    clear = env.submit(True, WAY_STATUS, 0x2)
    env.controller.release_with = clear
    await env.wait_request(clear)
    assert env.controller.current is None and env.controller.transitions[-1]["done"] == clear["cycle"]
    assert await env.read(WAY_STATUS) == 0x2, "DONE lost to a clear in its completion cycle"
    assert await env.read(IRQ_STATUS) == IRQ_WAY_DONE
    env.controller.hold = False
    assert not await env.write(WAY_STATUS, 0x2)
    assert await env.read(WAY_STATUS) == 0
    assert not await env.write(WAY_STATUS, 0x1)
    await start_transition(env, full)
    await wait_transition(env)
    assert await env.read(WAY_STATUS) == 0x2
    write = env.submit(True, WAY_ENABLE, full)
    status = env.submit(False, WAY_STATUS)
    await env.wait_request(status)
    assert status["rdata"] == 0x1, f"an accepted WAY_ENABLE write left WAY_STATUS at {status['rdata']:#x}"
    await wait_transition(env)
    env.check()


@cocotb.test()
async def registers_read_back(dut):
    env = MaintEnv(dut, seed=26)
    await env.start()
    full = implemented(env)

    # Reset values
    assert await env.read(WAY_ENABLE) == full
    assert await env.read(WAY_STATUS) == 0
    assert await env.read(WAY_WAKE) == WAKE_RESET and int(dut.way_wake.value) == WAKE_RESET
    slices = ((1 << env.slices) - 1) << 8
    assert await env.read(INIT_STATUS) == slices | 0x3

    # State and power bits of the build's ways only
    state = int(dut.way_state.value)
    request, good = int(dut.way_power_req.value), int(dut.way_power_good.value)
    assert await env.read(WAY_STATE) == state & ((1 << (2 * env.ways)) - 1)
    assert await env.read(WAY_POWER) == (good & full) << 16 | (request & full)
    for trial in range(4):
        state = env.rng.getrandbits(2 * MAX_WAYS)
        request, good = env.rng.getrandbits(MAX_WAYS), env.rng.getrandbits(MAX_WAYS)
        env.controller.override = (state, request, good)
        await env.cycles(2)
        assert await env.read(WAY_STATE) == state & ((1 << (2 * env.ways)) - 1), f"WAY_STATE, trial {trial}"
        assert await env.read(WAY_POWER) == (good & full) << 16 | (request & full), f"WAY_POWER, trial {trial}"
    env.controller.override = None

    # Read-only and unmapped offsets
    await check_refused(env, WAY_STATE, 0, "WAY_STATE is read-only")
    await check_refused(env, WAY_POWER, 0, "WAY_POWER is read-only")
    for addr in (0x198, 0x19C, 0x181, 0x195):
        assert (await env.wait_request(env.submit(False, addr)))["pslverr"], f"read of {addr:#x} accepted"
        assert await env.write(addr, 0), f"write of {addr:#x} accepted"

    # WAY_WAKE holds 16 bits, merged by the strobes, and drives the controller
    assert not await env.write(WAY_WAKE, 0x1234_ABCD)
    assert await env.read(WAY_WAKE) == 0xABCD and int(dut.way_wake.value) == 0xABCD
    assert not await env.write(WAY_WAKE, 0x0000_5500, strb=0x2)
    assert await env.read(WAY_WAKE) == 0x55CD and int(dut.way_wake.value) == 0x55CD
    assert not await env.write(WAY_WAKE, 0)
    assert await env.read(WAY_WAKE) == 0

    # WAY_ENABLE keeps the build's ways only
    value = full & ~1 if env.ways > 1 else full
    await start_transition(env, value | 0xFFFF_0000)
    assert await env.read(WAY_ENABLE) == value
    await wait_transition(env)
    await start_transition(env, full)
    await wait_transition(env)

    # INIT_STATUS bit 1 follows the ways one cycle late, and bit 0 needs both
    dut.ways_ready.value = 0
    await env.cycles(2)
    assert await env.read(INIT_STATUS) == slices
    dut.init_done.value = 0
    dut.ways_ready.value = 1
    await env.cycles(2)
    assert await env.read(INIT_STATUS) == 0x2
    dut.init_done.value = (1 << env.slices) - 1
    await env.cycles(2)
    assert await env.read(INIT_STATUS) == slices | 0x3

    # Reset in mid-transition returns every way power register to its reset value
    assert not await env.write(WAY_WAKE, 7)
    assert not await env.write(IRQ_ENABLE, IRQ_WAY_DONE)
    env.controller.hold = True
    await start_transition(env, full & ~1 if env.ways > 1 else full)
    await env.cycles(env.sets // 2)
    await env.reset()
    env.history.clear()
    assert await env.read(WAY_ENABLE) == full and await env.read(WAY_STATUS) == 0
    assert await env.read(WAY_WAKE) == WAKE_RESET and await env.read(IRQ_STATUS) == 0
    assert not int(dut.maint_active.value) and int(dut.maint_valid.value) == 0, "engine running after reset"
    env.controller.hold = False
    if env.ways > 1:
        leaving = some_ways(env, 1)
        await start_transition(env, full & ~leaving)
        check_drain(env, await wait_transition(env), leaving)
    env.check()


async def transfers(env, *requests):
    """Run transfers back to back, each given as (write, addr, data, strb, pulse), and return them."""
    queued = []
    for write, addr, data, strb, pulse in requests:
        request = env.submit(write, addr, data, strb)
        if pulse is not None:
            request["pulse"] = pulse
        queued.append(request)
    for request in queued:
        await env.wait_request(request)
    setups = [request["setup"] for request in queued]
    assert setups == list(range(setups[0], setups[0] + 2 * len(setups), 2)), f"transfers not back to back: {setups}"
    return queued


@cocotb.test()
async def fault_register(dut):
    env = MaintEnv(dut, seed=27)
    await env.start()
    full = implemented(env)
    way = env.rng.randrange(env.ways)
    bit = 1 << way

    # Reset value, and a pulse above the build that sets nothing
    assert await env.read(WAY_FAULT) == 0 and await env.read(IRQ_STATUS) == 0
    if env.ways < MAX_WAYS:
        _, second = await transfers(env, (False, WAY_FAULT, 0, 0xF, (0, 0xFFFF & ~full)),
                                    (False, WAY_FAULT, 0, 0xF, None))
        assert second["rdata"] == 0 and not await env.read(IRQ_STATUS), "fault pulse above the build was kept"

    # A pulse in cycle n shows in both registers from cycle n + 1
    first, second = await transfers(env, (False, WAY_FAULT, 0, 0xF, (0, bit)), (False, IRQ_STATUS, 0, 0xF, None))
    assert first["rdata"] == 0, f"WAY_FAULT set in the cycle of the pulse, cycle {first['setup']}"
    assert second["rdata"] == IRQ_WAY_FAULT, f"IRQ_STATUS {second['rdata']:#x} two cycles after the pulse"
    assert not await env.write(IRQ_STATUS, IRQ_WAY_FAULT)
    assert not await env.write(WAY_FAULT, bit)
    first, second = await transfers(env, (False, IRQ_STATUS, 0, 0xF, (1, bit)), (False, WAY_FAULT, 0, 0xF, None))
    assert first["rdata"] == 0 and second["rdata"] == bit, \
        f"WAY_FAULT {second['rdata']:#x} in the cycle after the pulse of cycle {first['setup'] + 1}"
    env.log.info("way %d: WAY_FAULT and IRQ_STATUS bit 6 set in the cycle after the pulse", way)

    # Sticky until a write of 1, which acts in the cycle after its access phase
    await env.cycles(20)
    assert await env.read(WAY_FAULT) == bit
    assert not await env.write(WAY_FAULT, ~bit & 0xFFFF_FFFF), "write of 0 to the bit refused"
    assert await env.read(WAY_FAULT) == bit, "a write of 0 cleared the bit"
    write, read = await transfers(env, (True, WAY_FAULT, bit, 0xF, None), (False, WAY_FAULT, 0, 0xF, None))
    assert not write["pslverr"] and read["rdata"] == 0, "clear not seen in the cycle after the access phase"
    assert await env.read(IRQ_STATUS) == IRQ_WAY_FAULT, "clearing WAY_FAULT cleared IRQ_STATUS"
    assert not await env.write(IRQ_STATUS, IRQ_WAY_FAULT)

    # A pulse in the access phase of its clear keeps the bit, one in the setup phase or after does not
    for offset, kept in ((1, True), (0, False), (2, False)):
        await transfers(env, (False, WAY_FAULT, 0, 0xF, (0, bit)))
        write, read, again = await transfers(env, (True, WAY_FAULT, bit, 0xF, (offset, bit)),
                                             (False, WAY_FAULT, 0, 0xF, None), (False, WAY_FAULT, 0, 0xF, None))
        assert read["rdata"] == (bit if kept else 0), f"pulse at offset {offset} of the clear: {read['rdata']:#x}"
        assert again["rdata"] == (0 if offset == 0 else bit), f"pulse at offset {offset}, later read {again['rdata']:#x}"
        assert not await env.write(WAY_FAULT, bit)

    # Every way at once, cleared a byte lane at a time, and the interrupt when enabled
    await transfers(env, (False, WAY_FAULT, 0, 0xF, (0, 0xFFFF)))
    await env.cycles(2)
    assert await env.read(WAY_FAULT) == full
    assert not int(dut.irq.value), "irq high with IRQ_ENABLE clear"
    assert not await env.write(IRQ_ENABLE, IRQ_WAY_FAULT)
    await env.cycles(1)
    assert int(dut.irq.value), "irq low with IRQ_STATUS bit 6 and its enable set"
    assert not await env.write(WAY_FAULT, 0xFFFF, strb=0x1)
    assert await env.read(WAY_FAULT) == full & ~0xFF
    assert not await env.write(WAY_FAULT, 0xFFFF_FFFF)
    assert await env.read(WAY_FAULT) == 0 and int(dut.irq.value), "clearing WAY_FAULT lowered irq"

    # Reset clears both
    await transfers(env, (False, WAY_FAULT, 0, 0xF, (0, bit)))
    await env.cycles(2)
    await env.reset()
    assert await env.read(WAY_FAULT) == 0 and await env.read(IRQ_STATUS) == 0 and await env.read(IRQ_ENABLE) == 0
    env.check()
