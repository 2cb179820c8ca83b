"""Memory responses that no request waits for."""

import random

import cocotb

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES, REGS, RESP_SLVERR
from llc_env import LlcEnv
from llc_errors import IrqMonitor, check_beats, expect, read
from llc_stimulus import Stimulus, scaled
from llc_stray import (
    B_BEYOND,
    B_DATA_WAIT,
    B_FREE,
    B_KINDS,
    CHANNEL_B,
    CHANNEL_R,
    ID_LIMIT,
    R_AR_PENDING,
    R_BEYOND,
    R_EXTRA,
    R_FREE,
    R_KINDS,
    WRITE_BACK_ENTRIES,
    Stray,
    StrayResponder,
)
from model_ecc import WB_READ_SPAN
from model_stray import STRAY_FIELDS

IRQ_STRAY = 1 << 4
STRAY_VALID = 1 << 0
STRAY_OVERFLOW = 1 << 1
WB_FLAGS = 0xF00

# A report shows in the capture and IRQ_STATUS two cycles after it, and a report follows its handshake by one
IRQ_DELAY = 3
LOG_NAMES = ("stray_count", "stray_first", "stray_status", "irq_status", "err_status", "err_uncorr_count")


async def stray_log(env):
    values = {}
    for name in LOG_NAMES:
        values[name] = await env.reg_read(REGS[name])
    return values


def describe(values):
    return " ".join(f"{name.upper()} {value:#x}" for name, value in values.items())


class StrayBench:
    def __init__(self, env, seed_salt):
        self.env = env
        self.rng = random.Random(env.seed + seed_salt)
        self.stim = Stimulus(env, self.rng)
        self.irq = IrqMonitor(env)
        self.responder = StrayResponder(env, random.Random(env.seed + seed_salt + 1))
        self.next_tag = 0x80
        self.cleared = 0

    def line(self, s, set_index=3):
        self.next_tag += 1
        return self.env.addr_for(s, set_index % self.env.build.sets, self.next_tag) // LINE_BYTES

    async def until(self, condition, what, limit=3000):
        start = self.env.cycle
        while not condition():
            if self.env.cycle - start > limit:
                raise TestbenchError(f"{what}: not within {limit} cycles")
            await self.env.cycles(1)

    async def sent(self, strays):
        await self.until(lambda: all(stray.cycle is not None for stray in strays),
                         "unexpected responses " + ", ".join(stray.describe() for stray in strays))

    async def check_log(self, what, since=None):
        """The log against the responses sent since the last clear, and against the reference model."""
        env = self.env
        await env.cycles(WB_READ_SPAN + 8)
        values = await stray_log(env)
        sent = [stray for stray in self.responder.sent if stray.cycle >= self.cleared]
        first = self.responder.expected_first(self.cleared)
        env.log.info("%s: %d sent, log %s", what, len(sent), describe(values))
        expect(values["stray_count"] == len(sent), what, f"STRAY_COUNT {len(sent)}", values["stray_count"])
        if first is not None:
            expect(values["stray_first"] == first.first_value(), f"{what}, STRAY_FIRST",
                   f"{first.first_value():#x} ({first.describe()})", f"{values['stray_first']:#x}")
        status = (STRAY_VALID if sent else 0) | (STRAY_OVERFLOW if len(sent) > 1 else 0)
        expect(values["stray_status"] == status, f"{what}, STRAY_STATUS", f"{status:#x}", f"{values['stray_status']:#x}")
        irq_status = IRQ_STRAY if sent else 0
        expect(values["irq_status"] == irq_status and self.irq.value == bool(sent), f"{what}, interrupt",
               f"IRQ_STATUS {irq_status:#x} and irq {int(bool(sent))}",
               f"IRQ_STATUS {values['irq_status']:#x} and irq {self.irq.value}")
        expect(values["err_status"] == 0 and values["err_uncorr_count"] == 0, f"{what}, dropped responses",
               "no data or write-back error logged", describe(values))
        if first is not None:
            rises = self.irq.rises_after(self.cleared)
            expect(rises and rises[0] == first.cycle + IRQ_DELAY, f"{what}, irq after {first.describe()}",
                   f"rising in cycle {first.cycle + IRQ_DELAY}", f"rises {rises[:3]}")
        if env.scoreboard is not None:
            model = env.scoreboard.expected_error_log(env.cycle)
            model_values = {"stray_count": values["stray_count"], "stray_first": values["stray_first"],
                            "stray_status": values["stray_status"],
                            "irq_stray": int(bool(values["irq_status"] & IRQ_STRAY))}
            for name in STRAY_FIELDS:
                expect(model[name] is not None and model[name] == model_values[name],
                       f"{what}, {name} against the reference model", model[name], model_values[name])
        return values

    async def clear(self):
        env = self.env
        assert not await env.reg_write(REGS["stray_status"], STRAY_VALID | STRAY_OVERFLOW)
        assert not await env.reg_write(REGS["stray_count"], 0)
        assert not await env.reg_write(REGS["irq_status"], IRQ_STRAY)
        self.cleared = env.cycle
        values = await stray_log(env)
        expect(values["stray_count"] == 0 and values["stray_status"] == 0 and not values["irq_status"] & IRQ_STRAY
               and not self.irq.value, "log cleared", "STRAY_COUNT 0, STRAY_STATUS 0, IRQ_STATUS bit 4 and irq low",
               describe(values))


