"""Cost learning at the reset band proportions, driven by core models."""

import random

import cocotb

from llc_cores import Core, StallPolicy
from llc_env import LlcEnv, Registers, WatchdogError
from model_defs import THRESH_RESET

SLICE = 0
WAYS_USED = 128
PHASE_CYCLE_LIMIT = 120000

# A period of a few hundred misses averages far fewer misses than the reset period, so the mix of cores
# moves the average by tens of instructions from one period to the next. The tolerance is raised to keep
# CS on while the behaviour of the cores is steady.
TOLERANCE = 64

STALL_AT_ONCE = StallPolicy(rate=1.0, window=0, depth=1)
STALL_ON_MISS = StallPolicy(rate=1.0, window=0, depth=1, on_miss=True)
COVER = StallPolicy(rate=4.0, window=None, depth=8)
COVER_MORE = StallPolicy(rate=8.0, window=None, depth=8)


class StatusWatch:
    """Reads SLICE_STATUS of one slice over and over; the scoreboard checks every read."""

    def __init__(self, env, regs, slice_index, gap=8):
        self.env = env
        self.regs = regs
        self.slice_index = slice_index
        self.gap = gap
        self.seen = []
        self.error = None
        self.running = True
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        try:
            while self.running:
                status = await self.regs.slice_status(self.slice_index)
                value = (status["thresh"], status["cs_on"])
                if not self.seen or self.seen[-1][1] != value:
                    self.seen.append((self.env.cycle, value))
                    self.env.log.info("cycle %d: slice %d threshold %d, CS %s", self.env.cycle, self.slice_index,
                                      value[0], "on" if value[1] else "off")
                await self.env.cycles(self.gap)
        except Exception as error:
            self.error = error

    async def stop(self):
        self.running = False
        while not self.task.done():
            await self.env.cycles(1)
        if self.error is not None:
            raise self.error


def collapse(values):
    result = []
    for value in values:
        if not result or result[-1] != value:
            result.append(value)
    return result


