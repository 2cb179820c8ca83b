"""Port drivers and the memory model."""

import logging
import random
from collections import deque
from dataclasses import dataclass, field

from cocotbext.axi import AxiBus, AxiSlaveRead, AxiSlaveWrite
from cocotbext.axi.axi_channels import (
    AxiARSource,
    AxiARTransaction,
    AxiAWSource,
    AxiAWTransaction,
    AxiBSink,
    AxiRSink,
    AxiWSource,
    AxiWTransaction,
)

from llc_defs import (
    BURST_INCR,
    DATA_BYTES,
    LINE_BYTES,
    RESP_OKAY,
    RESP_SLVERR,
    beat_lanes,
    burst_supported,
    pattern_line,
)

AR, AW, W, R, B = range(5)
CHANNELS = ("ar", "aw", "w", "r", "b")


class TestbenchError(Exception):
    pass


class HoldCheck:
    """A valid that met a low ready must stay high with the same payload in the next cycle."""

    def __init__(self, pins, where, valid, ready, payload):
        self.pins = pins
        self.where = where
        self.valid = valid
        self.ready = ready
        self.payload = payload
        self.held = None

    def sample(self, cycle):
        """Call at the edge that ends cycle - 1, before the ready of the next cycle is driven."""
        # A valid of cycle 0, which ends at the last reset edge, need not be held into cycle 1
        if cycle <= 1:
            self.held = None
            return
        pins = self.pins
        ready = pins.get(self.ready)
        if self.held is None and ready:
            return
        valid = pins.get(self.valid)
        if self.held is not None:
            seen = tuple(pins.get(name) for name in self.payload)
            if not valid or seen != self.held:
                raise TestbenchError(f"{self.where}: {self.valid} dropped or payload changed while "
                                     f"{self.ready} was low, cycle {cycle - 1}")
        self.held = tuple(pins.get(name) for name in self.payload) if valid and not ready else None

    def reset(self):
        self.held = None


class Pins:
    """Signal handles of one AXI port, written only when the value changes."""

    def __init__(self, dut, prefix, names):
        self.handles = {name: getattr(dut, f"{prefix}_{name}") for name in names}
        self.last = {}

    def set(self, name, value):
        if self.last.get(name) != value:
            self.handles[name].value = value
            self.last[name] = value

    def get(self, name):
        return int(self.handles[name].value)

    def forget(self):
        self.last.clear()


@dataclass(eq=False)
class Txn:
    write: bool
    addr: int
    length: int = 0
    size: int = 5
    burst: int = BURST_INCR
    id: int = 0
    user: int = 0
    beats: list = field(default_factory=list)
    port: int = -1
    lock: int = 0
    accept_cycle: int = None
    seq: int = None
    w_sent: int = 0
    read_beats: list = field(default_factory=list)
    resp: int = None
    first_cycle: int = None
    done_cycle: int = None
    commits: list = field(default_factory=list)
    missed: bool = False
    on_done: object = None

    @property
    def supported(self):
        return burst_supported(self.addr, self.length, self.size, self.burst)

    @property
    def lanes(self):
        return beat_lanes(self.addr, self.length, self.size, self.burst)

    @property
    def done(self):
        return self.done_cycle is not None

    @property
    def requester(self):
        return self.user & 0x1F

    @property
    def io(self):
        return bool(self.user & 0x20)

    def read_bytes(self):
        """Bytes returned by a finished read, keyed by byte address."""
        result = {}
        for lanes, (_, data, _, _) in zip(self.lanes, self.read_beats):
            for byte in lanes:
                result[byte] = data[byte % DATA_BYTES]
        return result

    def written_bytes(self):
        """Bytes with strobes set, keyed by byte address."""
        result = {}
        for lanes, (data, strb) in zip(self.lanes, self.beats):
            for byte in lanes:
                lane = byte % DATA_BYTES
                if strb >> lane & 1:
                    result[byte] = (data >> (8 * lane)) & 0xFF
        return result

    def describe(self):
        kind = "write" if self.write else "read"
        return (f"{kind} port {self.port} id {self.id:#x} addr {self.addr:#x} len {self.length} "
                f"size {self.size} burst {self.burst} user {self.user:#x}")


