"""Error log clears against new reports."""

import random

import cocotb

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES, REGS, RESP_SLVERR
from llc_env import LlcEnv
from llc_errors import WB_OVERFLOW, WB_RESP_ERR, WB_VALID, check_beats, expect, read
from llc_stray import CHANNEL_R, R_FREE, Stray, StrayResponder
from model_ecc import WB_READ_SPAN
from top_ecc import LOG_REGS, WB_ADDR_REGS, EccBench, data_syndrome

LOG_VALID = 1 << 0
LOG_OVERFLOW = 1 << 1
IRQ_BITS = {"data": 1 << 1, "tag": 1 << 3, "write-back": 1 << 0, "stray": 1 << 4}

# Report cycles against the setup phase of the clearing write: the cycle before, setup, access, the cycle after
OFFSETS = (-1, 0, 1, 2)

# Cycles between the release of a held B and its handshake
B_LEAD = 8

LOG_ADDRS = dict(LOG_REGS, **WB_ADDR_REGS, stray_count=REGS["stray_count"], stray_first=REGS["stray_first"],
                 stray_status=REGS["stray_status"])


class Report:
    """One error aimed at the log: what the capture will hold and when the slice reported it."""

    def __init__(self, capture):
        self.capture = capture
        self.start = None
        self.cycle = None


class ClearBench(EccBench):
    def __init__(self, env, seed_salt):
        super().__init__(env, seed_salt)
        self.apb_delay = None

    async def at(self, cycle):
        env = self.env
        while env.cycle < cycle:
            await env.cycles(1)
        if env.cycle != cycle:
            raise TestbenchError(f"cycle {cycle} passed, now {env.cycle}")

    def submit(self, addr, value):
        """Queue an APB write that the scoreboard takes like any other."""
        env = self.env
        request = env.apb.submit(True, addr, value)
        if env.scoreboard is not None:
            request["on_done"] = env._write_done
        return request

    async def setup_phase(self, request):
        await self.env._apb_wait(request)
        if request.get("mismatch"):
            raise TestbenchError(request["mismatch"])
        expect(not request["pslverr"], f"APB write {request['addr']:#x} = {request['data']:#x}", "accepted",
               "PSLVERR")
        return request["cycle"] - 1

    async def measure_apb(self, addr):
        """Cycles from a submit to the setup phase, from a write of 0 to a W1C register."""
        submitted = self.env.cycle
        self.apb_delay = await self.setup_phase(self.submit(addr, 0)) - submitted
        self.env.log.info("APB write set up %d cycles after its submit", self.apb_delay)

    async def quiet(self):
        await self.idle()
        await self.env.drain_memory()
        await self.env.cycles(WB_READ_SPAN + 8)

    async def read_regs(self, regs):
        return {name: await self.env.reg_read(addr) for name, addr in regs.items()}


class LogKind:
    """How one log is fed and read; subclasses give the error source."""

    name = ""
    status = ""
    valid = LOG_VALID
    overflow = LOG_OVERFLOW
    count = None
    captures = ()
    model_fields = ()

    def __init__(self, bench):
        self.bench = bench
        self.env = bench.env
        self.s = self.env.slices - 1

    async def prepare(self):
        """Make an error ready to be triggered and return its Report."""
        raise NotImplementedError

    def trigger(self, report):
        """Start the error in this cycle."""
        raise NotImplementedError

    def report_cycle(self, report):
        """The cycle in which the slice reported the error, once it is known."""
        raise NotImplementedError

    async def wait_report(self, report, limit=3000):
        start = self.env.cycle
        while self.report_cycle(report) is None:
            if self.env.cycle - start > limit:
                raise TestbenchError(f"{self.name} error started in cycle {report.start} not reported within "
                                     f"{limit} cycles")
            await self.env.cycles(1)
        report.cycle = self.report_cycle(report)
        return report.cycle

    async def done(self, report):
        """Let the error's own traffic finish."""

    def regs(self):
        names = (self.status, self.count, "irq_status") + self.captures
        return {name: LOG_ADDRS[name] for name in names if name}

    def capture(self, values):
        return tuple(values[name] for name in self.captures)

    def flags(self, values):
        return values[self.status] & (self.valid | self.overflow)

    def model_pairs(self, model, values):
        """(seen, model) for every field that is compared with the reference model."""
        return {name: (values[name] & 0x3 if name.endswith("status") else values[name], model[name])
                for name in self.model_fields}

    async def clear(self):
        env = self.env
        assert not await env.reg_write(LOG_ADDRS[self.status], self.valid | self.overflow)
        if self.count:
            assert not await env.reg_write(LOG_ADDRS[self.count], 0)
        assert not await env.reg_write(REGS["irq_status"], IRQ_BITS[self.name])