async def setup(dut, period_log2):
    env = LlcEnv(dut)
    env.watchdog_cycles = 6000
    env.progress_every = 20000
    await env.start()
    if env.scoreboard is None:
        raise AssertionError("the cost tests compare against the reference model, which is switched off")
    regs = Registers(env)
    period = 1 << period_log2
    assert not await regs.write("period", period_log2)
    assert not await regs.set_band(period // 32, period // 16)
    assert not await regs.write("tolerance", TOLERANCE)
    env.log.info("period %d misses, band %d to %d, tolerance %d", period, period // 32, period // 16, TOLERANCE)
    return env, regs


async def wait_periods(env, unit, count, what):
    start = env.cycle
    while unit.period_ends < count:
        await env.cycles(64)
        if env.cycle - start > PHASE_CYCLE_LIMIT:
            raise WatchdogError(f"{what}: {unit.period_ends} of {count} periods after {PHASE_CYCLE_LIMIT} cycles")


class HitRates:
    """Hit rate and issued instructions per counted miss of each core in each phase, from the model's counts."""

    def __init__(self, model, cores):
        self.lines = model.lines
        self.cores = cores
        self.start = self._counts()

    def _counts(self):
        lines = self.lines
        return {core: (lines.hits[core], lines.misses[core], lines.counted[core], lines.issued[core])
                for core in self.cores}

    def end_phase(self, env, name):
        now = self._counts()
        for core in self.cores:
            hits, misses, counted, issued = (after - before for after, before in zip(now[core], self.start[core]))
            env.log.info("%s phase, core %d: %d hits, %d misses, hit rate %s, %d counted misses of %s issued "
                         "on average", name, core, hits, misses,
                         f"{hits / (hits + misses):.3f}" if hits + misses else "-",
                         counted, f"{issued / counted:.1f}" if counted else "-")
        self.start = now


def log_lines(env, model, groups):
    lines = model.lines
    for name, cores in groups.items():
        for core in cores:
            rate = lines.hit_rate(core)
            issued = lines.mean_issued(core)
            env.log.info("%s core %d: %d hits, %d misses, hit rate %s, %d counted misses of %s issued on average, "
                         "lines evicted %d (CS on at fill) and %d (CS off), %d resident", name, core,
                         lines.hits[core], lines.misses[core], "-" if rate is None else f"{rate:.3f}",
                         lines.counted[core], "-" if issued is None else f"{issued:.1f}",
                         len(lines.lives[(core, True)]), len(lines.lives[(core, False)]), model.resident(core))
        for learned in (True, False):
            life = lines.mean_life(cores, learned)
            env.log.info("%s cores: mean life %s set allocations for lines filled with CS %s", name,
                         "-" if life is None else f"{life:.2f}", "on" if learned else "off")


async def run_cores(dut, period_log2, steady_periods, changed_periods, resident_periods):
    env, regs = await setup(dut, period_log2)
    rng = random.Random(env.seed * 7 + period_log2)
    # Spread the lines over enough sets that misses in flight and the lines of the stalling cores leave room
    sets = list(range(min(max(1, WAYS_USED // env.build.ways), env.build.sets)))
    model = env.scoreboard.model
    unit = model.slices[SLICE].cost

    # Two cores of each kind, spread over the four ports
    groups = {"stalling": (0, 1), "covering": (2, 3), "changing": (4, 5)}
    policies = {"stalling": STALL_AT_ONCE, "covering": COVER, "changing": STALL_ON_MISS}
    cores = {}
    for name, numbers in groups.items():
        for number in numbers:
            cores[number] = Core(env, number, policies[name], random.Random(rng.randrange(1 << 30)),
                                 slice_index=SLICE, sets=sets)

    watch = StatusWatch(env, regs, SLICE)
    watch.start()
    rates = HitRates(model, sorted(cores))

    # Run while every core keeps its behaviour
    for core in cores.values():
        core.active = True
    ends = steady_periods
    await wait_periods(env, unit, ends, "steady phase")
    rates.end_phase(env, "steady")
    env.log.info("cycle %d: %d periods done, the changing cores now cover their misses", env.cycle, unit.period_ends)

    # Change the third kind from stalling to covering
    for number in groups["changing"]:
        cores[number].policy = COVER_MORE
    ends += changed_periods
    await wait_periods(env, unit, ends, "changed phase")
    rates.end_phase(env, "changed")
    env.log.info("cycle %d: %d periods done, the stalling cores now reuse their own lines only", env.cycle,
                 unit.period_ends)

    # Let the stalling cores work from lines they already hold
    for number in groups["stalling"]:
        cores[number].reuse = 1.0
    ends += resident_periods
    await wait_periods(env, unit, ends, "resident phase")
    rates.end_phase(env, "resident")

    # Stop, drain and read the status once more
    for core in cores.values():
        core.active = False
    await env.end()
    await env.cycles(8)
    await watch.stop()
    for core in cores.values():
        env.log.info("core %d: %s", core.core, core.sent)

    # Compare every threshold step and CS change with the model
    lower, upper = model.config.thresh_lo, model.config.thresh_hi
    results = unit.period_results
    live = [(min(max(result.threshold, lower), upper), int(result.cs_auto)) for result in results]
    expected = collapse([(THRESH_RESET, 1)] + live)
    seen = [value for _, value in watch.seen]
    for index, result in enumerate(results):
        env.log.info("period %d: %d high-cost misses, average %d issued, threshold %d, CS %s", index + 1,
                     result.high_count, result.average, live[index][0], "on" if result.cs_auto else "off")
    assert seen == expected, f"status changes {seen}, the model expects {expected}"

    # Check the phases: CS on while steady, off and on again after the change, steps down then up
    states = [result.cs_auto for result in results]
    env.log.info("CS per period %s", "".join("1" if state else "0" for state in states))
    assert any(states[1:steady_periods]), f"CS never on in the steady phase: {states}"
    changed = states[steady_periods:steady_periods + changed_periods]
    assert False in changed and True in changed[changed.index(False):], \
        f"CS did not go off and on again after the change of the changing cores: {states}"
    thresholds = [THRESH_RESET] + [value for value, _ in live]
    steps = [after - before for before, after in zip(thresholds, thresholds[1:])]
    env.log.info("threshold steps %s", steps)
    assert any(step < 0 for step in steps[:steady_periods]), "the threshold never stepped down while steady"
    assert any(step > 0 for step in steps[steady_periods + changed_periods:]), \
        "the threshold never stepped up once the stalling cores stopped missing"

    # Lines of the stalling cores outlive those of the covering cores while CS is on
    log_lines(env, model, groups)
    stalling = model.lines.mean_life(groups["stalling"], True)
    covering = model.lines.mean_life(groups["covering"], True)
    assert stalling is not None and covering is not None, "no line of a stalling or covering core was evicted"
    assert stalling > covering, \
        f"lines of stalling cores lived {stalling:.2f} set allocations, those of covering cores {covering:.2f}"


@cocotb.test()
async def stalling_and_covering_cores_period_256(dut):
    await run_cores(dut, 8, steady_periods=2, changed_periods=2, resident_periods=2)


@cocotb.test()
async def stalling_and_covering_cores_period_512(dut):
    await run_cores(dut, 9, steady_periods=2, changed_periods=2, resident_periods=2)
