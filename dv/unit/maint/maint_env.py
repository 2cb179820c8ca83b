"""Maintenance unit environment: APB driver, slice stand-ins and the engine's checks."""

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

LINE_ADDR_W = 42
WB_ENTRIES = 16
MAINT_CMD = 0x100
MAINT_ADDR_LO = 0x104
MAINT_ADDR_HI = 0x108
MAINT_END_LO = 0x10C
MAINT_END_HI = 0x110
MAINT_STATUS = 0x114
IRQ_STATUS = 0x030
IRQ_ENABLE = 0x034
IRQ_MAINT_DONE = 0x4
IRQ_WAY_DONE = 0x20
IRQ_WAY_FAULT = 0x40
INIT_STATUS = 0x008
WAY_MASK_BASE = 0x040
WAY_ENABLE = 0x180
WAY_STATUS = 0x184
WAY_STATE = 0x188
WAY_POWER = 0x18C
WAY_WAKE = 0x190
WAY_FAULT = 0x194
MAX_WAYS = 16
OPS = {"clean": 1, "inv": 2, "clean_inv": 3}
SCOPE_RANGE, SCOPE_PART, SCOPE_ALL = 0, 1, 2
FILTER_ALL, FILTER_PART, FILTER_RANGE, FILTER_WAYS = 0, 1, 2, 3
WAY_OFF, WAY_WAKING, WAY_DRAINING, WAY_ON = 0, 1, 2, 3


class WatchdogError(Exception):
    pass


def home_slice(line, slices):
    fold = 0
    for shift in range(0, LINE_ADDR_W, 8):
        fold ^= (line >> shift) & 0xFF
    return (fold * slices) >> 8


def command(op, scope, part=0):
    return OPS[op] | scope << 4 | part << 8


def read_cfg(dut):
    """The engine's settings as the slices see them, field by field from the low end."""
    value = int(dut.maint_cfg.value)
    fields = {}
    for name, width in (("last", LINE_ADDR_W), ("first", LINE_ADDR_W), ("ways", MAX_WAYS), ("part", 4),
                        ("filter", 2), ("op", 2)):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


class SliceStandIn:
    """One slice's side of the engine interface.

    An op taken in cycle n commits in cycle n + 3 or later and is reported in
    the cycle after its commit, at most one report a cycle. A set op asks for
    a re-entry a random number of times. Write-back entries are taken by
    reports and by background traffic, and each stays free for at least one
    cycle after it falls.
    """

    def __init__(self, index, rng, settings):
        self.index = index
        self.rng = rng
        self.settings = settings
        self.reset()

    def reset(self):
        self.pending = []
        self.agains = {}
        self.wb_until = [0] * WB_ENTRIES
        self.wb_free_from = [0] * WB_ENTRIES
        self.takes = []
        self.reports = []
        self.in_flight = 0
        self.max_in_flight = 0

    def wb_bits(self, cycle):
        return sum(1 << e for e in range(WB_ENTRIES) if self.wb_until[e] > cycle)

    def allocate(self, cycle, hold):
        free = [e for e in range(WB_ENTRIES) if self.wb_until[e] <= cycle - 1 and self.wb_free_from[e] < cycle]
        if not free:
            return None
        entry = self.rng.choice(free)
        self.wb_until[entry] = cycle + hold
        self.wb_free_from[entry] = cycle + hold
        return entry

    def ready(self):
        return self.rng.random() < self.settings["ready"]

    def take(self, cycle, set_walk, line):
        delay = 4
        if self.rng.random() < self.settings["replay"]:
            delay += self.rng.randrange(5, 40)
        self.pending.append((cycle + delay, len(self.takes), set_walk, line))
        self.takes.append((cycle, set_walk, line))
        self.in_flight += 1
        self.max_in_flight = max(self.max_in_flight, self.in_flight)

    def report(self, cycle):
        """Return (done, again, line) for this cycle."""
        due = [entry for entry in self.pending if entry[0] <= cycle]
        if not due:
            return 0, 0, 0
        entry = min(due)
        self.pending.remove(entry)
        self.in_flight -= 1
        _, _, set_walk, line = entry
        again = 0
        if set_walk:
            # Hand a re-entry back with a start way above the one this op carried
            key = line % self.sets
            start_way = line // self.sets
            if key not in self.agains:
                self.agains[key] = self.rng.choice(self.settings["agains"])
            if self.agains[key] > 0 and start_way < 14:
                self.agains[key] -= 1
                again = 1
                line = key + min(15, start_way + self.rng.randrange(1, 4)) * self.sets
        if self.rng.random() < self.settings["write_back"]:
            self.allocate(cycle, self.rng.randrange(*self.settings["wb_hold"]))
        self.reports.append((cycle, set_walk, line, again))
        return 1, again, line


