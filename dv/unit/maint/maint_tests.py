"""Maintenance engine and registers against slice stand-ins."""

import cocotb

from maint_env import (
    FILTER_ALL,
    FILTER_PART,
    FILTER_RANGE,
    IRQ_ENABLE,
    IRQ_MAINT_DONE,
    IRQ_STATUS,
    LINE_ADDR_W,
    MAINT_ADDR_LO,
    MAINT_CMD,
    MAINT_STATUS,
    SCOPE_ALL,
    SCOPE_PART,
    SCOPE_RANGE,
    MaintEnv,
    command,
    read_cfg,
)


async def run_range(env, op, first, last):
    await env.set_bounds(first, last)
    start, done = await env.run_operation(command(op, SCOPE_RANGE))
    cfg = read_cfg(env.dut)
    assert cfg["first"] == first and cfg["last"] == last and cfg["filter"] == FILTER_RANGE, f"settings {cfg}"
    return start, done


@cocotb.test()
async def range_line_ops(dut):
    env = MaintEnv(dut, seed=11)
    await env.start()

    # Walk short ranges at random places, some crossing a set boundary
    limit = env.sets * env.ways
    cases = [(0x40, 0x40), (0x3F, 0x41), (0x1234, 0x1234 + 37), ((1 << LINE_ADDR_W) - 8, (1 << LINE_ADDR_W) - 1)]
    for _ in range(4):
        first = env.rng.randrange(1 << 40)
        cases.append((first, first + env.rng.randrange(limit)))
    for index, (first, last) in enumerate(cases):
        op = ("clean", "inv", "clean_inv")[index % 3]
        start, done = await run_range(env, op, first, last)
        env.check_line_ops(start, first, last)
        env.check_done_rule(start, done)
        assert read_cfg(dut)["op"] == index % 3 + 1
    env.log.info("%d ranges sent as line ops", len(cases))


@cocotb.test()
async def range_size_picks_the_method(dut):
    env = MaintEnv(dut, seed=12, agains=[0, 1])
    await env.start()

    # The largest range of line ops
    limit = env.sets * env.ways
    first = 0x5_0000
    start, done = await run_range(env, "clean", first, first + limit - 1)
    env.check_line_ops(start, first, first + limit - 1)
    env.check_done_rule(start, done)

    # One line more is a set walk
    start, done = await run_range(env, "clean_inv", first, first + limit)
    env.check_set_walk(start)
    env.check_done_rule(start, done)
    env.log.info("a range of %d lines is sent as line ops and one of %d as a set walk", limit, limit + 1)


@cocotb.test()
async def set_walk_with_reentries(dut):
    env = MaintEnv(dut, seed=13, agains=[0, 0, 1, 2, 3], replay=0.2)
    await env.start()

    # Whole cache, then each partition scope
    start, done = await env.run_operation(command("clean", SCOPE_ALL))
    assert read_cfg(dut)["filter"] == FILTER_ALL
    env.check_set_walk(start)
    env.check_done_rule(start, done)
    for part in sorted({0, env.parts - 1}):
        start, done = await env.run_operation(command("inv", SCOPE_PART, part))
        cfg = read_cfg(dut)
        assert cfg["filter"] == FILTER_PART and cfg["part"] == part, f"settings {cfg}"
        env.check_set_walk(start)
        env.check_done_rule(start, done)
    worst = max(s.max_in_flight for s in env.stand_ins)
    env.log.info("at most %d ops in flight in one slice", worst)


@cocotb.test()
async def idle_slices_take_one_op_per_cycle(dut):
    env = MaintEnv(dut, seed=14, ready=1.0, replay=0.0, agains=[0], write_back=0.0, traffic=0.0)
    await env.start()

    # Every slice takes a walk op in every cycle from its first to its last
    start, done = await env.run_operation(command("clean", SCOPE_ALL))
    env.check_set_walk(start)
    for s, takes in env.takes_since(start).items():
        cycles = [take[0] for take in takes]
        assert cycles == list(range(cycles[0], cycles[0] + env.sets)), f"slice {s} paused during the walk"
    env.check_done_rule(start, done)

    # Re-entries keep the rate, apart from the wait for the last reports
    env.settings["agains"] = [1]
    start, done = await env.run_operation(command("clean", SCOPE_ALL))
    env.check_set_walk(start)
    for s, takes in env.takes_since(start).items():
        cycles = [take[0] for take in takes]
        span = cycles[-1] - cycles[0] + 1
        assert span <= 2 * env.sets + 8, f"slice {s} took {2 * env.sets} ops in {span} cycles"
    env.log.info("one op per cycle per slice, with and without re-entries")


