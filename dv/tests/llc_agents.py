"""Port drivers and the memory model."""

from collections import deque
from dataclasses import dataclass, field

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
        ready = pins.last.get(self.ready, 1)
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


class SlavePort:
    """Drives one slave port of the cache: AR, AW and W from queues, R and B ready patterns."""

    def __init__(self, dut, index, rng, drive=True):
        self.index = index
        self.rng = rng
        self.drive = drive
        self.pins = Pins(dut, f"s{index}_axi", [
            "arvalid", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
            "arqos", "arregion", "aruser", "awvalid", "awid", "awaddr", "awlen", "awsize", "awburst",
            "awlock", "awcache", "awprot", "awqos", "awregion", "awuser", "wvalid", "wdata", "wstrb",
            "wlast", "rready", "bready", "rvalid", "rid", "rdata", "rresp", "rlast", "bvalid", "bid", "bresp",
        ])
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.ar_cur = None
        self.aw_cur = None
        self.w_cur = None
        self.ar_gap = 0.0
        self.aw_gap = 0.0
        self.w_gap = 0.0
        self.rready_fn = None
        self.bready_fn = None
        self.holds = [
            HoldCheck(self.pins, f"slave port {index} R", "rvalid", "rready", ("rid", "rdata", "rresp", "rlast")),
            HoldCheck(self.pins, f"slave port {index} B", "bvalid", "bready", ("bid", "bresp")),
        ]
        self.reset()

    def reset(self):
        self.w_owner = deque()
        for hold in getattr(self, "holds", ()):
            hold.reset()
        self.w_early = deque()
        if not self.drive:
            return
        self.ar_queue.clear()
        self.aw_queue.clear()
        self.w_queue.clear()
        self.ar_cur = None
        self.aw_cur = None
        self.w_cur = None
        self.w_presented = False
        self.pins.forget()
        for name in ("arvalid", "awvalid", "wvalid"):
            self.pins.set(name, 0)
        for name in ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
                     "arqos", "arregion", "aruser", "awid", "awaddr", "awlen", "awsize", "awburst",
                     "awlock", "awcache", "awprot", "awqos", "awregion", "awuser", "wdata", "wstrb",
                     "wlast"):
            self.pins.set(name, 0)
        self.pins.set("rready", 0)
        self.pins.set("bready", 0)

    def send(self, txn):
        txn.port = self.index
        if txn.write:
            txn.drive_beats = list(txn.beats)
            self.aw_queue.append(txn)
            self.w_queue.append(txn)
        else:
            self.ar_queue.append(txn)

    @property
    def pending(self):
        return bool(self.ar_queue or self.aw_queue or self.w_queue or self.ar_cur or self.aw_cur
                    or self.w_cur)

    def _drive_address(self, prefix, txn):
        pins = self.pins
        pins.set(f"{prefix}id", txn.id)
        pins.set(f"{prefix}addr", txn.addr)
        pins.set(f"{prefix}len", txn.length)
        pins.set(f"{prefix}size", txn.size)
        pins.set(f"{prefix}burst", txn.burst)
        pins.set(f"{prefix}lock", txn.lock)
        pins.set(f"{prefix}user", txn.user)
        pins.set(f"{prefix}valid", 1)

    def on_cycle(self, cycle, fired):
        """Called at every rising edge after sampling; fired holds the handshakes of the cycle just ended."""
        if not self.drive:
            return
        for hold in self.holds:
            hold.sample(cycle)
        rng = self.rng

        # Read address
        if self.ar_cur is not None and fired[AR]:
            self.ar_cur = None
        if self.ar_cur is None:
            if self.ar_queue and not (self.ar_gap and rng.random() < self.ar_gap):
                self.ar_cur = self.ar_queue.popleft()
                self._drive_address("ar", self.ar_cur)
            else:
                self.pins.set("arvalid", 0)

        # Write address
        if self.aw_cur is not None and fired[AW]:
            self.aw_cur = None
        if self.aw_cur is None:
            if self.aw_queue and not (self.aw_gap and rng.random() < self.aw_gap):
                self.aw_cur = self.aw_queue.popleft()
                self._drive_address("aw", self.aw_cur)
            else:
                self.pins.set("awvalid", 0)

        # Write data, beats follow the AW order; a presented beat stays until taken
        if self.w_cur is not None and fired[W]:
            self.w_cur.w_sent += 1
            self.w_presented = False
            if self.w_cur.w_sent == len(self.w_cur.drive_beats):
                self.w_cur = None
        if self.w_cur is None and self.w_queue:
            self.w_cur = self.w_queue.popleft()
        if self.w_cur is not None and (self.w_presented or not (self.w_gap and rng.random() < self.w_gap)):
            self.w_presented = True
            data, strb = self.w_cur.drive_beats[self.w_cur.w_sent]
            self.pins.set("wdata", data)
            self.pins.set("wstrb", strb)
            self.pins.set("wlast", int(self.w_cur.w_sent == len(self.w_cur.drive_beats) - 1))
            self.pins.set("wvalid", 1)
        else:
            self.pins.set("wvalid", 0)

        # Response ready patterns
        self.pins.set("rready", 1 if self.rready_fn is None else int(bool(self.rready_fn(cycle))))
        self.pins.set("bready", 1 if self.bready_fn is None else int(bool(self.bready_fn(cycle))))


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