def make_write(addr, values, length=0, size=5, burst=BURST_INCR, **kwargs):
    """Build a write whose strobes cover exactly the bytes of values (dict address -> byte)."""
    txn = Txn(True, addr, length, size, burst, **kwargs)
    for lanes in txn.lanes:
        data = 0
        strb = 0
        for byte in lanes:
            if byte in values:
                lane = byte % DATA_BYTES
                data |= values[byte] << (8 * lane)
                strb |= 1 << lane
        txn.beats.append((data, strb))
    return txn


def quiet(*components):
    """Keep the per-burst messages of cocotbext-axi out of the test log."""
    for component in components:
        component.log.setLevel(logging.ERROR)


def zero_payload(bus, valid):
    """Drive every payload signal of a channel low, where cocotbext-axi starts them unknown."""
    for name in list(bus._signals) + list(bus._optional_signals):
        if name != valid and hasattr(bus, name):
            getattr(bus, name).setimmediatevalue(0)


class Pauses:
    """Pause generators of cocotbext-axi channels, fed by a test that is asked every cycle."""

    def __init__(self, env):
        self.env = env

    def generator(self, paused):
        # Ask for the cycle after the edge, because a channel applies a pause one edge later
        env = self.env
        while True:
            yield bool(paused(env.cycle + 1 if env is not None else 0))

    def set(self, channel, paused):
        if paused is None:
            channel.clear_pause_generator()
            channel.pause = False
        else:
            channel.set_pause_generator(self.generator(paused))