class DataKind(LogKind):
    name = "data"
    status = "err_status"
    count = "err_uncorr_count"
    captures = ("err_first_loc", "err_first_synd")
    model_fields = ("err_uncorr_count", "err_status", "err_first_loc", "err_first_synd")

    def __init__(self, bench):
        super().__init__(bench)
        self.lines = []
        self.turn = 0

    async def place(self, word, bits):
        """A resident clean line with an uncorrectable word, reported on every read of the line."""
        bench = self.bench
        line, way, _ = await bench.resident(self.s)
        set_index = line % self.env.build.sets
        bench.ram.data(self.s, set_index, way, word, bits)
        location = set_index | way << 16 | word << 20 | self.s << 24
        self.lines.append((line, (location, data_syndrome(bits))))

    async def prepare(self):
        if not self.lines:
            await self.place(6, [3, 70])
            await self.place(2, [11, 40])
        # The first error of a round comes from the first line, the aimed one from the second
        line, capture = self.lines[self.turn]
        self.turn ^= 1
        report = Report(capture)
        report.line = line
        return report

    def trigger(self, report):
        report.start = self.env.cycle
        report.txn = read(report.line * LINE_BYTES, 1, 5, ident=3, resp=RESP_SLVERR)
        self.env.send(0, report.txn)

    def report_cycle(self, report):
        # A slice reports the words of a read in the fourth cycle after its commit
        hits = [record["cycle"] for record in self.bench.watch.records[report.line]
                if record["kind_name"] == "read" and record["outcome_name"] == "hit" and record["cycle"] >= report.start]
        return hits[0] + 4 if hits else None

    async def done(self, report):
        await self.env.drain()
        check_beats(report.txn, f"read of line {report.line:#x} with an uncorrectable word")


class TagKind(LogKind):
    name = "tag"
    status = "tag_err_status"
    count = "tag_uncorr_count"
    captures = ("tag_first_loc", "tag_first_synd")
    model_fields = ("tag_uncorr_count", "tag_err_status", "tag_first_loc", "tag_first_synd")

    async def prepare(self):
        bench = self.bench
        line, way, _ = await bench.resident(self.s)
        set_index = line % self.env.build.sets
        bits = [1, bench.ram.tag_code.data_width + 2]
        bench.ram.tag(self.s, set_index, way, bits)
        report = Report((set_index | way << 16 | self.s << 24, bench.ram.tag_syndrome(bits)))
        report.line = line
        return report

    def trigger(self, report):
        report.start = self.env.cycle
        report.txn = read(report.line * LINE_BYTES, 1, 5, ident=4)
        self.env.send(0, report.txn)

    def report_cycle(self, report):
        # The op that drops the way replays, and the slice reports in the cycle after that commit
        replays = [record["cycle"] for record in self.bench.watch.records[report.line]
                   if record["kind_name"] == "read" and record["outcome_name"] == "replay"
                   and record["cycle"] >= report.start]
        return replays[0] + 1 if replays else None

    async def done(self, report):
        await self.env.drain()
        check_beats(report.txn, f"read of line {report.line:#x} after its way was dropped")


