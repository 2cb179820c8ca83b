"""Cost learning seen through the threshold and CS readback, with short periods."""

import random

import cocotb

from llc_env import MODE_AUTO, MODE_FORCE_OFF, MODE_FORCE_ON, LlcEnv, Registers
from llc_stimulus import Stimulus

PERIOD_LOG2 = 4
PERIOD = 1 << PERIOD_LOG2


class Misses:
    """Reads of lines never used before, all homed in one slice."""

    def __init__(self, env, slice_index, base):
        self.env = env
        self.stim = Stimulus(env, random.Random(env.seed + slice_index))
        self.lines = iter(env.lines_in_slice(slice_index, 20000, start=base))
        self.count = 0

    async def run(self, count, user=0, ident=0):
        for index in range(count):
            self.env.send(index % 4, self.stim.full_line_read(next(self.lines), ident=ident, user=user))
        self.count += count
        await self.env.drain()


async def setup(dut, period_log2=PERIOD_LOG2, band=(1, 4), limits=(16, 1024), rate=0.0):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    regs = Registers(env)
    for core in range(32):
        env.cores.configure(core, rate=rate)
    assert not await regs.write("period", period_log2)
    assert not await regs.set_band(*band)
    assert not await regs.set_limits(*limits)
    for mem in env.mems:
        mem.read_latency = 100
    return env, regs


async def expect_thresh(env, regs, s, expected, what):
    status = await regs.slice_status(s)
    env.log.info("%s: slice %d threshold %d (expected %d), CS %d", what, s, status["thresh"], expected,
                 status["cs_on"])
    assert status["thresh"] == expected, f"{what}: slice {s} threshold {status['thresh']}, expected {expected}"
    return status


@cocotb.test()
async def threshold_steps_down_to_lower_limit(dut):
    env, regs = await setup(dut, rate=0.0)
    misses = Misses(env, 0, 0x1000000)

    # Frozen issued counts make every miss high cost, above the band
    thresh = 128
    for period in range(16):
        await misses.run(PERIOD, user=period % 32)
        thresh = max(16, thresh - 8)
        await expect_thresh(env, regs, 0, thresh, f"period {period + 1}")
    assert thresh == 16
    for s in range(1, env.slices):
        await expect_thresh(env, regs, s, 128, "untouched slice")
    await env.end()


@cocotb.test()
async def threshold_steps_up_to_upper_limit(dut):
    env, regs = await setup(dut, band=(1, PERIOD), limits=(16, 192), rate=40.0)
    misses = Misses(env, env.slices - 1, 0x1100000)

    # Fast counts make every miss low cost, below the band
    thresh = 128
    for period in range(10):
        await misses.run(PERIOD, user=3)
        thresh = min(192, thresh + 8)
        await expect_thresh(env, regs, env.slices - 1, thresh, f"period {period + 1}")
    assert thresh == 192
    await env.end()