class SlavePort:
    """One slave port of the cache, driven by cocotbext-axi channel sources and sinks.

    Each request is one AR or AW with exactly the fields of its Txn and, for a write, exactly its
    beats and strobes, so that tests can send bursts that the cache must refuse. The gaps and the
    R and B ready patterns are pause generators of those channels.
    """

    def __init__(self, dut, index, rng, drive=True, env=None):
        self.index = index
        self.rng = rng
        self.drive = drive
        self.pins = Pins(dut, f"s{index}_axi", [
            "arvalid", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
            "arqos", "arregion", "aruser", "awvalid", "awid", "awaddr", "awlen", "awsize", "awburst",
            "awlock", "awcache", "awprot", "awqos", "awregion", "awuser", "wvalid", "wdata", "wstrb",
            "wlast", "rready", "bready", "rvalid", "rid", "rdata", "rresp", "rlast", "bvalid", "bid", "bresp",
            "arready", "awready", "wready",
        ])
        self.user_width = len(self.pins.handles["awuser"])
        self.holds = [
            HoldCheck(self.pins, f"slave port {index} R", "rvalid", "rready", ("rid", "rdata", "rresp", "rlast")),
            HoldCheck(self.pins, f"slave port {index} B", "bvalid", "bready", ("bid", "bresp")),
        ]
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_txns = deque()
        self.pauses = Pauses(env)
        self._gaps = {"ar": 0.0, "aw": 0.0, "w": 0.0}
        self._ready_fns = {"r": None, "b": None}
        self.paused = {}
        self.running = set()
        self.open = {"r": 0, "b": 0}
        self.channels = {}
        if drive:
            bus = AxiBus.from_prefix(dut, f"s{index}_axi")
            self.channels = {
                "ar": AxiARSource(bus.read.ar, dut.clk),
                "aw": AxiAWSource(bus.write.aw, dut.clk),
                "w": AxiWSource(bus.write.w, dut.clk),
                "r": AxiRSink(bus.read.r, dut.clk),
                "b": AxiBSink(bus.write.b, dut.clk),
            }
            quiet(*self.channels.values())
            zero_payload(bus.read.ar, "arvalid")
            zero_payload(bus.write.aw, "awvalid")
            zero_payload(bus.write.w, "wvalid")
        self.reset()

    def reset(self):
        """Hold the channels in reset and drop every request; release() lets them run again.

        The channels follow this call rather than rst_n, so that a test can drive the pins itself
        while rst_n is low, and requests queued at the release are presented from cycle 0 on.
        """
        self.w_owner = deque()
        self.w_early = deque()
        for hold in self.holds:
            hold.reset()
        if not self.drive:
            return
        self.ar_queue.clear()
        self.aw_queue.clear()
        self.w_txns.clear()
        self.open = {"r": 0, "b": 0}
        self._run_pauses()
        for name, channel in self.channels.items():
            channel.assert_reset(True)
            channel.clear()
            if name in ("ar", "aw", "w"):
                channel.valid.value = 0

    def release(self):
        for channel in self.channels.values():
            channel.assert_reset(False)

    # Gaps and ready patterns

    def _set_gap(self, name, probability):
        self._gaps[name] = probability
        rng = self.rng
        self.paused[name] = (lambda cycle: rng.random() < probability) if probability else None
        self._stop_pause(name)
        self._run_pauses()

    def _set_ready(self, name, function):
        self._ready_fns[name] = function
        self.paused[name] = None if function is None else (lambda cycle: not function(cycle))
        self._stop_pause(name)
        self._run_pauses()

    def _stop_pause(self, name):
        if name in self.running:
            self.pauses.set(self.channels[name], None)
            self.running.discard(name)

    def _run_pauses(self):
        """Run the pause generator of a channel only while the channel has work.

        A channel without requests to send or responses to wait for ignores its pause, and a
        generator costs a coroutine step every cycle.
        """
        if not self.drive:
            return
        busy = {"ar": bool(self.ar_queue), "aw": bool(self.aw_queue), "w": bool(self.w_txns),
                "r": self.open["r"] > 0, "b": self.open["b"] > 0}
        for name, paused in self.paused.items():
            wanted = paused is not None and busy[name]
            if wanted and name not in self.running:
                self.pauses.set(self.channels[name], paused)
                self.running.add(name)
            elif not wanted and name in self.running:
                self._stop_pause(name)

    ar_gap = property(lambda self: self._gaps["ar"], lambda self, value: self._set_gap("ar", value))
    aw_gap = property(lambda self: self._gaps["aw"], lambda self, value: self._set_gap("aw", value))
    w_gap = property(lambda self: self._gaps["w"], lambda self, value: self._set_gap("w", value))
    rready_fn = property(lambda self: self._ready_fns["r"], lambda self, value: self._set_ready("r", value))
    bready_fn = property(lambda self: self._ready_fns["b"], lambda self, value: self._set_ready("b", value))

    # Requests

    def send(self, txn):
        txn.port = self.index
        if txn.user >> self.user_width:
            raise TestbenchError(f"user {txn.user:#x} does not fit the {self.user_width}-bit user signal "
                                 f"of port {self.index}")
        prefix = "aw" if txn.write else "ar"
        fields = {"id": txn.id, "addr": txn.addr, "len": txn.length, "size": txn.size, "burst": txn.burst,
                  "lock": txn.lock, "user": txn.user}
        request = (AxiAWTransaction if txn.write else AxiARTransaction)(
            **{prefix + name: value for name, value in fields.items()})
        if txn.write:
            txn.drive_beats = list(txn.beats)
            txn.w_sent = 0
            self.aw_queue.append(txn)
            if txn.beats:
                self.w_txns.append(txn)
            self.channels["aw"].send_nowait(request)
            for number, (data, strb) in enumerate(txn.beats):
                self.channels["w"].send_nowait(AxiWTransaction(wdata=data, wstrb=strb,
                                                               wlast=int(number == len(txn.beats) - 1)))
        else:
            self.ar_queue.append(txn)
            self.channels["ar"].send_nowait(request)
        self._run_pauses()

    def accepted(self, prefix):
        """The request whose address the port just accepted, oldest first."""
        queue = self.aw_queue if prefix == "aw" else self.ar_queue
        self.open["b" if prefix == "aw" else "r"] += 1
        return queue.popleft() if queue else None

    def w_accepted(self):
        if not self.w_txns:
            raise TestbenchError(f"port {self.index}: W handshake without a beat to send")
        txn = self.w_txns[0]
        txn.w_sent += 1
        if txn.w_sent == len(txn.drive_beats):
            self.w_txns.popleft()

    def answered(self, write):
        self.open["b" if write else "r"] -= 1

    @property
    def pending(self):
        return bool(self.ar_queue or self.aw_queue or self.w_txns)

    def on_cycle(self, cycle, fired):
        """Called at every rising edge after sampling; fired holds the handshakes of the cycle just ended."""
        for hold in self.holds:
            hold.sample(cycle)
        if not self.drive:
            return
        self._run_pauses()

        # Drop what the sinks collected, the monitors rebuild responses from the pins
        for name in ("r", "b"):
            if not self.channels[name].empty():
                self.channels[name].clear()