class WriteBackKind(LogKind):
    name = "write-back"
    status = "err_status"
    valid = WB_VALID
    overflow = WB_OVERFLOW
    captures = ("wb_err_addr_lo", "wb_err_addr_hi")

    def __init__(self, bench):
        super().__init__(bench)
        self.s = 0
        self.mem = self.env.mems[self.s]

    def flags(self, values):
        return values["err_status"] & (WB_VALID | WB_OVERFLOW | WB_RESP_ERR)

    async def prepare(self):
        """A dirty line evicted into an error response, with its B held by memory."""
        bench = self.bench
        env = self.env
        line = bench.line(self.s)
        await bench.send_all([(0, bench.stim.full_line_write(line, ident=1))])
        await bench.watch.wait_fill(line)
        self.mem.write_error_lines.add(line)
        self.mem.write_latency = 100000
        await bench.evict(self.s, line)
        start = env.cycle
        while not any(write.addr // LINE_BYTES == line for write in self.mem.bs):
            if env.cycle - start > 2000:
                raise TestbenchError(f"write-back of line {line:#x} not written within 2000 cycles")
            await env.cycles(1)
        address = line * LINE_BYTES
        report = Report((address & 0xFFFFFFFF, address >> 32))
        report.line = line
        return report

    def trigger(self, report):
        report.start = self.env.cycle
        for write in self.mem.bs:
            if write.addr // LINE_BYTES == report.line:
                write.accept_cycle = report.start + B_LEAD
        self.mem.write_latency = 4

    def report_cycle(self, report):
        # Reported in the cycle after the B
        writes = [write for write in self.bench.memory.of_line(self.s, report.line) if write.b_cycle is not None]
        return writes[0].b_cycle + 1 if writes else None

    async def done(self, report):
        await self.env.drain_memory()

    def model_pairs(self, model, values):
        address = values["wb_err_addr_lo"] | (values["wb_err_addr_hi"] & 0xFFFF) << 32
        return {"wb_status": (values["err_status"] & 0xF00, model["wb_status"]),
                "wb_addr": (address, model["wb_addr"])}


class StrayKind(LogKind):
    name = "stray"
    status = "stray_status"
    count = "stray_count"
    captures = ("stray_first",)
    model_fields = ("stray_count", "stray_status", "stray_first")

    def __init__(self, bench):
        super().__init__(bench)
        self.s = 0
        self.responder = StrayResponder(self.env, random.Random(self.env.seed + 881))
        self.next_id = 0

    async def prepare(self):
        self.next_id = self.next_id % 8 + 1
        stray = Stray(self.s, CHANNEL_R, self.next_id, R_FREE, data=(1 << 256) - 1)
        report = Report((stray.first_value(),))
        report.stray = stray
        return report

    def trigger(self, report):
        report.start = self.env.cycle
        self.responder.send(report.stray)

    def report_cycle(self, report):
        # Reported in the cycle after the handshake
        return None if report.stray.cycle is None else report.stray.cycle + 1


async def log_values(kind):
    return await kind.bench.read_regs(kind.regs())


async def check(kind, what, capture, flags, count):
    """The log against the test's expectation and the reference model."""
    env = kind.env
    await kind.bench.quiet()
    values = await log_values(kind)
    env.log.info("%s: %s", what, {name: hex(value) for name, value in values.items()})
    expect(kind.capture(values) == capture, f"{what}: capture", [hex(field) for field in capture],
           [hex(field) for field in kind.capture(values)])
    expect(kind.flags(values) == flags, f"{what}: {kind.status.upper()}", f"{flags:#x}", f"{kind.flags(values):#x}")
    if kind.count:
        expect(values[kind.count] == count, f"{what}: {kind.count.upper()}", count, values[kind.count])
    expect(values["irq_status"] & IRQ_BITS[kind.name], f"{what}: IRQ_STATUS", f"bit {IRQ_BITS[kind.name]:#x} set",
           f"{values['irq_status']:#x}")
    if env.scoreboard is not None:
        model = env.scoreboard.expected_error_log(env.cycle)
        for field, (seen, predicted) in kind.model_pairs(model, values).items():
            expect(predicted is not None and seen == predicted, f"{what}: {field} against the reference model",
                   predicted, seen)


async def clear_meets_reports(dut, make_kind, seed_salt):
    env = LlcEnv(dut)
    env.watchdog_cycles = 6000
    await env.start()
    bench = ClearBench(env, seed_salt)
    kind = make_kind(bench)
    status_addr = LOG_ADDRS[kind.status]
    await bench.measure_apb(status_addr)
    resp_flag = WB_RESP_ERR if kind.name == "write-back" else 0

    for offset in OFFSETS:
        # Set the valid bit with a first error
        first = await kind.prepare()
        kind.trigger(first)
        delay = await kind.wait_report(first) - first.start
        await kind.done(first)
        await check(kind, f"{kind.name} error before offset {offset:+d}", first.capture, kind.valid | resp_flag, 1)

        # Aim a second error at the clear of the valid bit alone
        second = await kind.prepare()
        submit = env.cycle + 8 + max(0, delay - bench.apb_delay - offset)
        setup = submit + bench.apb_delay
        fire = setup + offset - delay
        request = None
        for cycle, action in sorted([(fire, "trigger"), (submit, "write")]):
            await bench.at(cycle)
            if action == "trigger":
                kind.trigger(second)
            else:
                request = bench.submit(status_addr, kind.valid)
        seen_setup = await bench.setup_phase(request)
        report = await kind.wait_report(second)
        await kind.done(second)
        if (seen_setup, report) != (setup, setup + offset):
            raise TestbenchError(f"{kind.name} error aimed at cycle {setup + offset} against a clear set up in cycle "
                                 f"{setup}: reported in cycle {report}, clear set up in cycle {seen_setup}")
        env.log.info("%s error reported in cycle %d, %+d from the setup phase of the clear", kind.name, report,
                     offset)

        # A report in the setup phase or later is captured, and an earlier one finds the bit set
        if offset < 0:
            await check(kind, f"{kind.name} error {offset:+d} from the clear", first.capture,
                        kind.overflow | resp_flag, 2)
        else:
            await check(kind, f"{kind.name} error {offset:+d} from the clear", second.capture,
                        kind.valid | resp_flag, 2)
        await kind.clear()
    await env.end()


@cocotb.test()
async def data_log_clear_meets_a_report(dut):
    await clear_meets_reports(dut, DataKind, 611)


@cocotb.test()
async def tag_log_clear_meets_a_report(dut):
    await clear_meets_reports(dut, TagKind, 613)


@cocotb.test()
async def write_back_log_clear_meets_a_report(dut):
    await clear_meets_reports(dut, WriteBackKind, 617)


@cocotb.test()
async def stray_log_clear_meets_a_report(dut):
    await clear_meets_reports(dut, StrayKind, 619)