@cocotb.test()
async def done_waits_for_write_backs(dut):
    env = MaintEnv(dut, seed=15, write_back=1.0, wb_hold=(150, 300), traffic=0.02)
    await env.start()

    # Long write-backs hold done, and entries taken after the last report do not
    for _ in range(3):
        start, done = await env.run_operation(command("clean_inv", SCOPE_ALL))
        last, release = env.check_done_rule(start, done)
        assert release > last, "no write-back outlasted the last report"
    env.settings["wb_hold"] = (1, 4)
    start, done = await env.run_operation(command("clean", SCOPE_ALL))
    env.check_done_rule(start, done)


@cocotb.test()
async def status_and_interrupt(dut):
    env = MaintEnv(dut, seed=16)
    await env.start()

    # BUSY at once, DONE and IRQ_STATUS bit 2 in the done cycle
    assert not await env.write(IRQ_ENABLE, IRQ_MAINT_DONE)
    await env.set_bounds(0x100, 0x10F)
    request = env.submit(True, MAINT_CMD, command("clean", SCOPE_RANGE))
    status = env.submit(False, MAINT_STATUS)
    await env.wait_request(status)
    assert not request["pslverr"]
    assert status["rdata"] == 0x1, f"MAINT_STATUS reads {status['rdata']:#x} in the next transfer"
    done = await env.wait_idle(request["cycle"])
    rows = {row["cycle"]: row for row in env.history}
    assert int(dut.irq.value) == 1, "irq low after done"
    assert await env.read(MAINT_STATUS) == 0x2
    assert await env.read(IRQ_STATUS) & IRQ_MAINT_DONE
    assert await env.read(MAINT_CMD) == command("clean", SCOPE_RANGE)
    assert rows[done - 1]["busy"] == 1

    # DONE clears by W1C and by the next accepted start
    assert not await env.write(MAINT_STATUS, 0x3)
    assert await env.read(MAINT_STATUS) == 0
    assert not await env.write(IRQ_STATUS, IRQ_MAINT_DONE)
    assert int(dut.irq.value) == 0
    start, _ = await env.run_operation(command("inv", SCOPE_RANGE))
    assert await env.read(MAINT_STATUS) == 0x2
    request = env.submit(True, MAINT_CMD, command("clean_inv", SCOPE_ALL))
    status = env.submit(False, MAINT_STATUS)
    await env.wait_request(status)
    assert status["rdata"] == 0x1, f"accepted start left MAINT_STATUS at {status['rdata']:#x}"
    await env.wait_idle(request["cycle"])
    env.log.info("BUSY, DONE and the interrupt follow the operation")


@cocotb.test()
async def refused_starts(dut):
    env = MaintEnv(dut, seed=17, replay=0.5)
    await env.start()

    # Field rules
    bad = [0x00, 0x20, 0x30 | 1, 0x33]
    if env.parts < 16:
        bad.append(command("clean", SCOPE_PART, env.parts))
    await env.set_bounds(0x2000, 0x1FFF)
    bad.append(command("clean", SCOPE_RANGE))
    for value in bad:
        assert await env.write(MAINT_CMD, value), f"command {value:#x} accepted"
    assert await env.read(MAINT_CMD) == 0 and await env.read(MAINT_STATUS) == 0
    assert not int(dut.maint_busy.value)
    await env.set_bounds(0x2000, 0x2000)
    start, _ = await env.run_operation(command("clean", SCOPE_RANGE) | 0xFFFF_F0CC)
    assert await env.read(MAINT_CMD) == command("clean", SCOPE_RANGE), "reserved bits of MAINT_CMD kept"

    # A start right behind an accepted one, and starts while busy
    first = env.submit(True, MAINT_CMD, command("clean", SCOPE_ALL))
    second = env.submit(True, MAINT_CMD, command("inv", SCOPE_ALL))
    await env.wait_request(second)
    assert not first["pslverr"] and second["pslverr"], "start in the next transfer accepted"
    assert second["cycle"] == first["cycle"] + 2
    await env.cycles(50)
    assert await env.write(MAINT_CMD, command("inv", SCOPE_ALL)), "start while busy accepted"
    assert await env.write(MAINT_ADDR_LO, 0x1_0000) == 0, "bound write while busy refused"
    assert read_cfg(dut)["op"] == 1 and read_cfg(dut)["filter"] == FILTER_ALL
    done = await env.wait_idle(first["cycle"])
    env.check_set_walk(first["cycle"])
    env.check_done_rule(first["cycle"], done)
    assert await env.read(MAINT_CMD) == command("clean", SCOPE_ALL)

    # Refused before the slices have finished their reset walk
    env.dut.init_done.value = (1 << env.slices) - 2
    await env.cycles(3)
    assert await env.write(MAINT_CMD, command("clean", SCOPE_ALL)), "start before INIT_STATUS bit 0 accepted"
    env.dut.init_done.value = (1 << env.slices) - 1
    await env.cycles(3)
    start, done = await env.run_operation(command("clean", SCOPE_ALL))
    env.check_set_walk(start)
    env.log.info("refused starts change nothing")