@cocotb.test()
async def limit_write_in_mid_period(dut):
    env, regs = await setup(dut, rate=0.0)
    misses = Misses(env, 0, 0x1200000)
    await misses.run(2 * PERIOD)
    await expect_thresh(env, regs, 0, 112, "two periods")

    # Raise the lower limit half way through a period; the step starts from the live value
    await misses.run(PERIOD // 2)
    assert not await regs.set_limits(120, 1024)
    await expect_thresh(env, regs, 0, 120, "lower limit raised in mid-period")
    await misses.run(PERIOD // 2)
    await expect_thresh(env, regs, 0, 120, "period end at the raised limit")
    assert not await regs.set_limits(16, 1024)
    await expect_thresh(env, regs, 0, 120, "lower limit restored")
    await misses.run(PERIOD)
    await expect_thresh(env, regs, 0, 112, "next period")
    await env.end()


@cocotb.test()
async def cs_state_in_auto_and_forced_modes(dut):
    env, regs = await setup(dut, rate=0.0)
    misses = Misses(env, 0, 0x1300000)
    s = 0

    # Equal averages keep CS on, a jump turns it off, two equal periods turn it on again
    await misses.run(PERIOD)
    status = await regs.slice_status(s)
    assert status["cs_on"] == 1, "CS off after a period with the reset average"
    for core in range(32):
        env.cores.configure(core, rate=5.0)
    await misses.run(PERIOD)
    status = await regs.slice_status(s)
    env.log.info("after the average jumped: CS %d", status["cs_on"])
    assert status["cs_on"] == 0, "CS stayed on when the averages differ by more than the tolerance"
    for core in range(32):
        env.cores.configure(core, rate=0.0)
    await misses.run(PERIOD)
    assert (await regs.slice_status(s))["cs_on"] == 0, "CS on while the averages still differ"
    await misses.run(PERIOD)
    assert (await regs.slice_status(s))["cs_on"] == 1, "CS off after two periods with equal averages"

    # Forced modes override the automatic state
    assert not await regs.write("policy_mode", MODE_FORCE_OFF)
    await env.cycles(4)
    assert (await regs.slice_status(s))["cs_on"] == 0, "CS on in forced-off mode"
    assert not await regs.write("policy_mode", MODE_FORCE_ON)
    await env.cycles(4)
    assert (await regs.slice_status(s))["cs_on"] == 1, "CS off in forced-on mode"

    # Learning continues in forced modes
    before = (await regs.slice_status(s))["thresh"]
    await misses.run(PERIOD)
    after = (await regs.slice_status(s))["thresh"]
    env.log.info("forced on: threshold %d -> %d", before, after)
    assert after == max(16, before - 8), "threshold did not step in forced-on mode"
    assert not await regs.write("policy_mode", MODE_AUTO)
    await env.end()


@cocotb.test()
async def issued_count_wraps_during_long_miss(dut):
    env, regs = await setup(dut, rate=0.0)
    stim = Stimulus(env, random.Random(env.seed))
    for mem in env.mems:
        mem.read_latency = 400
    core = 9
    lines = env.lines_in_slice(0, PERIOD, start=0x1400000)

    # Snapshot just below the wrap, the fill sees a small count after it: (now - snapshot) mod 2^16 = 32
    for line in lines:
        env.cores.jump(core, env.cycle + 2, 0xFFF0)
        await env.cycles(4)
        txn = env.send(0, stim.full_line_read(line, ident=1, user=core))
        while txn.accept_cycle is None:
            await env.cycles(1)
        env.cores.jump(core, env.cycle + 100, 0x0010)
        await env.drain()
    await expect_thresh(env, regs, 0, 120, "one period of wrapped misses, all high cost")
    await env.end()


@cocotb.test()
async def io_misses_do_not_count(dut):
    env, regs = await setup(dut, rate=0.0)
    misses = Misses(env, 0, 0x1500000)

    # I/O requesters move the history counter but not the period
    assert not await regs.write("io_cost", 1)
    await misses.run(3 * PERIOD, user=0x20 | 4)
    await expect_thresh(env, regs, 0, 128, "three periods worth of I/O misses")
    await misses.run(PERIOD, user=4)
    await expect_thresh(env, regs, 0, 120, "one period of core misses")
    await env.end()


@cocotb.test()
async def period_boundary_under_streaming_fills(dut):
    env, regs = await setup(dut, band=(6, 10), rate=0.0)
    rng = random.Random(env.seed + 61)
    misses = Misses(env, 0, 0x1600000)

    # Interleave the memory beats of slice 0, so that two fills can complete in consecutive cycles
    env.mems[0].interleave = True
    fill_cycles = []
    env.commit_hooks.append(lambda record: fill_cycles.append(record["cycle"])
                            if record["slice"] == 0 and record["kind_name"] == "fill" else None)

    # Stream fills across many period ends with mixed costs; the scoreboard checks the order
    for core in range(32):
        env.cores.configure(core, rate=rng.choice([0.0, 0.5, 1.0, 2.0]), stall_on_miss=rng.random() < 0.5)
    for burst_index in range(6):
        await misses.run(3 * PERIOD + rng.randrange(PERIOD), user=rng.randrange(32))
        status = await regs.slice_status(0)
        env.log.info("after %d misses: threshold %d, CS %d", misses.count, status["thresh"], status["cs_on"])
        assert 16 <= status["thresh"] <= 1024

    # Move the period end through every place of a group of 13 misses. Frozen counts make every fill high
    # cost, and fills come closest together at the end of a group, where the memory has a backlog.
    for core in range(32):
        env.cores.configure(core, rate=0.0, stall_on_miss=False)
    for group_index in range(16):
        await misses.run(13, user=group_index)

    # Check that fills committed back to back
    pairs = sum(1 for before, after in zip(fill_cycles, fill_cycles[1:]) if after == before + 1)
    env.log.info("%d fills, %d of them in the cycle after another", len(fill_cycles), pairs)
    assert pairs, "no two fills committed in consecutive cycles"
    await env.end()