@dataclass(eq=False)
class MemRead:
    id: int
    addr: int
    length: int
    size: int
    burst: int
    accept_cycle: int
    ready_cycle: int
    beat: int = 0
    error_beats: frozenset = frozenset()
    beats: deque = field(default_factory=deque)


@dataclass(eq=False)
class MemWrite:
    id: int
    addr: int
    length: int
    size: int
    burst: int
    accept_cycle: int
    beats: list = field(default_factory=list)
    resp: int = RESP_OKAY
    sent: bool = False


class AddressTap:
    """Stands for the address sink of a cocotbext-axi slave model and reports every address it takes."""

    def __init__(self, sink, taken):
        self.sink = sink
        self.taken = taken

    async def recv(self):
        item = await self.sink.recv()
        self.taken(item)
        return item

    def clear(self):
        self.sink.clear()


class ResponseStage:
    """Stands for the R or B source of a cocotbext-axi slave model and holds its responses.

    The memory decides at every falling edge which held response the real source presents from
    the next cycle on, so that latency, interleaving and held responses count in exact cycles.
    """

    def __init__(self, source, received, cleared):
        self.source = source
        self._transaction_obj = source._transaction_obj
        self.received = received
        self.cleared = cleared

    async def send(self, item):
        self.received(item)

    def send_nowait(self, item):
        self.received(item)

    def clear(self):
        self.source.clear()
        self.cleared()


