"""Top-level testbench environment of the Basswood LLC."""

import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotb.simtime import get_sim_time

from llc_agents import (
    AR,
    AW,
    B,
    R,
    W,
    MemorySlave,
    SlavePort,
    TestbenchError,
    Txn,
)
from llc_power import PowerSwitches
from llc_defs import (
    DATA_BYTES,
    LINE_BYTES,
    NUM_CORES,
    NUM_PORTS,
    RESP_OKAY,
    RESP_SLVERR,
    SEQ_W,
    COMMIT_FIELDS,
    COMMIT_W,
    REGS,
    Build,
    commit_fields_unknown,
    decode_commit,
    resolve_bits,
    home_slice,
    pattern_line,
)

CLOCK_PERIOD_NS = 2
# Cycle that ends at the last edge at which the logic is reset
LAST_RESET_CYCLE = 0

# Commit record fields that every outcome sets
COMMIT_KNOWN_FIELDS = {"kind", "outcome", "src", "line"}


class WatchdogError(TestbenchError):
    pass


class ShadowMemory:
    """Flat memory view of the cache: a read returns the newest write or the memory pattern.

    A byte written by a write that overlaps the read in time may hold either value. So may a byte of
    two writes that overlapped each other in time, because their commit order is free and their B
    responses may leave in either order.
    """

    def __init__(self):
        self.bytes = {}
        self.inflight = defaultdict(list)
        self.rivals = {}

    def value(self, addr):
        if addr in self.bytes:
            return self.bytes[addr]
        return pattern_line(addr // LINE_BYTES)[addr % LINE_BYTES]

    def write_accepted(self, txn):
        if not txn.supported:
            return
        for addr, value in txn.written_bytes().items():
            self.inflight[addr].append((txn, value))

    def write_done(self, txn, cycle):
        if not txn.supported:
            return
        for addr, value in txn.written_bytes().items():
            entries = self.inflight[addr]
            entries[:] = [entry for entry in entries if entry[0] is not txn]
            if not entries:
                del self.inflight[addr]
            if txn.resp == RESP_OKAY:
                # Writes answered before this one was accepted are older in commit order, later ones may not be
                rivals = [entry for entry in self.rivals.get(addr, ()) if entry[1] >= txn.accept_cycle]
                self.rivals[addr] = rivals + [(value, cycle)]
                self.bytes[addr] = value

    def settle(self, addr, value):
        """Set a byte whose value is known, with no rival writes."""
        self.bytes[addr] = value
        self.rivals.pop(addr, None)

    def allowed(self, addr, read):
        values = {self.value(addr)}
        if addr in self.bytes:
            values.update(value for value, _ in self.rivals.get(addr, ()))
        for txn, value in self.inflight.get(addr, ()):
            values.add(value)
        for value in read.overlap.get(addr, ()):
            values.add(value)
        return values

    def reset_inflight(self):
        self.inflight.clear()
        self.rivals.clear()


class ApbMaster:
    """APB4 requester run from the clock loop."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.current = None
        self.phase = 0
        self.reset()

    def reset(self):
        self.queue.clear()
        self.current = None
        self.phase = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(self.dut, name).value = 0

    def submit(self, write, addr, data=0, strb=0xF):
        request = {"write": write, "addr": addr, "data": data, "strb": strb, "event": Event()}
        self.queue.append(request)
        return request

    @property
    def pending(self):
        return bool(self.queue or self.current)

    def on_cycle(self, cycle):
        dut = self.dut
        if self.current is not None and self.phase == 2 and int(dut.pready.value):
            request = self.current
            request["cycle"] = cycle - 1
            request["pslverr"] = int(dut.pslverr.value)
            request["rdata"] = int(dut.prdata.value)
            request["event"].set()
            if request.get("on_done") is not None:
                request["on_done"](request)
            self.current = None
            dut.psel.value = 0
            dut.penable.value = 0
        elif self.current is not None and self.phase == 1:
            dut.penable.value = 1
            self.phase = 2
            return
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
            dut.paddr.value = self.current["addr"]
            dut.pwrite.value = int(self.current["write"])
            dut.pwdata.value = self.current["data"]
            dut.pstrb.value = self.current["strb"] if self.current["write"] else 0
            dut.psel.value = 1
            dut.penable.value = 0
            self.phase = 1


class CoreModel:
    """Issued-instruction counts of the 32 cores with programmable behaviour."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.counts = [rng.randrange(1 << 16) for _ in range(NUM_CORES)]
        self.rate = [1.0] * NUM_CORES
        self.stall_on_miss = [False] * NUM_CORES
        self.jumps = defaultdict(dict)
        self.fraction = [0.0] * NUM_CORES
        self.history = {}
        self.last_written = None
        self.agents = {}

    def configure(self, core, rate=None, stall_on_miss=None):
        if rate is not None:
            self.rate[core] = rate
        if stall_on_miss is not None:
            self.stall_on_miss[core] = stall_on_miss

    def attach(self, core, agent):
        """Let an agent with a step(next_cycle) method set the count of one core."""
        self.agents[core] = agent

    def jump(self, core, cycle, value):
        """Load a value that the port shows from the given cycle on."""
        self.jumps[cycle][core] = value & 0xFFFF

    def packed(self):
        value = 0
        for core in range(NUM_CORES - 1, -1, -1):
            value = (value << 16) | self.counts[core]
        return value

    def drive(self, next_cycle):
        """Advance the counts that the port shows in next_cycle and drive them."""
        for core in range(NUM_CORES):
            agent = self.agents.get(core)
            if agent is not None:
                self.counts[core] = (self.counts[core] + agent.step(next_cycle)) & 0xFFFF
                continue
            if self.stall_on_miss[core] and self.env.read_misses_outstanding(core):
                continue
            self.fraction[core] += self.rate[core]
            step = int(self.fraction[core])
            if step:
                self.fraction[core] -= step
                self.counts[core] = (self.counts[core] + step) & 0xFFFF
        for core, value in self.jumps.pop(next_cycle, {}).items():
            self.counts[core] = value
        packed = self.packed()
        if packed != self.last_written:
            self.env.dut.core_issued_count.value = packed
            self.last_written = packed
        self.history[next_cycle] = tuple(self.counts)
        self.history.pop(next_cycle - 200000, None)

    def at(self, cycle):
        """Counts that the top registers in the given cycle."""
        return self.history[cycle]


def make_scoreboard(build, issued_at, log):
    """Reference model and scoreboard, or None when switched off explicitly."""
    if os.environ.get("BW_TB_SCOREBOARD", "1") == "0":
        log.warning("scoreboard switched off (BW_TB_SCOREBOARD=0): only the flat memory check runs")
        return None
    from scoreboard import Scoreboard

    shape = {"slices": build.slices, "ways": build.ways, "sets": build.sets, "mshrs": build.mshrs,
             "parts": build.parts, "hist_entries": build.hist_entries}
    # Collecting every mismatch instead of stopping at the first one helps to sort failures
    keep_going = os.environ.get("BW_TB_SCOREBOARD_CONTINUE", "0") == "1"
    return Scoreboard(shape, issued_at=issued_at, log=log.info, raise_on_error=not keep_going)


class LlcEnv:
    def __init__(self, dut, build=None, seed=None, scoreboard=True, external_ports=()):
        self.dut = dut
        self.log = dut._log
        self.build = build or build_from_dut(dut)
        self.slices = self.build.slices
        self.seed = int(os.environ.get("BW_TB_SEED", "1")) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.cycle0_time = 0
        self.ports = [SlavePort(dut, port, random.Random(self.seed * 131 + port), drive=port not in external_ports,
                                env=self)
                      for port in range(NUM_PORTS)]
        self.mems = [MemorySlave(dut, s, random.Random(self.seed * 977 + s), self) for s in range(self.slices)]
        self.apb = ApbMaster(dut)
        self.power = PowerSwitches(dut, self.build.ways, random.Random(self.seed * 613 + 5), self.log)
        self.cores = CoreModel(self, random.Random(self.seed * 31 + 7))
        self.shadow = ShadowMemory()
        self.scoreboard = make_scoreboard(self.build, self.cores.at, self.log) if scoreboard else None
        self.cycle = -1
        self.in_reset = True
        self.watchdog_cycles = 5000
        self.last_progress = 0
        self.error = None
        self.txns = []
        self.outstanding = {}
        self.id_queues = defaultdict(deque)
        self.by_seq = {}
        self.read_seq = [0] * NUM_PORTS
        self.write_seq = [0] * NUM_PORTS
        self.misses_by_core = defaultdict(int)
        self.pending_fills = set()
        self.commits = []
        self.commit_hooks = []
        self.cycle_hooks = []
        self.drive_hooks = []
        self.event_hooks = []
        self.work_checks = []
        self.events = []
        self.record_events = True
        self.log_commits = os.environ.get("BW_TB_LOG_COMMITS", "0") == "1"
        self.check_data = True
        self.counts = defaultdict(int)
        self.progress_every = 0
        self.done_event = Event()
        self._tick_task = None
        self._power_request = 0
        self._commit_valid = dut.tb_commit_valid
        self._commit = dut.tb_commit
        width = len(self._commit)
        if width != COMMIT_W * self.slices:
            raise TestbenchError(f"tb_commit is {width} bits wide, expected {self.slices} records of {COMMIT_W} "
                                 f"bits with the fields {[name for name, _ in COMMIT_FIELDS]}")
        self._s_fire = dut.tb_s_fire
        self._m_fire = dut.tb_m_fire

    # Setup

    async def start(self, reset_cycles=8, wait_init=True, on_release=None):
        self.dut.rst_n.value = 0
        self.dut.core_issued_count.value = self.cores.packed()
        self.power.start()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        self._tick_task = cocotb.start_soon(self._tick())
        cocotb.start_soon(self._fall())
        await self.reset(reset_cycles, wait_init, on_release)

    async def reset(self, cycles=8, wait_init=True, on_release=None):
        """Hold reset for the given cycles; cycle 0 starts at the first edge that sees it released.

        on_release runs after the agents were cleared and before rst_n rises, so that requests it
        queues are presented from cycle 0 on.
        """
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        # Release at the falling edge. At the last reset edge the clock loop may run after this task,
        # and it would then count that edge as cycle 0.
        await FallingEdge(self.dut.clk)
        self._abandon()
        if on_release is not None:
            on_release()
        self.dut.rst_n.value = 1
        self.power.released()
        for port in self.ports:
            port.release()
        self.cycle0_time = get_sim_time(unit="ps") + CLOCK_PERIOD_NS * 500
        self.cycle = -1
        self.cores.history = {0: tuple(self.cores.counts)}
        self.in_reset = False
        self.last_progress = 0
        if self.scoreboard is not None:
            self.scoreboard.reset(0)
        await RisingEdge(self.dut.clk)
        if wait_init:
            await self.wait_init()

    def _abandon(self):
        for port in self.ports:
            port.reset()
        for mem in self.mems:
            mem.reset()
        self.apb.reset()
        self.shadow.reset_inflight()
        for txn in list(self.outstanding.values()):
            txn.abandoned = True
        self.outstanding.clear()
        self.id_queues.clear()
        self.by_seq.clear()
        self.read_seq = [0] * NUM_PORTS
        self.write_seq = [0] * NUM_PORTS
        self.misses_by_core.clear()
        self.pending_fills.clear()

    async def wait_init(self, limit=None):
        """Poll the initialization status until every slice reports done."""
        limit = limit or (self.build.sets * 2 + self.build.hist_entries // 16 + 2000)
        start = self.cycle
        while True:
            value = await self.reg_read(0x0008)
            if value & 1:
                if self.scoreboard is not None:
                    self.scoreboard.init_seen = True
                break
            if self.cycle - start > limit:
                raise WatchdogError(f"initialization not done after {limit} cycles")
            await self.cycles(32)
        self.log.info("initialization done in cycle %d", self.cycle)

    # Clock loop

    def now(self):
        """The cycle that the latest rising edge started, at any point of the cycle."""
        return int((get_sim_time(unit="ps") - self.cycle0_time) // (CLOCK_PERIOD_NS * 1000))

    async def _fall(self):
        clk = self.dut.clk
        while True:
            await FallingEdge(clk)
            if self.in_reset or self.cycle < 0:
                continue
            try:
                for mem in self.mems:
                    mem.on_fall(self.cycle)
            except Exception as error:
                self.error = error
                self.done_event.set()
                raise

    async def _tick(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            if self.in_reset:
                self.power.step(None, self.power.read_request(), in_reset=True)
                continue
            self.cycle += 1
            cycle = self.cycle
            try:
                self._sample(cycle)
                self._sample_power(cycle)
                for hook in self.cycle_hooks:
                    hook(cycle)
                self._drive(cycle)
            except Exception as error:
                self.error = error
                self.done_event.set()
                self._dump_context()
                raise

    def _sample(self, cycle):
        # The logic is reset two edges after rst_n, so cycles -1 and 0 may still run on the state from before
        # the reset. Cycle 0 ends at the last reset edge, and no handshake or commit of those cycles counts.
        if cycle <= LAST_RESET_CYCLE + 1:
            self._s_bits = 0
            self._m_bits = 0
            self.last_progress = cycle
            return
        s_fire = int(self._s_fire.value)
        m_fire = int(self._m_fire.value)
        self._s_bits = s_fire
        self._m_bits = m_fire
        if s_fire:
            self.last_progress = cycle
            for port in range(NUM_PORTS):
                bits = [(s_fire >> (channel * NUM_PORTS + port)) & 1 for channel in range(5)]
                if any(bits):
                    self._port_handshakes(cycle - 1, port, bits)
        commit_valid = int(self._commit_valid.value)
        if commit_valid:
            # Fields that an outcome does not use may be unknown on a four-state simulator
            packed, unknown = resolve_bits(str(self._commit.value))
            width = COMMIT_W
            for s in range(self.slices):
                if commit_valid >> s & 1:
                    record = decode_commit((packed >> (s * width)) & ((1 << width) - 1))
                    record_unknown = commit_fields_unknown((unknown >> (s * width)) & ((1 << width) - 1))
                    if set(record_unknown) & COMMIT_KNOWN_FIELDS:
                        raise AssertionError(f"slice {s} commit record in cycle {cycle - 1} has unknown "
                                             f"fields {record_unknown}")
                    record["unknown"] = record_unknown
                    self._commit_seen(cycle - 1, s, record)
                    # Replays alone are no progress, so a replay loop still trips the watchdog
                    if record["outcome_name"] != "replay":
                        self.last_progress = cycle
        if m_fire:
            self.last_progress = cycle
        if not (self.apb.pending or self.outstanding or any(port.pending for port in self.ports)
                or any(check() for check in self.work_checks)):
            self.last_progress = cycle
        if cycle - self.last_progress > self.watchdog_cycles:
            raise WatchdogError(
                f"no progress for {self.watchdog_cycles} cycles at cycle {cycle}, "
                f"{len(self.outstanding)} transactions outstanding: "
                + "; ".join(txn.describe() for txn in list(self.outstanding.values())[:4]))
        if self.progress_every and cycle % self.progress_every == 0:
            self.log.info("cycle %d: %d reads and %d writes done, %d outstanding", cycle,
                          self.counts["reads_done"], self.counts["writes_done"], len(self.outstanding))

    def _sample_power(self, cycle):
        # The pins of the cycle just ended, with the power-good that the switches drove in it
        self._power_request = self.power.read_request()
        if self.scoreboard is not None:
            irq, irq_unknown = resolve_bits(str(self.dut.irq.value))
            _, request_unknown = resolve_bits(str(self.dut.way_power_req.value))
            unknown = request_unknown & 0xFFFF | int(bool(irq_unknown)) << 16
            self.scoreboard.pins(cycle - 1, self._power_request, self.power.ack, None if irq_unknown else irq, unknown)

    def _drive(self, cycle):
        s_fire = self._s_bits
        m_fire = self._m_bits
        for port in self.ports:
            index = port.index
            port.on_cycle(cycle, [(s_fire >> (channel * NUM_PORTS + index)) & 1 for channel in range(5)])
        for mem in self.mems:
            index = mem.index
            mem.on_cycle(cycle, [(m_fire >> (channel * self.slices + index)) & 1 for channel in range(5)])
        self.apb.on_cycle(cycle)
        self.power.step(cycle, self._power_request)
        self.cores.drive(cycle + 1)
        # Agents that use a channel only in cycles that the drivers above leave free
        for hook in self.drive_hooks:
            hook(cycle, m_fire)

    # Port monitors

    def _port_handshakes(self, hs, port, bits):
        agent = self.ports[port]
        pins = agent.pins
        if bits[AR]:
            txn = self._observed(agent, "ar")
            self._accept(hs, txn, self.read_seq)
        if bits[AW]:
            txn = self._observed(agent, "aw")
            self._accept(hs, txn, self.write_seq)
            agent.w_owner.append(txn)
            while agent.w_early and len(txn.beats) < txn.length + 1:
                txn.beats.append(agent.w_early.popleft())
            if len(txn.beats) == txn.length + 1:
                agent.w_owner.popleft()
                self.shadow.write_accepted(txn)
        if bits[W]:
            if agent.drive:
                agent.w_accepted()
            data, strb, last = pins.get("wdata"), pins.get("wstrb"), pins.get("wlast")
            if self.scoreboard is not None:
                self.scoreboard.w_beat(hs, port, data, strb, last)
            if agent.w_owner:
                txn = agent.w_owner[0]
                txn.beats.append((data, strb))
                if bool(last) != (len(txn.beats) == txn.length + 1):
                    raise TestbenchError(f"WLAST {last} on beat {len(txn.beats)} of {txn.describe()}")
                if last:
                    agent.w_owner.popleft()
                    self.shadow.write_accepted(txn)
            else:
                agent.w_early.append((data, strb))
        if bits[R]:
            self._read_beat(hs, port, pins.get("rid"), pins.get("rdata"), pins.get("rresp"), pins.get("rlast"))
        if bits[B]:
            self._write_resp(hs, port, pins.get("bid"), pins.get("bresp"))

    def _observed(self, agent, prefix):
        """The request seen on an address channel; the beats of a write are taken from W."""
        pins = agent.pins
        fields = {name: pins.get(f"{prefix}{name}") for name in ("id", "addr", "len", "size", "burst", "user", "lock")}
        seen = Txn(prefix == "aw", fields["addr"], fields["len"], fields["size"], fields["burst"], id=fields["id"],
                   user=fields["user"], port=agent.index, lock=fields["lock"])
        if not agent.drive:
            self.txns.append(seen)
            return seen
        driven = agent.accepted(prefix)
        if driven is None:
            raise TestbenchError(f"port {agent.index}: {prefix.upper()} handshake without a request")
        if (seen.id, seen.addr, seen.length, seen.size, seen.burst, seen.user) != (
                driven.id, driven.addr, driven.length, driven.size, driven.burst, driven.user):
            raise TestbenchError(f"port {agent.index}: {prefix.upper()} payload {seen.describe()} differs from "
                                 f"{driven.describe()}")
        driven.beats = []
        return driven

    def _accept(self, hs, txn, seq_counters):
        txn.accept_cycle = hs
        txn.seq = seq_counters[txn.port]
        seq_counters[txn.port] = (txn.seq + 1) % (1 << SEQ_W)
        txn.overlap = defaultdict(set)
        key = (txn.port, txn.write, txn.seq)
        if key in self.by_seq:
            raise TestbenchError(f"sequence number {txn.seq} reused on port {txn.port} while outstanding")
        self.by_seq[key] = txn
        self.outstanding[id(txn)] = txn
        self.id_queues[(txn.port, txn.write, txn.id)].append(txn)
        self.counts["writes_accepted" if txn.write else "reads_accepted"] += 1
        if self.scoreboard is not None:
            hook = self.scoreboard.aw_accepted if txn.write else self.scoreboard.ar_accepted
            hook(hs, txn.port, txn.id, txn.addr, txn.length, txn.size, txn.burst, txn.user, txn.lock)

    def _head(self, port, write, ident):
        queue = self.id_queues.get((port, write, ident))
        return queue[0] if queue else None

    def _read_beat(self, hs, port, ident, data, resp, last):
        txn = self._head(port, False, ident)
        if txn is None:
            raise TestbenchError(f"port {port}: R beat with ID {ident:#x} and no read outstanding")
        if txn.first_cycle is None:
            txn.first_cycle = hs
        txn.read_beats.append((hs, data.to_bytes(DATA_BYTES, "little"), resp, last))
        if self.scoreboard is not None:
            self.scoreboard.r_beat(hs, port, ident, data, resp, last)
        expected_last = len(txn.read_beats) == txn.length + 1
        if bool(last) != expected_last:
            raise TestbenchError(f"RLAST {last} on beat {len(txn.read_beats)} of {txn.describe()}")
        if last:
            txn.resp = max(beat[2] for beat in txn.read_beats)
            self._finish(hs, txn)

    def _write_resp(self, hs, port, ident, resp):
        txn = self._head(port, True, ident)
        if txn is None:
            raise TestbenchError(f"port {port}: B with ID {ident:#x} and no write outstanding")
        if len(txn.beats) < txn.length + 1:
            raise TestbenchError(f"B before the last W beat of {txn.describe()}")
        txn.resp = resp
        if self.scoreboard is not None:
            self.scoreboard.b_resp(hs, port, ident, resp)
        self._note_overlap(txn)
        self.shadow.write_done(txn, hs)
        self._finish(hs, txn)

    def _note_overlap(self, write):
        """Let reads in flight also accept the values that this write replaces."""
        if not write.supported or write.resp != RESP_OKAY:
            return
        written = write.written_bytes()
        lines = {addr // LINE_BYTES for addr in written}
        for txn in self.outstanding.values():
            if txn.write or not txn.supported or txn.addr // LINE_BYTES not in lines:
                continue
            for addr in written:
                txn.overlap[addr].update(self.shadow.allowed(addr, txn))

    def _finish(self, hs, txn):
        txn.done_cycle = hs
        if self.ports[txn.port].drive:
            self.ports[txn.port].answered(txn.write)
        self.id_queues[(txn.port, txn.write, txn.id)].popleft()
        del self.outstanding[id(txn)]
        del self.by_seq[(txn.port, txn.write, txn.seq)]
        if txn.missed and not txn.write:
            self.misses_by_core[txn.requester] -= 1
        self.counts["writes_done" if txn.write else "reads_done"] += 1
        self._check_response(txn)
        if txn.on_done is not None:
            txn.on_done(txn)
        if not self.outstanding:
            self.done_event.set()

    def _check_response(self, txn):
        expected_resp = RESP_OKAY if txn.supported else RESP_SLVERR
        expected_resp = getattr(txn, "expect_resp", expected_resp)
        if txn.supported and txn.resp == RESP_SLVERR and getattr(txn, "error_allowed", False):
            return
        if txn.resp != expected_resp:
            raise TestbenchError(f"response {txn.resp} to {txn.describe()}, expected {expected_resp}")
        if txn.write or not self.check_data:
            return
        if txn.supported and txn.resp == RESP_SLVERR:
            return
        if not txn.supported:
            for _, data, resp, _ in txn.read_beats:
                if resp != RESP_SLVERR:
                    raise TestbenchError(f"unsupported {txn.describe()} beat answered {resp}")
            return
        for addr, value in txn.read_bytes().items():
            allowed = self.shadow.allowed(addr, txn)
            if value not in allowed:
                raise TestbenchError(
                    f"{txn.describe()} accepted in cycle {txn.accept_cycle}: byte {addr:#x} read "
                    f"{value:#04x}, expected one of {sorted(hex(v) for v in allowed)}")

    def _commit_seen(self, cycle, s, record):
        record["cycle"] = cycle
        record["slice"] = s
        self.commits.append(record)
        if len(self.commits) > 50000:
            del self.commits[:10000]
        self.counts["commits"] += 1
        if self.log_commits:
            self.log.info("commit %d s%d %s %s src %s evict %d line %#x way %d mshr %d port %d%s seq %d", cycle, s,
                          record["kind_name"], record["outcome_name"], record["src_name"], record["evict"],
                          record["line"], record["way"], record["mshr"], record["tag_port"],
                          "w" if record["tag_write"] else "r", record["seq"])
        if record["outcome_name"] in ("miss", "self_fill"):
            self.pending_fills.add((s, record["mshr"]))
        elif record["kind_name"] == "fill":
            self.pending_fills.discard((s, record["mshr"]))
        if record["kind_name"] in ("read", "write"):
            txn = self.by_seq.get((record["tag_port"], record["tag_write"] == 1, record["seq"]))
            if txn is not None:
                txn.commits.append(record)
                if record["outcome_name"] in ("miss", "merge") and not txn.write and not txn.missed:
                    txn.missed = True
                    self.misses_by_core[txn.requester] += 1
        if self.scoreboard is not None:
            self.scoreboard.commit(cycle, s, **{name: record[name] for name, _ in COMMIT_FIELDS})
        for hook in self.commit_hooks:
            hook(record)

    def _dump_context(self, count=40):
        """Log the latest commit records and memory events to help reduce a failure to a case."""
        sets = self.build.sets
        self.log.info("last %d commit records (cycle slice kind outcome src evict line set way mshr tag seq):", count)
        for record in self.commits[-count:]:
            self.log.info("  %d s%d %s %s %s %d %#x set %d way %d mshr %d port %d%s entry %d seq %d",
                          record["cycle"], record["slice"], record["kind_name"], record["outcome_name"],
                          record["src_name"], record["evict"], record["line"], record["line"] % sets,
                          record["way"], record["mshr"], record["tag_port"], "w" if record["tag_write"] else "r",
                          record["tag_entry"], record["seq"])
        self.log.info("last %d memory events:", count // 2)
        for event in self.events[-(count // 2):]:
            self.log.info("  %s", " ".join(hex(value) if isinstance(value, int) and value > 4096 else str(value)
                                           for value in event[:6]))

    def event(self, name, *args):
        if self.record_events:
            self.events.append((name,) + args)
            if len(self.events) > 20000:
                del self.events[:5000]
        if self.scoreboard is not None:
            getattr(self.scoreboard, name)(*args)
        for hook in self.event_hooks:
            hook(name, *args)

    def read_misses_outstanding(self, core):
        return self.misses_by_core.get(core, 0) > 0

    # Test interface

    def send(self, port, txn):
        self.txns.append(txn)
        self.ports[port].send(txn)
        self.done_event.clear()
        return txn

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
        self._raise_error()

    def _raise_error(self):
        if self.error is not None:
            raise self.error

    @property
    def busy(self):
        return bool(self.outstanding) or any(port.pending for port in self.ports)

    async def drain(self, limit=200000):
        """Wait until every request sent so far has its response."""
        start = self.cycle
        while self.busy:
            await RisingEdge(self.dut.clk)
            self._raise_error()
            if self.cycle - start > limit:
                raise WatchdogError(f"drain not finished after {limit} cycles")
        self._raise_error()

    async def drain_memory(self, limit=20000):
        """Wait until every memory port is idle, write-backs included."""
        await self.drain()
        start = self.cycle
        quiet = 0
        while quiet < 64:
            await RisingEdge(self.dut.clk)
            self._raise_error()
            quiet = 0 if any(mem.busy or mem.requesting(self.cycle) for mem in self.mems) else quiet + 1
            if self.cycle - start > limit:
                raise WatchdogError(f"memory not idle after {limit} cycles")

    async def reg_write(self, addr, data, strb=0xF, settle=4):
        """APB write; waits until a following read of slice status shows its effect.

        The scoreboard takes the write in the cycle after its access phase,
        before any op that the write starts can commit, and the PSLVERR seen
        decides a refusal that the model cannot predict.
        """
        request = self.apb.submit(True, addr, data, strb)
        if self.scoreboard is not None:
            request["on_done"] = self._write_done
        await self._apb_wait(request)
        if request.get("mismatch"):
            raise TestbenchError(request["mismatch"])
        if settle:
            await self.cycles(settle)
        return request["pslverr"]

    def _write_done(self, request):
        refused = bool(request["pslverr"])
        expected = self.scoreboard.reg_write(request["cycle"], request["addr"], request["data"], request["strb"],
                                             pslverr=refused)
        if expected is not None and bool(expected) != refused:
            request["mismatch"] = (f"APB write {request['addr']:#06x} = {request['data']:#x} in cycle "
                                   f"{request['cycle']}: PSLVERR {int(refused)}, expected {int(bool(expected))}")

    async def reg_read(self, addr, check=True):
        request = self.apb.submit(False, addr)
        await self._apb_wait(request)
        if request["pslverr"] and check:
            raise TestbenchError(f"APB read {addr:#06x} answered PSLVERR")
        if self.scoreboard is not None:
            expected, mask = self.scoreboard.reg_read_bits(request["cycle"], addr)
            if (expected ^ request["rdata"]) & mask:
                raise TestbenchError(f"APB read {addr:#06x} in cycle {request['cycle']}: {request['rdata']:#x}, "
                                     f"expected {expected:#x} in the bits {mask:#x}")
        return request["rdata"]

    async def _apb_wait(self, request, limit=64):
        start = self.cycle
        while not request["event"].is_set():
            await RisingEdge(self.dut.clk)
            self._raise_error()
            if self.cycle - start > limit:
                raise WatchdogError(f"APB access to {request['addr']:#06x} not answered in {limit} cycles")

    def trace_line(self, line):
        """Log every commit record and request of one line."""
        for record in self.commits:
            if record["line"] == line:
                self.log.info("line %#x: cycle %d %s %s src %s evict %d way %d mshr %d port %d%s seq %d", line,
                              record["cycle"], record["kind_name"], record["outcome_name"], record["src_name"],
                              record["evict"], record["way"], record["mshr"], record["tag_port"],
                              "w" if record["tag_write"] else "r", record["seq"])
        for txn in self.txns:
            if txn.addr // LINE_BYTES == line and txn.accept_cycle is not None:
                self.log.info("line %#x: %s seq %d accepted %d done %s", line, txn.describe(), txn.seq,
                              txn.accept_cycle, txn.done_cycle)

    async def end(self, limit=20000):
        """Let every response, fill and memory write finish, then run the end-of-test checks."""
        await self.drain()
        start = self.cycle
        while self.pending_fills:
            await RisingEdge(self.dut.clk)
            self._raise_error()
            if self.cycle - start > limit:
                raise WatchdogError(f"{len(self.pending_fills)} misses not filled after {limit} cycles: "
                                    f"{sorted(self.pending_fills)[:8]}")
        await self.drain_memory()
        self.check_drained_memory()
        self.finish()

    def check_drained_memory(self):
        """Check that memory holds every line that a drain wrote back, unless the cache holds it dirty again.

        Call it while the memory ports are idle. Returns the number of lines compared.
        """
        if self.scoreboard is None:
            return 0
        lines = self.scoreboard.drained_lines()
        if not lines:
            return 0
        compared = self.scoreboard.check_memory(
            lambda line: self.mems[home_slice(line, self.slices)].line_data(line), lines)
        self.log.info("memory holds %d of %d lines written back by drains, the rest are dirty in the cache",
                      len(compared), len(lines))
        return len(compared)

    def finish(self):
        """End-of-test checks."""
        for line in os.environ.get("BW_TB_TRACE_LINES", "").split(","):
            if line:
                self.trace_line(int(line, 0))
        self._raise_error()
        if self.outstanding:
            raise TestbenchError(f"{len(self.outstanding)} transactions still outstanding")
        if self.scoreboard is not None:
            errors = getattr(self.scoreboard, "errors", [])
            if errors:
                kinds = defaultdict(int)
                for error in errors:
                    kinds[str(error).split("\n")[0].split(": ", 1)[-1]] += 1
                for kind, count in sorted(kinds.items(), key=lambda item: -item[1]):
                    self.log.info("scoreboard: %d x %s", count, kind)
            self.scoreboard.finish(self.cycle)
        self.log.info("done: %d reads, %d writes, %d commits, %d memory reads, %d memory writes",
                      self.counts["reads_done"], self.counts["writes_done"], self.counts["commits"],
                      sum(mem.stats["reads"] for mem in self.mems),
                      sum(mem.stats["writes"] for mem in self.mems))

    # Address helpers

    def addr_for(self, slice_index, set_index, tag, offset=0):
        """Byte address of a line with the given home slice, set and tag bits above the set."""
        set_bits = self.build.sets.bit_length() - 1
        for extra in range(1 << 16):
            line = ((tag * 4096 + extra) << set_bits) | set_index
            line &= (1 << 42) - 1
            if home_slice(line, self.slices) == slice_index:
                return line * LINE_BYTES + offset
        raise TestbenchError("no line found for the slice")

    def lines_in_slice(self, slice_index, count, start=0x1000, stride=1):
        result = []
        line = start
        while len(result) < count:
            if home_slice(line, self.slices) == slice_index:
                result.append(line)
            line += stride
        return result


def build_from_dut(dut):
    def param(name, default):
        try:
            return int(getattr(dut, name).value)
        except Exception:
            return int(os.environ.get(f"BW_TB_{name}", default))

    return Build(
        os.environ.get("BW_TB_BUILD", "default"),
        param("NUM_SLICES", 8),
        param("NUM_WAYS", 16),
        param("NUM_SETS", 2048),
        param("NUM_MSHRS", 48),
        param("NUM_PARTS", 16),
        param("HIST_ENTRIES", 16384),
    )


MODE_AUTO = 0
MODE_FORCE_ON = 1
MODE_FORCE_OFF = 2
PART_MAP_PER_REG = 8


class Registers:
    """Register access by field, with the layouts of the register table."""

    def __init__(self, env):
        self.env = env
        self.regs = REGS

    async def write(self, name, value, strb=0xF):
        return await self.env.reg_write(self.regs[name], value, strb)

    async def read(self, name):
        return await self.env.reg_read(self.regs[name])

    async def set_limits(self, lower, upper):
        return await self.write("thresh_limits", lower | upper << 16)

    async def set_band(self, lower, upper):
        return await self.write("band", lower | upper << 16)

    async def set_way_mask(self, part, mask):
        return await self.env.reg_write(self.regs["way_mask_base"] + 4 * part, mask)

    async def set_part(self, user, part):
        addr = self.regs["part_map_base"] + 4 * (user // PART_MAP_PER_REG)
        value = await self.env.reg_read(addr)
        shift = 4 * (user % PART_MAP_PER_REG)
        value = (value & ~(0xF << shift)) | (part << shift)
        return await self.env.reg_write(addr, value)

    async def slice_status(self, s):
        """Threshold and CS state of one slice; the layout follows slice_status_t."""
        value = await self.env.reg_read(self.regs["slice_status_base"] + 4 * s)
        return {"thresh": value & 0xFFFF, "cs_on": value >> 16 & 1, "init_done": value >> 17 & 1}

