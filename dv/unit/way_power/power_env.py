"""Way power controller environment: expected values by the cycle rules, supply and engine stand-ins."""

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge

MAX_WAYS = 16
WAY_OFF, WAY_WAKING, WAY_DRAINING, WAY_ON = 0, 1, 2, 3
STATE_NAMES = {WAY_OFF: "off", WAY_WAKING: "waking", WAY_DRAINING: "draining", WAY_ON: "on"}
WAKE_RESET = 64
NEVER = 1 << 62


class WatchdogError(Exception):
    pass


class WayPlan:
    """What one way shows from cycle t + 1 after the event that started it.

    kind is "on" or "off" for a way that stays put, "leave" or "join" for a way
    of a transition written in cycle t, and "reset" for the wake after a reset
    whose last reset edge ends cycle t.
    """

    def __init__(self, kind, t=0):
        self.kind = kind
        self.t = t
        self.drain_done = None  # X
        self.off_after = None  # c, the first cycle at or after X + 1 with power-good low
        self.power_good = None  # P
        self.wake = None  # WAKE in cycle P

    def expect(self, n):
        """(state, lookup, eligible, shutdown, request) in cycle n."""
        if self.kind == "on":
            return WAY_ON, 1, 1, 0, 1
        if self.kind == "off":
            return WAY_OFF, 0, 0, 1, 0
        if self.kind == "leave":
            x = NEVER if self.drain_done is None else self.drain_done
            c = NEVER if self.off_after is None else self.off_after
            state = WAY_DRAINING if n <= c else WAY_OFF
            return state, int(n <= x), 0, int(n >= x + 1), int(n <= x + 1)
        p = NEVER if self.power_good is None else self.power_good
        on_from = NEVER if self.power_good is None else p + 1 + self.wake
        state = WAY_ON if n >= on_from else WAY_WAKING
        request = 1 if self.kind == "reset" else int(n >= self.t + 2)
        return state, int(n >= on_from), int(n >= on_from), int(n <= p), request


class SpecModel:
    """Expected outputs of the controller, cycle by cycle, from the specification's rules."""

    def __init__(self, ways, slices):
        self.ways = ways
        self.slices = slices
        self.plans = [WayPlan("reset", 0) for _ in range(ways)]
        self.acks = {}
        self.initial_ack = (1 << ways) - 1
        self.release = None  # first cycle after the last reset edge
        self.open_write = None  # cycle t of a transition without its Q
        self.completions = []  # (t, Q)
        self.ready_from = None
        self.last_write = None
        self.leaving = 0
        self.states = [WAY_WAKING] * ways
        self.rows = {}
        self.resets = set()

    def power_good(self, n):
        """Synchronized power-good in cycle n: the pins sampled at the edge that starts cycle n - 1."""
        return self.acks.get(n - 2, self.initial_ack)

    def faults(self, c):
        """Ways with a supply fault in cycle c: a fall while the RAMs run, or a rise while off."""
        if c not in self.rows:
            return 0
        now = self.power_good(c)
        before = self.power_good(c - 1)
        found = 0
        for w, (state, _, _, shutdown, _) in enumerate(self.rows[c]):
            fell = before >> w & 1 and not now >> w & 1
            rose = now >> w & 1 and not before >> w & 1
            running = state == WAY_ON or (state in (WAY_DRAINING, WAY_WAKING) and not shutdown)
            if (fell and running) or (rose and state == WAY_OFF):
                found |= 1 << w
        return found

    def expect(self, n):
        rows = [plan.expect(n) for plan in self.plans]
        self.rows[n] = rows
        self.rows.pop(n - 4, None)
        self.states = [row[0] for row in rows]
        settled = all(state in (WAY_ON, WAY_OFF) for state in self.states)
        done = 0
        if self.open_write is not None and n >= self.open_write + 1 and settled:
            self.completions.append((self.open_write, n))
            self.open_write = None
            done = 1
        if self.ready_from is None and self.release is not None and n >= self.release \
                and all(state == WAY_ON for state in self.states):
            self.ready_from = n
        built = (1 << self.ways) - 1
        expected = {
            "state": sum(row[0] << (2 * w) for w, row in enumerate(rows)),
            "lookup": sum(row[1] << w for w, row in enumerate(rows)),
            "eligible": sum(row[2] << w for w, row in enumerate(rows)),
            "shutdown": sum(row[3] << w for w, row in enumerate(rows)),
            "power_req": sum(row[4] << w for w, row in enumerate(rows)),
            "power_good": self.power_good(n) & built,
            "done": done,
            "ready": int(self.ready_from is not None and n >= self.ready_from),
            "drain_start": int(self.last_write == n - 1 and self.leaving != 0),
            "drain_ways": self.leaving,
            "fault": 0 if n - 1 in self.resets else self.faults(n - 1),
        }
        return expected

    def record(self, n, rst_n, start, enable, wake, drain_done, ack):
        """Take the inputs of cycle n, which act from cycle n + 1."""
        self.acks[n] = ack
        if not rst_n:
            self.resets.add(n)
            self.plans = [WayPlan("reset", n) for _ in range(self.ways)]
            self.release = n + 1
            self.open_write = None
            self.ready_from = None
            self.last_write = None
            self.leaving = 0
            return
        good = self.power_good(n)
        for w, plan in enumerate(self.plans):
            if n < plan.t + 1:
                continue
            if plan.kind == "leave":
                if plan.drain_done is None and drain_done:
                    plan.drain_done = n
                elif plan.drain_done is not None and plan.off_after is None and n >= plan.drain_done + 1 \
                        and not good >> w & 1:
                    plan.off_after = n
            elif plan.kind in ("join", "reset") and plan.power_good is None and good >> w & 1:
                plan.power_good = n
                plan.wake = wake
        if start:
            leaving = 0
            for w in range(self.ways):
                if self.states[w] == WAY_ON and not enable >> w & 1:
                    self.plans[w] = WayPlan("leave", n)
                    leaving |= 1 << w
                elif self.states[w] == WAY_OFF and enable >> w & 1:
                    self.plans[w] = WayPlan("join", n)
            self.open_write = n
            self.last_write = n
            self.leaving = leaving