class MemorySlave:
    """Memory behind one slice: cocotbext-axi slave models with a latency stage of the testbench.

    The slave models take AR, AW and W, read and write this object as their memory and hand their
    R beats and B responses to the stage, which sends them after the latency, interleaved when
    asked, through cocotbext-axi sources. Everything resets with rst_n, as the block does.

    A guest agent in ``guest`` is offered at every falling edge the R and B sources that the stage
    left empty, and it takes the handshakes of its own responses away from the monitor.
    """

    def __init__(self, dut, index, rng, env=None):
        self.index = index
        self.rng = rng
        self.env = env
        self.error_rng = random.Random(rng.random())
        self.pins = Pins(dut, f"m{index}_axi", [
            "arready", "awready", "wready", "rvalid", "rid", "rdata", "rresp", "rlast", "bvalid",
            "bid", "bresp", "arid", "araddr", "arlen", "arsize", "arburst", "awid", "awaddr", "awlen",
            "awsize", "awburst", "wdata", "wstrb", "wlast", "rready", "bready", "arvalid", "awvalid", "wvalid",
        ])
        self.holds = [
            HoldCheck(self.pins, f"memory port {index} AR", "arvalid", "arready", ("arid", "araddr", "arlen", "arsize", "arburst")),
            HoldCheck(self.pins, f"memory port {index} AW", "awvalid", "awready", ("awid", "awaddr", "awlen", "awsize", "awburst")),
            HoldCheck(self.pins, f"memory port {index} W", "wvalid", "wready", ("wdata", "wstrb", "wlast")),
        ]
        self.pauses = Pauses(env)
        self.lines = {}
        self.read_latency = 100
        self.read_jitter = 0
        self.write_latency = 4
        self.write_jitter = 0
        self.held_b_ids = set()
        self.interleave = False
        self.read_error_lines = {}
        self.write_error_lines = set()
        self.read_error_prob = 0.0
        self.hold_b_until = None
        self.stats = {"reads": 0, "writes": 0, "r_beats": 0, "first_ar": None, "last_r": None}
        self.guest = None

        # Build the slave models and put the stage between them and their R and B sources
        bus = AxiBus.from_prefix(dut, f"m{index}_axi")
        self.read_model = AxiSlaveRead(bus.read, dut.clk, dut.rst_n, target=self, reset_active_level=False)
        self.write_model = AxiSlaveWrite(bus.write, dut.clk, dut.rst_n, target=self, reset_active_level=False)
        read, write = self.read_model, self.write_model
        self.r_source = read.r_channel
        self.b_source = write.b_channel
        read.ar_channel = AddressTap(read.ar_channel, self._read_taken)
        write.aw_channel = AddressTap(write.aw_channel, self._write_taken)
        read.r_channel = ResponseStage(self.r_source, self._beat_received, self.reset)
        write.b_channel = ResponseStage(self.b_source, self._response_received, self.reset)
        quiet(read, write, read.ar_channel.sink, write.aw_channel.sink, write.w_channel, self.r_source,
              self.b_source)
        self.sinks = {"ar": read.ar_channel.sink, "aw": write.aw_channel.sink, "w": write.w_channel}

        self._ready = {"ar": 1.0, "aw": 1.0, "w": 1.0}
        self._gaps = {"r": 0.0, "b": 0.0}
        self._stall_writes_until = None
        self.reset()

    def reset(self):
        """Drop every request in flight; the slave models call this when rst_n falls."""
        for hold in self.holds:
            hold.reset()
        self.reads = []
        self.ar_records = deque()
        self.arriving = []
        self.bs = []
        self.open_reads = 0
        self.open_writes = 0
        self.w_unmatched = 0
        self.monitor_aws = deque()
        self.monitor_w = deque()
        self.read_burst = None
        self.write_burst = None
        self.b_sent = deque()
        self.r_source.clear()
        self.b_source.clear()

    @property
    def busy(self):
        return bool(self.reads or self.arriving or self.bs or self.open_reads or self.open_writes
                    or self.w_unmatched or self.monitor_w)

    def requesting(self, cycle):
        """The cache still offers an address or data beat, or writes are held back."""
        if self.stall_writes_until is not None and cycle < self.stall_writes_until:
            return True
        if self.hold_b_until is not None and cycle < self.hold_b_until and self.bs:
            return True
        if any(write.id in self.held_b_ids for write in self.bs):
            return True
        return any(self.pins.get(name) for name in ("arvalid", "awvalid", "wvalid"))

    def line_data(self, line):
        data = self.lines.get(line)
        if data is None:
            data = pattern_line(line)
        return data

    # Ready and valid patterns

    def _update_pauses(self):
        stall = self._stall_writes_until
        for name, probability in self._ready.items():
            stalls = name != "ar" and stall is not None
            if probability >= 1.0 and not stalls:
                self.pauses.set(self.sinks[name], None)
                continue

            def paused(cycle, name=name):
                until = self._stall_writes_until
                if name != "ar" and until is not None and cycle < until:
                    return True
                chance = self._ready[name]
                return chance < 1.0 and self.rng.random() >= chance

            self.pauses.set(self.sinks[name], paused)
        for name, source in (("r", self.r_source), ("b", self.b_source)):
            gap = self._gaps[name]
            self.pauses.set(source, (lambda cycle, gap=gap: self.rng.random() < gap) if gap else None)

    def _set_ready(self, name, probability):
        self._ready[name] = probability
        self._update_pauses()

    def _set_gap(self, name, probability):
        self._gaps[name] = probability
        self._update_pauses()

    def _set_stall(self, cycle):
        self._stall_writes_until = cycle
        self._update_pauses()

    ar_ready_prob = property(lambda self: self._ready["ar"], lambda self, value: self._set_ready("ar", value))
    aw_ready_prob = property(lambda self: self._ready["aw"], lambda self, value: self._set_ready("aw", value))
    w_ready_prob = property(lambda self: self._ready["w"], lambda self, value: self._set_ready("w", value))
    r_gap = property(lambda self: self._gaps["r"], lambda self, value: self._set_gap("r", value))
    b_gap = property(lambda self: self._gaps["b"], lambda self, value: self._set_gap("b", value))
    stall_writes_until = property(lambda self: self._stall_writes_until, _set_stall)

    # Held write responses

    def hold_b(self, ids):
        """Keep back the Bs of these IDs until release_b. The Bs of one ID still leave in order."""
        self.held_b_ids.update(ids)

    def release_b(self, ids=None):
        """Let the Bs of these IDs, or of every ID, leave again."""
        if ids is None:
            self.held_b_ids.clear()
        else:
            self.held_b_ids.difference_update(ids)

    def waiting_b_ids(self):
        """IDs of the writes whose last W beat memory has taken and whose B it has not sent, oldest first."""
        ids = []
        for write in self.bs:
            if not write.sent and write.id not in ids:
                ids.append(write.id)
        return ids

    # Memory of the slave models

    async def read(self, address, length):
        burst = self.read_burst
        beat = burst.beat
        burst.beat += 1
        if beat in burst.error_beats:
            raise MemoryError(f"memory {self.index}: error on beat {beat} of the read of {burst.addr:#x}")
        line = address // LINE_BYTES
        offset = address % LINE_BYTES
        return bytes(self.line_data(line)[offset:offset + length])

    async def write(self, address, data):
        for byte_addr in range(address, address + len(data)):
            line = byte_addr // LINE_BYTES
            if line not in self.lines:
                self.lines[line] = bytearray(pattern_line(line))
            self.lines[line][byte_addr % LINE_BYTES] = data[byte_addr - address]

    def _read_taken(self, ar):
        read = MemRead(int(ar.arid), int(ar.araddr), int(ar.arlen), int(ar.arsize), int(ar.arburst), None, None)
        line = read.addr // LINE_BYTES
        if line in self.read_error_lines:
            read.error_beats = frozenset(self.read_error_lines[line])
        elif self.read_error_prob and self.error_rng.random() < self.read_error_prob:
            read.error_beats = frozenset([self.error_rng.randrange(read.length + 1)])
        self.read_burst = read

    def _write_taken(self, aw):
        self.write_burst = MemWrite(int(aw.awid), int(aw.awaddr), int(aw.awlen), int(aw.awsize),
                                    int(aw.awburst), None)

    # Latency stage

    def _beat_received(self, beat):
        read = self.read_burst
        read.beats.append(beat)
        if beat.rlast:
            self.arriving.append(read)

    def _response_received(self, response):
        write = self.write_burst
        error = (write.addr // LINE_BYTES) in self.write_error_lines
        write.resp = RESP_SLVERR if error or int(response.bresp) != RESP_OKAY else RESP_OKAY
        latency = self.write_latency
        if self.write_jitter:
            latency += self.rng.randrange(self.write_jitter + 1)
        write.accept_cycle = self.env.now() + latency
        self.bs.append(write)
        self.stats["writes"] += 1

    def _pick(self, items, cycle, ready_attr):
        heads = {}
        for item in items:
            if item.id not in heads:
                heads[item.id] = item
        ready = [item for item in heads.values()
                 if getattr(item, ready_attr) <= cycle and not getattr(item, "sent", False)]
        if not ready:
            return None
        if self.interleave:
            return self.rng.choice(ready)
        return min(ready, key=lambda item: item.accept_cycle)

    def on_fall(self, cycle):
        """At the falling edge of cycle: choose the R beat and the B that the next cycle presents."""
        upcoming = cycle + 1

        # Give every burst from the slave model the cycles of its AR handshake
        while self.arriving and self.ar_records:
            read = self.arriving.pop(0)
            record_id, accept_cycle, ready_cycle = self.ar_records.popleft()
            if record_id != read.id:
                raise TestbenchError(f"memory {self.index}: slave model answered ID {read.id:#x}, "
                                     f"the AR handshake had ID {record_id:#x}")
            read.accept_cycle = accept_cycle
            read.ready_cycle = ready_cycle
            self.reads.append(read)

        # Hand one R beat to the source once it holds no other
        if self.r_source.empty():
            read = self._pick(self.reads, upcoming, "ready_cycle")
            if read is not None:
                self.r_source.send_nowait(read.beats.popleft())
                if not read.beats:
                    self.reads.remove(read)

        # Hand one B to the source once it holds no other
        held = self.hold_b_until is not None and upcoming < self.hold_b_until
        if self.b_source.empty() and not held:
            candidates = self.bs
            if self.held_b_ids:
                candidates = [write for write in self.bs if write.id not in self.held_b_ids]
            write = self._pick(candidates, upcoming, "accept_cycle")
            if write is not None:
                write.sent = True
                self.b_sent.append(write)
                response = self.b_source._transaction_obj()
                response.bid = write.id
                response.bresp = write.resp
                self.b_source.send_nowait(response)

        # Offer the sources that stay empty to a guest agent
        if self.guest is not None:
            self.guest.offer(self, upcoming)

    # Monitor

    def on_cycle(self, cycle, fired):
        pins = self.pins
        hs = cycle - 1
        env = self.env
        if self.guest is not None:
            fired = self.guest.claim(self, cycle, fired)
        for hold in self.holds:
            hold.sample(cycle)

        # Read addresses
        if fired[AR]:
            read_id = pins.get("arid")
            latency = self.read_latency
            if self.read_jitter:
                latency += self.rng.randrange(self.read_jitter + 1)
            self.ar_records.append((read_id, hs, hs + latency))
            self.open_reads += 1
            self.stats["reads"] += 1
            if self.stats["first_ar"] is None:
                self.stats["first_ar"] = hs
            if env:
                env.event("mem_ar", hs, self.index, read_id, pins.get("araddr"), pins.get("arlen"),
                          pins.get("arsize"), pins.get("arburst"))

        # Read data
        if fired[R]:
            last = pins.get("rlast")
            if env:
                env.event("mem_r", hs, self.index, pins.get("rid"), pins.get("rdata"), pins.get("rresp"), last)
            self.stats["r_beats"] += 1
            self.stats["last_r"] = hs
            if last:
                self.open_reads -= 1

        # Write addresses and data, checked for WLAST
        if fired[AW]:
            length = pins.get("awlen")
            self.monitor_aws.append((pins.get("awaddr"), length))
            self.open_writes += 1
            if env:
                env.event("mem_aw", hs, self.index, pins.get("awid"), pins.get("awaddr"), length,
                          pins.get("awsize"), pins.get("awburst"))
        if fired[W]:
            beat = (pins.get("wdata"), pins.get("wstrb"), pins.get("wlast"))
            self.monitor_w.append(beat[2])
            if env:
                env.event("mem_w", hs, self.index, beat[0], beat[1], beat[2])
        while self.monitor_aws and self.monitor_w:
            addr, length = self.monitor_aws[0]
            last = self.monitor_w.popleft()
            self.w_unmatched += 1
            if self.w_unmatched == length + 1:
                if not last:
                    raise TestbenchError(f"memory {self.index}: WLAST low on the last beat of write {addr:#x}")
                self.monitor_aws.popleft()
                self.w_unmatched = 0
            elif last:
                raise TestbenchError(f"memory {self.index}: early WLAST on write {addr:#x}")

        # Write responses
        if fired[B]:
            bid = pins.get("bid")
            write = self.b_sent.popleft() if self.b_sent else None
            if write is None or write.id != bid:
                raise TestbenchError(f"memory {self.index}: B with ID {bid:#x} that the stage did not send")
            if env:
                env.event("mem_b", hs, self.index, bid, pins.get("bresp"))
            self.bs.remove(write)
            self.open_writes -= 1


def ready_pattern(rng, probability):
    """Random ready with the given probability of being high."""
    if probability >= 1.0:
        return None
    return lambda cycle: rng.random() < probability


def held_low(start, stop, otherwise=None):
    """Ready held low from cycle start up to stop."""
    return lambda cycle: not (start <= cycle < stop) and (otherwise is None or otherwise(cycle))