@dataclass(eq=False)
class MemWrite:
    id: int
    addr: int
    length: int
    size: int
    burst: int
    accept_cycle: int
    beats: list = field(default_factory=list)


class MemorySlave:
    """Memory behind one slice: sparse line storage, latency, backpressure, interleaving, errors."""

    def __init__(self, dut, index, rng, env=None):
        self.index = index
        self.rng = rng
        self.env = env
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
        self.lines = {}
        self.read_latency = 100
        self.read_jitter = 0
        self.write_latency = 4
        self.ar_ready_prob = 1.0
        self.aw_ready_prob = 1.0
        self.w_ready_prob = 1.0
        self.interleave = False
        self.read_error_lines = {}
        self.write_error_lines = set()
        self.read_error_prob = 0.0
        self.stall_writes_until = None
        self.hold_b_until = None
        self.stats = {"reads": 0, "writes": 0, "r_beats": 0, "first_ar": None, "last_r": None}
        self.reset()

    def reset(self):
        for hold in getattr(self, "holds", ()):
            hold.reset()
        self.reads = []
        self.aws = deque()
        self.w_beats = deque()
        self.bs = []
        self.r_cur = None
        self.b_cur = None
        self.pins.forget()
        for name in ("arready", "awready", "wready", "rvalid", "bvalid", "rlast"):
            self.pins.set(name, 0)
        for name in ("rid", "rdata", "rresp", "bid", "bresp"):
            self.pins.set(name, 0)

    @property
    def busy(self):
        return bool(self.reads or self.aws or self.w_beats or self.bs or self.r_cur or self.b_cur)

    def requesting(self, cycle):
        """The cache still offers an address or data beat, or writes are held back."""
        if self.stall_writes_until is not None and cycle < self.stall_writes_until:
            return True
        if self.hold_b_until is not None and cycle < self.hold_b_until and self.bs:
            return True
        return any(self.pins.get(name) for name in ("arvalid", "awvalid", "wvalid"))

    def line_data(self, line):
        data = self.lines.get(line)
        if data is None:
            data = pattern_line(line)
        return data

    def _pick(self, items, cycle, ready_attr):
        heads = {}
        for item in items:
            if item.id not in heads:
                heads[item.id] = item
        ready = [item for item in heads.values() if getattr(item, ready_attr) <= cycle]
        if not ready:
            return None
        if self.interleave:
            return self.rng.choice(ready)
        return min(ready, key=lambda item: item.accept_cycle)

    def _read_beat_data(self, read):
        lanes = beat_lanes(read.addr, read.length, read.size, read.burst)[read.beat]
        data = 0
        line = lanes[0] // LINE_BYTES
        content = self.line_data(line)
        base = lanes[0] & ~(DATA_BYTES - 1)
        for lane in range(DATA_BYTES):
            byte_addr = base + lane
            if byte_addr // LINE_BYTES == line:
                data |= content[byte_addr % LINE_BYTES] << (8 * lane)
        return data

    def _store(self, write, cycle):
        lanes_list = beat_lanes(write.addr, write.length, write.size, write.burst)
        for lanes, (data, strb) in zip(lanes_list, write.beats):
            for byte in lanes:
                lane = byte % DATA_BYTES
                if strb >> lane & 1:
                    line = byte // LINE_BYTES
                    if line not in self.lines:
                        self.lines[line] = bytearray(pattern_line(line))
                    self.lines[line][byte % LINE_BYTES] = (data >> (8 * lane)) & 0xFF
        error = (write.addr // LINE_BYTES) in self.write_error_lines
        self.bs.append(MemWrite(write.id, write.addr, write.length, write.size, write.burst,
                                cycle + self.write_latency))
        self.bs[-1].resp = RESP_SLVERR if error else RESP_OKAY
        self.stats["writes"] += 1

    def on_cycle(self, cycle, fired):
        pins = self.pins
        rng = self.rng
        hs = cycle - 1
        env = self.env
        for hold in self.holds:
            hold.sample(cycle)

        # Accept read addresses
        if fired[AR]:
            read = MemRead(pins.get("arid"), pins.get("araddr"), pins.get("arlen"), pins.get("arsize"),
                           pins.get("arburst"), hs, 0)
            latency = self.read_latency
            if self.read_jitter:
                latency += rng.randrange(self.read_jitter + 1)
            read.ready_cycle = hs + latency
            line = read.addr // LINE_BYTES
            if line in self.read_error_lines:
                read.error_beats = frozenset(self.read_error_lines[line])
            elif self.read_error_prob and rng.random() < self.read_error_prob:
                read.error_beats = frozenset([rng.randrange(read.length + 1)])
            self.reads.append(read)
            self.stats["reads"] += 1
            if self.stats["first_ar"] is None:
                self.stats["first_ar"] = hs
            if env:
                env.event("mem_ar", hs, self.index, read.id, read.addr, read.length, read.size, read.burst)

        # Read data
        if self.r_cur is not None and fired[R]:
            read = self.r_cur
            if env:
                env.event("mem_r", hs, self.index, read.id, pins.last["rdata"], pins.last["rresp"],
                          pins.last["rlast"])
            self.stats["r_beats"] += 1
            self.stats["last_r"] = hs
            read.beat += 1
            if read.beat > read.length:
                self.reads.remove(read)
            self.r_cur = None
        if self.r_cur is None:
            read = self._pick(self.reads, cycle, "ready_cycle")
            if read is not None:
                self.r_cur = read
                pins.set("rid", read.id)
                pins.set("rdata", self._read_beat_data(read))
                pins.set("rresp", RESP_SLVERR if read.beat in read.error_beats else RESP_OKAY)
                pins.set("rlast", int(read.beat == read.length))
                pins.set("rvalid", 1)
            else:
                pins.set("rvalid", 0)

        # Accept write addresses and data
        if fired[AW]:
            write = MemWrite(pins.get("awid"), pins.get("awaddr"), pins.get("awlen"), pins.get("awsize"),
                             pins.get("awburst"), hs)
            self.aws.append(write)
            if env:
                env.event("mem_aw", hs, self.index, write.id, write.addr, write.length, write.size,
                          write.burst)
        if fired[W]:
            beat = (pins.get("wdata"), pins.get("wstrb"), pins.get("wlast"))
            self.w_beats.append(beat)
            if env:
                env.event("mem_w", hs, self.index, beat[0], beat[1], beat[2])
        while self.aws and self.w_beats:
            write = self.aws[0]
            data, strb, last = self.w_beats.popleft()
            write.beats.append((data, strb))
            if len(write.beats) == write.length + 1:
                if not last:
                    raise TestbenchError(f"memory {self.index}: WLAST low on the last beat of write {write.addr:#x}")
                self.aws.popleft()
                self._store(write, cycle)
            elif last:
                raise TestbenchError(f"memory {self.index}: early WLAST on write {write.addr:#x}")

        # Write responses
        if self.b_cur is not None and fired[B]:
            if env:
                env.event("mem_b", hs, self.index, self.b_cur.id, self.b_cur.resp)
            self.bs.remove(self.b_cur)
            self.b_cur = None
        if self.b_cur is None and not (self.hold_b_until is not None and cycle < self.hold_b_until):
            write = self._pick(self.bs, cycle, "accept_cycle")
            if write is not None:
                self.b_cur = write
                pins.set("bid", write.id)
                pins.set("bresp", write.resp)
                pins.set("bvalid", 1)
            else:
                pins.set("bvalid", 0)
        elif self.b_cur is None:
            pins.set("bvalid", 0)

        # Ready patterns
        stalled = self.stall_writes_until is not None and cycle < self.stall_writes_until
        pins.set("arready", int(self.ar_ready_prob >= 1.0 or rng.random() < self.ar_ready_prob))
        pins.set("awready", int(not stalled and (self.aw_ready_prob >= 1.0 or rng.random() < self.aw_ready_prob)))
        pins.set("wready", int(not stalled and (self.w_ready_prob >= 1.0 or rng.random() < self.w_ready_prob)))


def ready_pattern(rng, probability):
    """Random ready with the given probability of being high."""
    if probability >= 1.0:
        return None
    return lambda cycle: rng.random() < probability


def held_low(start, stop, otherwise=None):
    """Ready held low from cycle start up to stop."""
    return lambda cycle: not (start <= cycle < stop) and (otherwise is None or otherwise(cycle))