class WayControllerStandIn:
    """The way power controller's side of the register block and the engine.

    An accepted WAY_ENABLE write in cycle t starts a drain in cycle t + 1 when
    it has leaving ways, and completes in cycle t + 1 when it changes no way.
    Otherwise it completes a random number of cycles after the drain's done
    cycle (at least two) or after t + 1 when only ways join. While held, it
    completes only when the test releases it. Ways above the build's count
    carry random states and power bits, which the registers must hide.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = env.rng
        self.implemented = (1 << env.ways) - 1
        self.hold = False
        self.override = None
        self.reset()

    def reset(self):
        self.on = self.implemented
        self.current = None
        self.transitions = []
        self.release_with = None
        self.noise_state = self.rng.getrandbits(2 * MAX_WAYS) if self.env.ways < MAX_WAYS else 0
        self.noise_power = self.rng.getrandbits(MAX_WAYS) & ~self.implemented

    def states(self):
        leaving = joining = 0
        if self.current is not None:
            leaving, joining = self.current["leaving"], self.current["joining"]
        value = 0
        for way in range(MAX_WAYS):
            bit = 1 << way
            if way >= self.env.ways:
                state = self.noise_state >> (2 * way) & 3
            elif leaving & bit:
                state = WAY_DRAINING
            elif joining & bit:
                state = WAY_WAKING
            else:
                state = WAY_ON if self.on & bit else WAY_OFF
            value |= state << (2 * way)
        return value, leaving, joining

    def drive(self, done=0, drain=0):
        dut = self.dut
        value, _, joining = self.states()
        power_req = (self.on | joining) | self.noise_power
        power_good = (self.on & ~joining) | self.noise_power
        if self.override is not None:
            value, power_req, power_good = self.override
        dut.way_done.value = done
        dut.drain_start.value = drain
        if drain:
            dut.drain_ways.value = self.current["leaving"]
        dut.way_state.value = value
        dut.way_power_req.value = power_req
        dut.way_power_good.value = power_good

    def complete(self, cycle):
        self.current["done"] = cycle
        self.on = self.current["value"]
        self.current = None

    def step(self, cycle):
        """Drive this cycle from the block's outputs of the cycle before."""
        dut = self.dut
        done = drain = 0
        if int(dut.way_start_last.value):
            assert self.current is None, f"WAY_ENABLE write accepted in cycle {cycle - 1} during a transition"
            value = int(dut.way_enable_last.value)
            self.current = {"t": cycle - 1, "value": value, "leaving": self.on & ~value,
                            "joining": value & ~self.on, "drain_done": [], "done": None, "due": None}
            self.transitions.append(self.current)
            if self.current["leaving"]:
                drain = 1
                self.current["drain_start"] = cycle
            elif not self.current["joining"] and not self.hold:
                self.current["due"] = cycle
            elif not self.hold:
                self.current["due"] = cycle + self.rng.randrange(0, 30)
        if int(dut.drain_done_last.value):
            finished = self.transitions[-1] if self.transitions else None
            assert finished is not None, f"drain done in cycle {cycle - 1} with no transition"
            finished["drain_done"].append(cycle - 1)
            if self.current is finished and not self.hold:
                self.current["due"] = cycle + 1 + self.rng.randrange(0, 6)
        if self.current is not None and self.current["due"] == cycle:
            done = 1
        self.drive(done, drain)
        if done:
            self.complete(cycle)

    def after_apb(self, cycle):
        """Complete a held transition in the access cycle of a chosen transfer."""
        request = self.release_with
        if request is not None and request.get("cycle") == cycle and self.current is not None:
            self.release_with = None
            self.drive(done=1)
            self.complete(cycle)

    def release(self, cycle):
        """Let a held transition complete, but never before its drain is done."""
        if self.current is None:
            return
        if self.current["leaving"] and not self.current["drain_done"]:
            self.current["due"] = None
        else:
            self.current["due"] = cycle