async def setup(dut, seed_salt, watchdog=6000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    bench = StrayBench(env, seed_salt)
    values = await stray_log(env)
    expect(all(value == 0 for value in values.values()) and not bench.irq.value, "log after reset",
           "every register 0, irq low", describe(values))
    assert not await env.reg_write(REGS["irq_enable"], IRQ_STRAY)
    return env, bench


@cocotb.test()
async def stray_responses_under_traffic(dut):
    env, bench = await setup(dut, 401)
    env.progress_every = 2000
    rng = bench.rng
    responder = bench.responder

    # More lines than ways in two sets of every slice, so that write-backs run beside the fills
    pool = [env.addr_for(s, set_index % env.build.sets, 0x300 + tag) // LINE_BYTES
            for s in range(env.slices) for set_index in (2, 9) for tag in range(env.build.ways + 3)]
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.6
        mem.aw_ready_prob = 0.7
        mem.w_ready_prob = 0.5
    for port in env.ports:
        port.rready_fn = lambda cycle, rng=port.rng: rng.random() < 0.8
        port.ar_gap = 0.3
        port.aw_gap = 0.3
    responder.random(0.2, 0.2)

    # Send random reads and writes while the responder runs
    total = scaled(600)
    for index in range(total):
        env.send(rng.randrange(4), bench.stim.burst(rng.choice(pool), rng.random() < 0.5, ident=rng.randrange(8),
                                                    user=rng.randrange(32)))
        if index % 100 == 99:
            await env.drain()
            env.log.info("%d of %d requests done, %s", index + 1, total, responder.summary())
    await env.drain()
    responder.stop()
    await env.drain_memory()
    env.log.info("%s", responder.summary())

    # Every slice saw both channels, and every kind came up
    for s in range(env.slices):
        counts = (responder.count(s, CHANNEL_R), responder.count(s, CHANNEL_B))
        expect(all(counts), f"slice {s}", "unexpected R beats and Bs", f"{counts[0]} R, {counts[1]} B")
    kinds = list(R_KINDS) + list(B_KINDS)
    if env.build.mshrs >= ID_LIMIT:
        kinds.remove(R_BEYOND)
    missing = [kind for kind in kinds if not responder.by_kind[kind]]
    expect(not missing, "random unexpected responses", "every kind at least once", f"none of {missing}")
    await bench.check_log("after random traffic")
    await bench.clear()
    await env.end()


@cocotb.test()
async def stray_responses_one_by_one(dut):
    env, bench = await setup(dut, 403)
    responder = bench.responder
    last = env.slices - 1

    # One R beat for a free entry, then one log register read back to back against the model, each read
    # three cycles after the one before, from three offsets to the handshake
    sweeps = [(name, offset) for name in ("stray_status", "stray_count") for offset in range(3)]
    for index, (name, offset) in enumerate(sweeps):
        if index:
            await bench.clear()
        stray = responder.send(Stray(0, CHANNEL_R, 1 + index, R_FREE, data=(1 << 256) - 1))
        await env.cycles(offset)
        for _ in range(4):
            request = env.apb.submit(False, REGS[name])
            await env._apb_wait(request)
            model = env.scoreboard.expected_error_log_at(request["cycle"])[name]
            env.log.info("%s read in cycle %d, %d after the handshake: %#x, model %s", name.upper(),
                         request["cycle"], request["cycle"] - stray.cycle, request["rdata"], model)
            expect(model is not None and request["rdata"] == model,
                   f"{name.upper()} read in cycle {request['cycle']}, {stray.describe()}", model, request["rdata"])
    await bench.check_log("one R for a free entry")

    # An R beat and a B of one slice in one cycle: the capture takes the R
    await bench.clear()
    pair = [responder.send(Stray(last, CHANNEL_B, 5, B_FREE)),
            responder.send(Stray(last, CHANNEL_R, 7, R_FREE, last=0))]
    await bench.sent(pair)
    expect(pair[0].cycle == pair[1].cycle, "R and B queued together", "one cycle", [stray.cycle for stray in pair])
    await bench.check_log("R and B of one slice in one cycle")

    # Two slices in one cycle: the capture takes the lower
    if env.slices > 1:
        await bench.clear()
        pair = [responder.send(Stray(last, CHANNEL_R, 2, R_FREE)),
                responder.send(Stray(0, CHANNEL_B, 3, B_FREE))]
        await bench.sent(pair)
        await bench.check_log("two slices in one cycle")

    # IDs beyond every entry on each slice
    await bench.clear()
    beyond = []
    for s in range(env.slices):
        if env.build.mshrs < ID_LIMIT:
            beyond.append(responder.send(Stray(s, CHANNEL_R, ID_LIMIT - 1 - s, R_BEYOND)))
        beyond.append(responder.send(Stray(s, CHANNEL_B, WRITE_BACK_ENTRIES + s, B_BEYOND)))
    await bench.sent(beyond)
    await bench.check_log("IDs beyond the entries")

    # Per slice: an R before its AR handshake, a third beat and a B before the write data
    for s in range(env.slices):
        await bench.clear()
        await r_before_ar(bench, s)
        await third_beat(bench, s)
        await b_before_data(bench, s)
        await bench.check_log(f"slice {s}, responses inside a request's life")
    await bench.clear()
    await env.end()


async def r_before_ar(bench, s):
    """A miss whose AR memory has not taken gets an R with its ID, then its data."""
    env = bench.env
    mem = env.mems[s]
    line = bench.line(s)
    mem.ar_ready_prob = 0.0
    txn = env.send(0, read(line * LINE_BYTES, 1, 5, ident=4))
    await bench.until(lambda: mem.pins.get("arvalid") == 1, f"slice {s}: AR of line {line:#x}")
    stray = bench.responder.send(Stray(s, CHANNEL_R, mem.pins.get("arid"), R_AR_PENDING, data=(1 << 256) - 1,
                                       resp=RESP_SLVERR, last=1))
    await bench.sent([stray])
    mem.ar_ready_prob = 1.0
    await env.drain()
    check_beats(txn, f"slice {s}: read after {stray.describe()}")
    env.log.info("slice %d: %s dropped, line %#x read OKAY", s, stray.describe(), line)


async def third_beat(bench, s):
    """A beat right after the second beat of a fill, before the fill commits."""
    env = bench.env
    responder = bench.responder
    line = bench.line(s)
    before = responder.by_kind[R_EXTRA]
    responder.random(1.0, 0.0, r_kinds=(R_EXTRA,))
    txn = env.send(1, read(line * LINE_BYTES, 1, 5, ident=5))
    await bench.until(lambda: responder.by_kind[R_EXTRA] > before, f"slice {s}: third beat after line {line:#x}")
    responder.stop()
    await env.drain()
    check_beats(txn, f"slice {s}: read with a third memory beat")
    env.log.info("slice %d: third beat dropped, line %#x read OKAY", s, line)


async def b_before_data(bench, s):
    """A write-back whose AW memory took and whose data it holds back gets a B with its ID, then its own."""
    env = bench.env
    mem = env.mems[s]
    set_index = 6
    lines = [bench.line(s, set_index) for _ in range(env.build.ways)]
    for index, line in enumerate(lines):
        env.send(index % 4, bench.stim.full_line_write(line, ident=6))
    await env.drain()

    # One more full-line write to the set evicts a dirty way
    mem.w_ready_prob = 0.0
    env.send(2, bench.stim.full_line_write(bench.line(s, set_index), ident=6))
    responder = bench.responder
    await bench.until(lambda: responder.writes_without_data(s), f"slice {s}: write-back AW")
    stray = responder.send(Stray(s, CHANNEL_B, responder.writes_without_data(s)[0], B_DATA_WAIT, resp=RESP_SLVERR))
    await bench.sent([stray])
    mem.w_ready_prob = 1.0
    await env.drain_memory()

    # The evicted data reached memory and reads back
    for index, line in enumerate(lines):
        env.send(index % 4, read(line * LINE_BYTES, 1, 5, ident=7))
    await env.drain()
    env.log.info("slice %d: %s dropped, the write-back completed", s, stray.describe())