class Supply:
    """Switch stand-in: each ack bit follows its request after a delay drawn when the request changes."""

    def __init__(self, ways, rng, rise=(0, 12), fall=(0, 12), late=0.0, late_range=(70, 140)):
        self.ways = ways
        self.rng = rng
        self.rise = rise
        self.fall = fall
        self.late = late
        self.late_range = late_range
        self.ack = (1 << ways) - 1
        self.last_req = (1 << ways) - 1
        self.pending = {}
        self.hold = 0  # ways whose ack the test drives itself

    def delay(self, rising):
        if rising and self.rng.random() < self.late:
            return self.rng.randrange(*self.late_range)
        low, high = self.rise if rising else self.fall
        return self.rng.randrange(low, high + 1)

    def step(self, n, req):
        for w in range(self.ways):
            bit = req >> w & 1
            if bit != self.last_req >> w & 1:
                self.pending[w] = (bit, n + self.delay(bool(bit)))
        self.last_req = req
        for w, (bit, at) in list(self.pending.items()):
            if n >= at:
                del self.pending[w]
                if not self.hold >> w & 1:
                    self.ack = self.ack & ~(1 << w) | bit << w
        return self.ack

    def set(self, w, bit):
        self.ack = self.ack & ~(1 << w) | bit << w


class PowerEnv:
    def __init__(self, dut, seed=1, **supply):
        self.dut = dut
        params = json.loads(os.environ.get("BW_PARAMS", "{}"))
        self.slices = params.get("NUM_SLICES", 8)
        self.ways = params.get("NUM_WAYS", 16)
        self.built = (1 << self.ways) - 1
        self.log = dut._log
        self.rng = random.Random(seed)
        self.model = SpecModel(self.ways, self.slices)
        self.supply = Supply(self.ways, self.rng, **supply)
        self.cycle = 0
        self.checking = False
        self.errors = []
        self.history = {}
        self.stepped = Event()

        # Requests of the test, taken by the next cycle
        self.reset_cycles = 0
        self.write_request = None
        self.write_cycles = []
        self.wake = WAKE_RESET
        self.drain_delay = (1, 40)
        self.drain_at = None
        self.engine_hold = False
        self.drain_cycles = []

    async def start(self, reset_cycles=5):
        self.clock = Clock(self.dut.clk, 10, unit="ns")
        self.clock.start()
        for name in ("start", "enable", "drain_done"):
            getattr(self.dut, name).value = 0
        self.dut.wake.value = WAKE_RESET
        self.dut.way_power_ack.value = self.supply.ack
        self.model.initial_ack = self.supply.ack
        self.dut.rst_n.value = 0
        self.reset_cycles = reset_cycles
        self.loop = cocotb.start_soon(self._run())

        # Check from the second cycle after the first reset edge, once both synchronizer stages hold pins
        await self.cycles(2)
        self.checking = True
        await self.wait_released()

    async def next_cycle(self):
        self.stepped.clear()
        await self.stepped.wait()

    async def cycles(self, count):
        for _ in range(count):
            await self.next_cycle()

    async def wait_released(self):
        while self.reset_cycles:
            await self.next_cycle()

    def read(self):
        dut = self.dut
        slices = int(dut.slice_power.value)
        copies = [slices >> (48 * s) & ((1 << 48) - 1) for s in range(self.slices)]
        return {
            "state": int(dut.state.value),
            "lookup": copies[0] >> 32 & 0xFFFF,
            "eligible": copies[0] >> 16 & 0xFFFF,
            "shutdown": copies[0] & 0xFFFF,
            "copies": copies,
            "power_req": int(dut.power_req.value),
            "pins": int(dut.way_power_req.value),
            "power_good": int(dut.power_good.value),
            "done": int(dut.done.value),
            "ready": int(dut.ready.value),
            "drain_start": int(dut.drain_start.value),
            "drain_ways": int(dut.drain_ways.value),
            "fault": int(dut.fault.value),
        }

    def compare(self, n, seen, expected):
        for key, value in expected.items():
            if seen[key] != value:
                self.errors.append(f"cycle {n}: {key} is {seen[key]:#x}, expected {value:#x}")
        if seen["pins"] != seen["power_req"] & self.built:
            self.errors.append(f"cycle {n}: way_power_req {seen['pins']:#x} differs from power_req")
        if any(copy != seen["copies"][0] for copy in seen["copies"]):
            self.errors.append(f"cycle {n}: slice copies differ")
        if len(self.errors) > 20:
            raise AssertionError("; ".join(self.errors[:8]))

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            n = self.cycle
            seen = self.read()
            self.history[n] = seen
            if self.checking:
                self.compare(n, seen, self.model.expect(n))
            else:
                self.model.expect(n)

            # Reset
            rst_n = int(self.reset_cycles == 0)
            if self.reset_cycles:
                self.reset_cycles -= 1
                self.drain_at = None

            # Engine: done some cycles after each drain start
            drain_done = 0
            if rst_n and seen["drain_start"] and not self.engine_hold:
                self.drain_at = n + self.rng.randrange(self.drain_delay[0], self.drain_delay[1] + 1)
            if rst_n and self.drain_at is not None and n >= self.drain_at:
                drain_done = 1
                self.drain_at = None
                self.drain_cycles.append(n)

            # Register block: one write when asked
            start = 0
            enable = 0
            if rst_n and self.write_request is not None:
                start = 1
                enable = self.write_request
                self.write_request = None
                self.write_cycles.append(n)

            ack = self.supply.step(n, seen["pins"])
            dut.rst_n.value = rst_n
            dut.start.value = start
            dut.enable.value = enable
            dut.wake.value = self.wake
            dut.drain_done.value = drain_done
            dut.way_power_ack.value = ack
            self.model.record(n, rst_n, start, enable, self.wake, drain_done, ack)
            self.stepped.set()

    # Test actions
    def check(self):
        if self.errors:
            raise AssertionError("; ".join(self.errors[:8]))

    async def write(self, enable):
        """Write WAY_ENABLE and return its cycle t."""
        self.write_request = enable
        while self.write_request is not None:
            await self.next_cycle()
        return self.cycle

    async def reset(self, cycles=3):
        self.reset_cycles = cycles
        await self.wait_released()
        return self.cycle + 1

    async def wait_done(self, t, limit=2000):
        """Return Q of the write in cycle t, once the model has it."""
        for _ in range(limit):
            for write, q in self.model.completions:
                if write == t:
                    self.check()
                    return q
            await self.next_cycle()
        raise WatchdogError(f"the write of cycle {t} did not complete within {limit} cycles")

    async def wait_ready(self, limit=2000):
        for _ in range(limit):
            if self.model.ready_from is not None and self.cycle >= self.model.ready_from:
                self.check()
                return self.model.ready_from
            await self.next_cycle()
        raise WatchdogError(f"the ways were not all on within {limit} cycles")

    def on_ways(self):
        return sum(1 << w for w, state in enumerate(self.model.states) if state == WAY_ON)

    def first(self, key, after, test):
        """First cycle after the given one whose sampled outputs pass test(value of key)."""
        for n in sorted(self.history):
            if n > after and test(self.history[n][key]):
                return n
        return None

    def way_state(self, n, w):
        return self.history[n]["state"] >> (2 * w) & 3