DEFAULT_SETTINGS = {
    "ready": 0.7,
    "replay": 0.1,
    "agains": [0, 0, 0, 1, 2],
    "write_back": 0.3,
    "wb_hold": (2, 60),
    "traffic": 0.05,
}


class MaintEnv:
    def __init__(self, dut, seed=1, **settings):
        self.dut = dut
        params = json.loads(os.environ.get("BW_PARAMS", "{}"))
        self.slices = params.get("NUM_SLICES", 8)
        self.ways = params.get("NUM_WAYS", 16)
        self.sets = params.get("NUM_SETS", 64)
        self.parts = params.get("NUM_PARTS", 16)
        self.log = dut._log
        self.rng = random.Random(seed)
        self.settings = dict(DEFAULT_SETTINGS, **settings)
        self.stand_ins = [SliceStandIn(s, self.rng, self.settings) for s in range(self.slices)]
        for stand_in in self.stand_ins:
            stand_in.sets = self.sets
        self.controller = WayControllerStandIn(self)
        self.cycle = 0
        self.in_reset = True
        self.apb_queue = []
        self.history = []
        self.fault_pulses = {}  # cycle: ways of the controller's fault pulse
        self.errors = []

    async def start(self):
        self.clock = Clock(self.dut.clk, 10, unit="ns")
        self.clock.start()
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "maint_ready", "maint_done",
                     "maint_again", "maint_done_line", "maint_wb_busy", "init_done", "stash_evt",
                     "stash_part", "ways_ready", "way_done", "way_state", "way_power_good", "way_power_req",
                     "way_fault", "drain_start", "drain_ways"):
            getattr(self.dut, name).value = 0
        self.dut.pstrb.value = 0xF
        self.dut.rst_n.value = 0
        self.monitor = cocotb.start_soon(self._run())
        await self.reset()

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for stand_in in self.stand_ins:
            stand_in.reset()
        self.controller.reset()
        self.controller.drive()
        self.dut.ways_ready.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.dut.init_done.value = (1 << self.slices) - 1
        self.dut.ways_ready.value = 1
        await self.cycles(3)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    def check(self):
        if self.errors:
            raise AssertionError("; ".join(self.errors[:5]))

    async def _run(self):
        """Drive the slice side and record every cycle, at the falling edge."""
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            cycle = self.cycle
            valid = int(self.dut.maint_valid.value)
            req = int(self.dut.maint_req.value)
            busy = int(self.dut.maint_busy.value)
            active = int(self.dut.maint_active.value)
            if not self.in_reset:
                self.controller.step(cycle)
            ready = done = again = 0
            lines = 0
            wb_busy = 0
            for stand_in in self.stand_ins:
                s = stand_in.index
                if self.in_reset:
                    continue
                if stand_in.ready():
                    ready |= 1 << s
                    if valid >> s & 1:
                        bits = req >> (s * (LINE_ADDR_W + 1)) & ((1 << (LINE_ADDR_W + 1)) - 1)
                        stand_in.take(cycle, bits >> LINE_ADDR_W, bits & ((1 << LINE_ADDR_W) - 1))
                report_done, report_again, report_line = stand_in.report(cycle)
                done |= report_done << s
                again |= report_again << s
                lines |= report_line << (s * LINE_ADDR_W)
                if self.rng.random() < self.settings["traffic"]:
                    stand_in.allocate(cycle, self.rng.randrange(*self.settings["wb_hold"]))
                wb_busy |= stand_in.wb_bits(cycle) << (s * WB_ENTRIES)
            self.dut.maint_ready.value = ready
            self.dut.maint_done.value = done
            self.dut.maint_again.value = again
            self.dut.maint_done_line.value = lines
            self.dut.maint_wb_busy.value = wb_busy
            self.history.append({"cycle": cycle, "busy": busy, "done": done, "wb_busy": wb_busy,
                                 "valid": valid, "take": valid & ready, "active": active,
                                 "maint_done_before": int(self.dut.maint_done_last.value)})
            self._apb_step()
            self.dut.way_fault.value = self.fault_pulses.pop(cycle, 0)
            if not self.in_reset:
                self.controller.after_apb(cycle)

    # APB, one transfer at a time, setup then access
    def _apb_step(self):
        dut = self.dut
        if not self.apb_queue:
            dut.psel.value = 0
            dut.penable.value = 0
            return
        request = self.apb_queue[0]
        if request["phase"] == "idle":
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(request["write"])
            dut.paddr.value = request["addr"]
            dut.pwdata.value = request["data"]
            dut.pstrb.value = request["strb"]
            request["phase"] = "setup"
            request["setup"] = self.cycle
            if "pulse" in request:
                offset, ways = request["pulse"]
                self.fault_pulses[self.cycle + offset] = ways
        elif request["phase"] == "setup":
            dut.penable.value = 1
            request["pslverr"] = int(dut.pslverr.value)
            request["rdata"] = int(dut.prdata.value)
            request["phase"] = "access"
            request["cycle"] = self.cycle
        else:
            request["phase"] = "done"
            self.apb_queue.pop(0)
            if self.apb_queue:
                self._apb_step()
            else:
                dut.psel.value = 0
                dut.penable.value = 0

    def submit(self, write, addr, data=0, strb=0xF):
        request = {"write": write, "addr": addr, "data": data, "strb": strb, "phase": "idle"}
        self.apb_queue.append(request)
        return request

    async def wait_request(self, request, limit=32):
        for _ in range(limit):
            if request["phase"] == "done":
                return request
            await self.cycles(1)
        raise WatchdogError(f"APB transfer to {request['addr']:#x} not finished after {limit} cycles")

    async def write(self, addr, data, strb=0xF):
        request = await self.wait_request(self.submit(True, addr, data, strb))
        return request["pslverr"]

    async def read(self, addr):
        request = await self.wait_request(self.submit(False, addr))
        assert not request["pslverr"], f"read of {addr:#x} answered PSLVERR"
        return request["rdata"]

    async def set_bounds(self, first_line, last_line):
        for addr, value in ((MAINT_ADDR_LO, first_line << 6), (MAINT_ADDR_HI, first_line >> 26),
                            (MAINT_END_LO, last_line << 6), (MAINT_END_HI, last_line >> 26)):
            assert not await self.write(addr, value & 0xFFFF_FFFF), f"write of bound {addr:#x} refused"

    async def run_operation(self, value, limit=20000):
        """Start an operation, wait for done and return the start and done cycles."""
        request = await self.wait_request(self.submit(True, MAINT_CMD, value))
        assert not request["pslverr"], f"start {value:#x} refused"
        start_cycle = request["cycle"]
        done_cycle = await self.wait_idle(start_cycle, limit)
        self.check()
        return start_cycle, done_cycle

    async def wait_idle(self, after, limit=20000):
        """Return the first cycle after the given one with BUSY low."""
        for _ in range(limit):
            await self.cycles(1)
            for row in reversed(self.history[-3:]):
                if row["cycle"] > after + 1 and not row["busy"]:
                    earlier = [r for r in self.history if r["cycle"] > after + 1 and not r["busy"]]
                    return earlier[0]["cycle"]
        raise WatchdogError(f"BUSY still high {limit} cycles after cycle {after}")

    def takes_since(self, start_cycle):
        return {s.index: [take for take in s.takes if take[0] > start_cycle] for s in self.stand_ins}

    def reports_since(self, start_cycle):
        return {s.index: [report for report in s.reports if report[0] > start_cycle] for s in self.stand_ins}

    def check_done_rule(self, start_cycle, done_cycle, slack=3, level="busy"):
        """Done follows the last report and the fall of every write-back busy at it."""
        reports = [r for reports in self.reports_since(start_cycle).values() for r in reports]
        assert reports, "no report during the operation"
        last = max(r[0] for r in reports)
        rows = {row["cycle"]: row for row in self.history}
        captured = rows[last]["wb_busy"]
        release = last
        for bit in range(self.slices * WB_ENTRIES):
            if captured >> bit & 1:
                cycle = last + 1
                while rows[cycle]["wb_busy"] >> bit & 1:
                    cycle += 1
                release = max(release, cycle)
        assert done_cycle > release, (
            f"done in cycle {done_cycle}, but the last report came in {last} and the write-backs "
            f"captured then ({captured:#x}) fell by {release}")
        assert done_cycle <= release + slack, (
            f"done in cycle {done_cycle}, {done_cycle - release} cycles after its conditions held in {release}")
        first = start_cycle + (2 if level == "active" else 1)
        for row in self.history:
            if first <= row["cycle"] < done_cycle:
                assert row[level], f"{level} low in cycle {row['cycle']} before done"
        self.log.info("done in cycle %d: last report %d, captured write-backs %#x released by %d",
                      done_cycle, last, captured, release)
        return last, release

    def check_line_ops(self, start_cycle, first, last):
        takes = sorted((take[0], s, take[1], take[2]) for s, takes in self.takes_since(start_cycle).items()
                       for take in takes)
        cycles = [take[0] for take in takes]
        assert len(set(cycles)) == len(cycles), "two line ops taken in one cycle"
        lines = [take[3] for take in takes]
        assert all(not take[2] for take in takes), "set op sent for a range of line ops"
        assert lines == list(range(first, last + 1)), (
            f"line ops {[hex(x) for x in lines[:8]]}... do not walk {first:#x}..{last:#x} in order")
        for cycle, s, _, line in takes:
            assert s == home_slice(line, self.slices), f"line {line:#x} sent to slice {s}"
        reports = self.reports_since(start_cycle)
        for s in range(self.slices):
            assert len(reports[s]) == len([t for t in takes if t[1] == s]), f"slice {s}: reports do not match ops"
        self.log.info("%d line ops %#x..%#x routed in order", len(lines), first, last)

    def check_set_walk(self, start_cycle):
        takes = self.takes_since(start_cycle)
        reports = self.reports_since(start_cycle)
        for s in range(self.slices):
            ops = takes[s]
            assert all(op[1] for op in ops), f"slice {s}: line op in a set walk"
            counts = {}
            order = []
            sent = {}
            for _, _, line in ops:
                set_index = line % self.sets
                assert line < self.sets * 16, f"slice {s}: set op with line {line:#x} beyond the start ways"
                counts[set_index] = counts.get(set_index, 0) + 1
                sent.setdefault(set_index, []).append(line)
                if counts[set_index] == 1:
                    assert line == set_index, f"slice {s}: first op of set {set_index} starts at {line:#x}"
                    order.append(set_index)
            assert order == list(range(self.sets)), f"slice {s}: first visits {order[:8]}... not in set order"
            agains = {}
            asked = {}
            for _, _, line, again in reports[s]:
                agains[line % self.sets] = agains.get(line % self.sets, 0) + again
                if again:
                    asked.setdefault(line % self.sets, []).append(line)
            for set_index, lines in asked.items():
                assert sent[set_index][1:] == lines, (
                    f"slice {s} set {set_index}: re-entries {[hex(x) for x in sent[set_index][1:]]}, "
                    f"asked for {[hex(x) for x in lines]}")
            for set_index in range(self.sets):
                expected = 1 + agains.get(set_index, 0)
                assert counts[set_index] == expected, (
                    f"slice {s} set {set_index}: {counts[set_index]} ops for {expected - 1} re-entry requests")
            assert len(reports[s]) == len(ops), f"slice {s}: {len(ops)} ops, {len(reports[s])} reports"
        total = sum(len(ops) for ops in takes.values())
        self.log.info("set walk: %d ops over %d slices, every set once plus its re-entries", total, self.slices)