@cocotb.test()
async def reset_mid_operation(dut):
    env = MaintEnv(dut, seed=18, write_back=0.5)
    await env.start()

    # Reset a walk and a range halfway
    for value, bounds in ((command("clean", SCOPE_ALL), None), (command("inv", SCOPE_RANGE), (0x80, 0x80 + 300))):
        if bounds:
            await env.set_bounds(*bounds)
        request = env.submit(True, MAINT_CMD, value)
        await env.wait_request(request)
        await env.cycles(env.sets // 2 + 7)
        assert int(dut.maint_busy.value), "operation finished before the reset"
        await env.reset()
        assert not int(dut.maint_busy.value) and int(dut.maint_valid.value) == 0, "engine active after reset"
        assert int(dut.irq.value) == 0
        for addr in (MAINT_CMD, MAINT_ADDR_LO, MAINT_STATUS, IRQ_STATUS):
            assert await env.read(addr) == 0, f"{addr:#x} not cleared by reset"
        env.history.clear()

        # The next operation runs in full
        start, done = await env.run_operation(command("clean_inv", SCOPE_ALL))
        env.check_set_walk(start)
        env.check_done_rule(start, done)
    env.log.info("reset abandons a running operation")


STASH_ENABLE = 0x02C
STASH_CNT_BASE = 0x1200
PART_CNT_BASE = 0x1000


@cocotb.test()
async def stash_enable_and_counters(dut):
    """The stash enable resets to 1 and reaches the configuration, and every partition counts its own
    stash allocation events, summed over the slices."""
    env = MaintEnv(dut, seed=19)
    await env.start()

    # Enable: reset value, write, read back and the configuration output
    assert await env.read(STASH_ENABLE) == 1 and int(dut.stash_en.value) == 1
    for value in (0, 1, 0xFFFF_FFFE, 0xFFFF_FFFF):
        assert not await env.write(STASH_ENABLE, value), f"write of {value:#x} refused"
        await env.cycles(1)
        assert await env.read(STASH_ENABLE) == value & 1
        assert int(dut.stash_en.value) == value & 1, f"stash enable output after writing {value:#x}"
    env.log.info("stash enable reads, writes and drives the configuration")

    # Events: random slices and partitions, several slices in one cycle
    counts = [0] * 16
    for cycle in range(400):
        fire = 0
        parts = 0
        for s in range(env.slices):
            part = env.rng.randrange(16) if cycle % 5 else env.rng.randrange(env.parts)
            if env.rng.random() < 0.6:
                fire |= 1 << s
                counts[part] += 1
            parts |= part << (4 * s)
        dut.stash_evt.value = fire
        dut.stash_part.value = parts
        await env.cycles(1)
    dut.stash_evt.value = 0
    await env.cycles(4)
    for part in range(16):
        low = await env.read(STASH_CNT_BASE + 8 * part)
        high = await env.read(STASH_CNT_BASE + 8 * part + 4)
        expected = counts[part] if part < env.parts else 0
        assert (high << 32 | low) == expected, f"stash counter {part}: {high:#x}:{low:#x}, expected {expected}"
        assert await env.read(PART_CNT_BASE + 32 * part) == 0, f"hit counter {part} moved with stash events"
    env.log.info("stash counters of %d partitions: %s", env.parts, counts[:env.parts])

    # The counters are read-only, and the array ends at partition 15
    assert await env.write(STASH_CNT_BASE, 0), "write of a stash counter accepted"
    assert (await env.wait_request(env.submit(False, STASH_CNT_BASE + 128)))["pslverr"], \
        "read past the stash counters accepted"

    # Only a read of the low half latches the high half. A carry into the high half takes 2^32
    # events, so the test sets the high half of partition 0 through the hierarchy instead.
    counters = dut.u_regs.u_counters
    await env.read(STASH_CNT_BASE)
    high_before = await env.read(STASH_CNT_BASE + 4)
    shift = 3 * 16
    high_after = (high_before + 5) & 0xFFFF
    value = int(counters.count_hi_q.value)
    counters.count_hi_q.value = (value & ~(0xFFFF << shift)) | (high_after << shift)
    await env.cycles(2)
    assert await env.write(STASH_CNT_BASE, 0), "write of a stash counter accepted"
    assert await env.read(STASH_CNT_BASE + 4) == high_before, "a refused write latched the high half"
    await env.read(STASH_CNT_BASE)
    assert await env.read(STASH_CNT_BASE + 4) == high_after, "a read of the low half did not latch"
    env.log.info("the high half is latched by reads of the low half only")
    env.check()
