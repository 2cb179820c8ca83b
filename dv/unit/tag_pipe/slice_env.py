"""Slice unit test environment: port drivers, memory model and a line-value reference."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

NUM_PORTS = 4
LINE_BYTES = 64
WORDS = 8
LINE_ADDR_W = 42

OUT_HIT, OUT_MERGE, OUT_MISS, OUT_SELF_FILL, OUT_REPLAY, OUT_FILL, OUT_MAINT = range(7)
OP_READ, OP_WRITE, OP_FILL, OP_MAINT = 0, 1, 2, 3
MAINT_CLEAN, MAINT_INV, MAINT_CLEAN_INV = 1, 2, 3
FILTER_ALL, FILTER_PART, FILTER_RANGE, FILTER_WAYS = 0, 1, 2, 3
SRC_MEM, SRC_WBUF, SRC_SELF, SRC_FULL = range(4)
OUTCOME_NAMES = ["HIT", "MERGE", "MISS", "SELF_FILL", "REPLAY", "FILL", "MAINT", "?"]

# Packed layouts, most significant field first
TAG_FIELDS = [("port", 2), ("write", 1), ("entry", 7)]
REQ_FIELDS = [
    ("write", 1), ("line", 42), ("mask", 64), ("data", 512), ("requester", 5), ("io", 1),
    ("stash", 1), ("stash_cost", 2), ("part", 4), ("snapshot", 16), ("tag", 10), ("seq", 12),
]
RSP_FIELDS = [("tag", 10), ("err", 1), ("data", 512)]
COMMIT_FIELDS = [
    ("kind", 3), ("outcome", 3), ("src", 2), ("evict", 1), ("line", 42), ("tag", 10),
    ("seq", 12), ("way", 4), ("mshr", 6), ("stash", 1),
]
STATE_FIELDS = [("valid", 1), ("dirty", 1), ("pending", 1), ("cost", 2), ("part", 4)]
TAG_ERR_FIELDS = [("corrected", 1), ("uncorrectable", 1), ("dirty", 1), ("set", 16), ("way", 4), ("syndrome", 8)]
DATA_ERR_FIELDS = [("corrected", 8), ("uncorrectable", 8), ("set", 16), ("way", 4), ("word", 3), ("syndrome", 8)]
MAINT_CFG_FIELDS = [("op", 2), ("filter", 2), ("part", 4), ("ways", 16), ("first", 42), ("last", 42)]
WAY_POWER_FIELDS = [("lookup", 16), ("eligible", 16), ("shutdown", 16)]
MAINT_REQ_FIELDS = [("set_walk", 1), ("line", 42)]
EVT_FIELDS = [
    ("hit", 1), ("miss", 1), ("access_part", 4), ("stash_alloc", 1), ("high_cost_fill", 1), ("fill_part", 4),
    ("occ_inc", 1), ("occ_inc_part", 4), ("occ_dec_count", 5), ("occ_dec_part", 4),
    ("occ_drop", 1), ("occ_drop_part", 4),
]


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        word = (word << w) | (values.get(name, 0) & ((1 << w) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, w in reversed(fields):
        values[name] = word & ((1 << w) - 1)
        word >>= w
    return values


def initial_line(line):
    """Memory content before any write: a fixed pattern of the line address."""
    rng = random.Random(line * 7919 + 13)
    return bytearray(rng.getrandbits(8) for _ in range(LINE_BYTES))


def bytes_to_int(data):
    return int.from_bytes(bytes(data), "little")


def int_to_bytes(value):
    return bytearray(value.to_bytes(LINE_BYTES, "little"))


def word_mask(mask):
    return sum(1 << w for w in range(WORDS) if (mask >> (8 * w)) & 0xFF)


class MemoryModel:
    """AXI memory slave with fixed read latency, one R beat per cycle."""

    def __init__(self, env, latency, jitter=0):
        self.env = env
        self.latency = latency
        self.jitter = jitter
        self.lines = {}
        self.r_beats = []
        self.aw = []
        self.w = []
        self.b = []
        self.reads = 0
        self.r_beat_count = 0
        self.writes = []
        self.error_lines = set()
        self.ready_prob = 1.0
        self.stray_r = []
        self.stray_b = []
        self.strays_sent = []
        self.open_reads = {}
        self.r_driven = None
        self.b_driven = None
        self.pick_stray_r = None
        self.pick_stray_b = None
        self.last_closed = None

    def line(self, line):
        if line not in self.lines:
            self.lines[line] = initial_line(line)
        return self.lines[line]

    def drive(self, dut, cycle):
        # Readies stay high unless a test lowers ready_prob, so that other tests draw no numbers here
        if self.ready_prob < 1.0:
            for ready in (dut.m_arready, dut.m_awready, dut.m_wready):
                ready.value = int(self.env.rng.random() < self.ready_prob)
        else:
            dut.m_arready.value = 1
            dut.m_awready.value = 1
            dut.m_wready.value = 1

        # Drive a stray beat or B ahead of a due answer, which then waits
        if self.pick_stray_r and not self.stray_r:
            beat = self.pick_stray_r(cycle)
            if beat:
                self.stray_r.append(beat)
        if self.pick_stray_b and not self.stray_b:
            answer = self.pick_stray_b(cycle)
            if answer:
                self.stray_b.append(answer)
        self.r_driven = None
        if self.stray_r and self.stray_r[0][0] <= cycle:
            self.r_driven = self.stray_r
        elif self.r_beats and self.r_beats[0][0] <= cycle:
            self.r_driven = self.r_beats
        if self.r_driven:
            _, rid, data, last, resp = self.r_driven[0]
            dut.m_rvalid.value = 1
            dut.m_rid.value = rid
            dut.m_rdata.value = data
            dut.m_rlast.value = last
            dut.m_rresp.value = resp
        else:
            dut.m_rvalid.value = 0
        self.b_driven = None
        if self.stray_b and self.stray_b[0][0] <= cycle:
            self.b_driven = self.stray_b
        elif self.b and self.b[0][0] <= cycle:
            self.b_driven = self.b
        if self.b_driven:
            dut.m_bvalid.value = 1
            dut.m_bid.value = self.b_driven[0][1]
            dut.m_bresp.value = self.b_driven[0][2] if len(self.b_driven[0]) > 2 else 0
        else:
            dut.m_bvalid.value = 0

    def sample(self, dut, cycle):
        if dut.m_arvalid.value and dut.m_arready.value:
            line = int(dut.m_araddr.value) >> 6
            rid = int(dut.m_arid.value)
            assert int(dut.m_arlen.value) == 1, "memory read length must be two beats"
            value = bytes_to_int(self.line(line))
            resp = 2 if line in self.error_lines else 0
            if self.jitter:
                start = cycle + self.latency + self.env.rng.randrange(self.jitter + 1)
            else:
                start = max(cycle + self.latency, self.r_beats[-1][0] + 1 if self.r_beats else 0)
            self.r_beats.append((start, rid, value & ((1 << 256) - 1), 0, resp))
            self.r_beats.append((start + 1, rid, value >> 256, 1, resp))
            self.r_beats.sort(key=lambda beat: beat[0])
            self.reads += 1
            self.open_reads[rid] = 2
        if dut.m_rvalid.value and dut.m_rready.value:
            beat = self.r_driven.pop(0)
            if self.r_driven is self.stray_r:
                self.strays_sent.append((cycle, "R", beat[1]))
            else:
                self.r_beat_count += 1
                self.open_reads[beat[1]] -= 1
                if not self.open_reads[beat[1]]:
                    del self.open_reads[beat[1]]
                    self.last_closed = (cycle, beat[1])
        if dut.m_awvalid.value and dut.m_awready.value:
            self.aw.append((int(dut.m_awid.value), int(dut.m_awaddr.value) >> 6))
        if dut.m_wvalid.value and dut.m_wready.value:
            self.w.append((int(dut.m_wdata.value), int(dut.m_wstrb.value), int(dut.m_wlast.value)))
        if dut.m_bvalid.value and dut.m_bready.value:
            answer = self.b_driven.pop(0)
            if self.b_driven is self.stray_b:
                self.strays_sent.append((cycle, "B", answer[1]))
        # Complete a write when its AW and both beats are in
        while self.aw and len(self.w) >= 2:
            awid, line = self.aw.pop(0)
            beats = [self.w.pop(0), self.w.pop(0)]
            assert beats[1][2] == 1, "WLAST missing on the second beat"
            data = self.line(line)
            new = bytearray(data)
            for index, (wdata, strb, _) in enumerate(beats):
                for byte in range(32):
                    if (strb >> byte) & 1:
                        new[index * 32 + byte] = (wdata >> (8 * byte)) & 0xFF
            self.lines[line] = new
            self.writes.append((cycle, line, new))
            self.env.on_writeback(line, new, beats)
            self.b.append((cycle + 3, awid))


class SliceEnv:
    """Drives one bw_slice through tb_slice and checks read data against a line-value reference."""

    def __init__(self, dut, latency=20, rsp_ready_prob=1.0, watchdog=200000, seed=1, jitter=0):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.mem = MemoryModel(self, latency, jitter)
        self.cycle = 0
        self.watchdog = watchdog
        self.rsp_ready_prob = rsp_ready_prob
        self.queues = [[] for _ in range(NUM_PORTS)]
        self.read_entries = [0] * NUM_PORTS
        self.write_entries = [0] * NUM_PORTS
        self.read_seq = [0] * NUM_PORTS
        self.write_seq = [0] * NUM_PORTS
        self.outstanding = {}
        self.answered = {}
        self.accept_cycle = {}
        self.ref = {}
        self.expected = {}
        self.mshr_reads = {}
        self.occupant = {}
        self.evicted = {}
        self.dirty = set()
        self.commits = []
        self.errors = []
        self.num_sets = int(dut.NUM_SETS.value)
        self.num_ways = int(dut.NUM_WAYS.value)
        self.way_mask = [(1 << 16) - 1] * 16
        self.live_mshr = {}
        self.mshr_line = {}
        self.pending_ways = {}
        self.state_writes = []
        self.stats_commit = 0
        self.hold_cycles = 0
        self.min_mshr_free = 64
        self.poisoned = {}
        self.last_seq = {}
        self.line_queue = {}
        self.in_reset = False
        self.driven = [None] * NUM_PORTS
        self.maint_driven = None
        self.occupant_part = {}
        self.mshr_part = {}
        self.maint_cfg = {"op": 0, "filter": FILTER_ALL, "part": 0, "ways": 0, "first": 0, "last": 0}
        self.maint_queue = []
        self.maint_inflight = 0
        self.maint_resend = True
        self.maint_expect = []
        self.maint_done = []
        self.maint_taken = []
        self.last_commit = None
        self.lfsr = None
        self.lfsr_steps = 0
        self.wb_busy_seen = 0
        self.tag_errs = []
        self.data_errs = []
        self.occ_drops = []
        self.mshr_stash = {}
        self.stash_costs = []
        self.stash_allocs = 0
        self.stash_events = 0
        self.stray_reports = []
        all_ways = (1 << self.num_ways) - 1
        self.power = {"lookup": all_ways, "eligible": all_ways, "shutdown": 0}
        self.recent = {}
        self.check_victims = False
        self.victims_checked = 0
        self.victims_after_change = 0
        self.watchers = []

    # Reference line values

    def ref_line(self, line):
        if line not in self.ref:
            self.ref[line] = initial_line(line)
        return self.ref[line]

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    # Setup

    async def start(self, way_mask=None, part_map=None, way_power=None):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        if way_power is not None:
            self.power.update(way_power)
        dut.way_power.value = pack(WAY_POWER_FIELDS, self.power)
        dut.way_mask.value = way_mask if way_mask is not None else (1 << 256) - 1
        if way_mask is not None:
            self.way_mask = [(way_mask >> (16 * part)) & 0xFFFF for part in range(16)]
        dut.part_map.value = part_map if part_map is not None else 0
        dut.mode.value = 0
        dut.issued.value = 0
        dut.req_valid.value = 0
        dut.req_bits.value = 0
        dut.rsp_ready.value = 0
        dut.m_rvalid.value = 0
        dut.m_bvalid.value = 0
        dut.maint_valid.value = 0
        dut.maint_req.value = 0
        dut.maint_cfg.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())
        waited = 0
        while not dut.init_done.value:
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < 200000, "state walk did not finish"
        self.log.info("init done after %d cycles", waited)

    # Way power and masks, driven at once for the current cycle

    def set_way_power(self, lookup=None, eligible=None, shutdown=None):
        for name, value in (("lookup", lookup), ("eligible", eligible), ("shutdown", shutdown)):
            if value is not None:
                self.power[name] = value
        self.dut.way_power.value = pack(WAY_POWER_FIELDS, self.power)

    def set_way_masks(self, way_mask):
        self.way_mask = [(way_mask >> (16 * part)) & 0xFFFF for part in range(16)]
        self.dut.way_mask.value = way_mask

    def forget_way(self, way):
        """A way that is no longer looked up holds no line, and a dirty line's writes are lost."""
        for (set_index, held_way), line in list(self.occupant.items()):
            if held_way != way:
                continue
            del self.occupant[(set_index, way)]
            self.occupant_part.pop((set_index, way), None)
            if line in self.dirty:
                self.dirty.discard(line)
                pending = self.evicted.get(line)
                self.ref[line] = bytearray(pending[-1] if pending else self.mem.line(line))

    # Requests

    def read(self, port, line, mask=(1 << 64) - 1, part=0, requester=0, io=0):
        entry = self.read_entries[port]
        self.read_entries[port] = (entry + 1) % 128
        tag = pack(TAG_FIELDS, {"port": port, "write": 0, "entry": entry})
        key = (port, 0, entry)
        if key in self.outstanding:
            self.dump_line(self.outstanding[key]["line"])
        assert key not in self.outstanding, "read entry reused while outstanding"
        request = {
            "write": 0, "line": line, "mask": mask, "data": 0, "requester": requester, "io": io,
            "part": part, "snapshot": 0, "tag": tag, "seq": self.read_seq[port],
        }
        self.read_seq[port] = (self.read_seq[port] + 1) % 4096
        self.outstanding[key] = request
        self.queues[port].append(request)
        return key

    def write(self, port, line, data, mask=(1 << 64) - 1, part=0, requester=0, stash_cost=None):
        entry = self.write_entries[port]
        self.write_entries[port] = (entry + 1) % 64
        tag = pack(TAG_FIELDS, {"port": port, "write": 1, "entry": entry})
        key = (port, 1, entry)
        assert key not in self.outstanding, "write entry reused while outstanding"
        if isinstance(data, (bytes, bytearray)):
            data = bytes_to_int(data)
        request = {
            "write": 1, "line": line, "mask": mask, "data": data, "requester": requester, "io": 0,
            "part": part, "snapshot": 0, "tag": tag, "seq": self.write_seq[port],
        }
        # A stash comes from an I/O requester, as the ingress decodes it
        if stash_cost is not None:
            request.update(io=1, stash=1, stash_cost=stash_cost)
        self.write_seq[port] = (self.write_seq[port] + 1) % 4096
        self.outstanding[key] = request
        self.queues[port].append(request)
        return key

    # Maintenance ops, sent like the engine does: an op that reports again is sent once more

    def set_maint_cfg(self, op, filter_kind=FILTER_ALL, part=0, first=0, last=0, ways=0):
        assert not self.maint_queue and not self.maint_inflight, "settings change while ops flow"
        self.maint_cfg = {"op": op, "filter": filter_kind, "part": part, "ways": ways, "first": first,
                          "last": last}
        self.dut.maint_cfg.value = pack(MAINT_CFG_FIELDS, self.maint_cfg)

    def maint_line(self, line):
        self.maint_queue.append({"set_walk": 0, "line": line})

    def maint_set(self, set_index):
        self.maint_queue.append({"set_walk": 1, "line": set_index})

    def idle(self):
        return (not self.outstanding and not any(self.queues) and not self.maint_queue
                and not self.maint_inflight)

    async def wait_idle(self, limit=100000):
        waited = 0
        while not self.idle():
            await FallingEdge(self.dut.clk)
            waited += 1
            if waited > limit:
                raise AssertionError(f"not idle after {limit} cycles: {len(self.outstanding)} outstanding")
        for _ in range(20):
            await FallingEdge(self.dut.clk)

    async def reset(self, length=4):
        """Reset the slice in mid-traffic; everything in flight is dropped and dirty lines are lost."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.in_reset = True
        dut.rst_n.value = 0
        for _ in range(length):
            await FallingEdge(dut.clk)
        self.queues = [[] for _ in range(NUM_PORTS)]
        self.outstanding.clear()
        self.expected.clear()
        self.mshr_reads.clear()
        self.occupant.clear()
        self.occupant_part.clear()
        self.mshr_part.clear()
        self.mshr_stash.clear()
        self.stash_costs.clear()
        self.maint_queue.clear()
        self.maint_inflight = 0
        self.maint_expect.clear()
        self.evicted.clear()
        self.dirty.clear()
        self.live_mshr.clear()
        self.mshr_line.clear()
        self.pending_ways.clear()
        self.line_queue.clear()
        self.last_seq.clear()
        self.mem.r_beats.clear()
        self.mem.open_reads.clear()
        self.mem.aw.clear()
        self.mem.w.clear()
        self.mem.b.clear()
        self.ref = {line: bytearray(data) for line, data in self.mem.lines.items()}
        self.read_seq = [0] * NUM_PORTS
        self.write_seq = [0] * NUM_PORTS
        dut.rst_n.value = 1
        self.in_reset = False
        waited = 0
        while not dut.init_done.value:
            await FallingEdge(dut.clk)
            waited += 1
            assert waited < 200000, "state walk did not finish after reset"
        self.log.info("reset done, init after %d cycles", waited)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # Cycle loop: drive after the falling edge, then sample what the next rising edge will take

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > self.watchdog:
                self.error(f"cycle watchdog expired at cycle {self.cycle}")
                raise AssertionError("cycle watchdog")
            if self.in_reset:
                dut.req_valid.value = 0
                dut.maint_valid.value = 0
                dut.m_rvalid.value = 0
                dut.m_bvalid.value = 0
                continue
            # Remember what was driven, because a test may queue more in this cycle after the drive
            valid = 0
            bits = 0
            self.driven = [None] * NUM_PORTS
            for port in range(NUM_PORTS):
                if self.queues[port]:
                    valid |= 1 << port
                    bits |= pack(REQ_FIELDS, self.queues[port][0]) << (port * width(REQ_FIELDS))
                    self.driven[port] = self.queues[port][0]
            dut.req_valid.value = valid
            dut.req_bits.value = bits
            self.maint_driven = self.maint_queue[0] if self.maint_queue else None
            if self.maint_queue:
                dut.maint_valid.value = 1
                dut.maint_req.value = pack(MAINT_REQ_FIELDS, self.maint_queue[0])
            else:
                dut.maint_valid.value = 0
            ready = 0
            for port in range(NUM_PORTS):
                if self.rng.random() < self.rsp_ready_prob:
                    ready |= 1 << port
            dut.rsp_ready.value = ready
            self.mem.drive(dut, self.cycle)
            await Timer(1, unit="ns")
            self._sample()

    def _sample(self):
        dut = self.dut
        # Keep the way power, masks and hold of the last cycles, for the rules of decisions
        power = unpack(WAY_POWER_FIELDS, int(dut.way_power.value))
        self.recent[self.cycle] = {"power": power, "mask": int(dut.way_mask.value),
                                   "hold": int(dut.hold.value)}
        self.recent.pop(self.cycle - 8, None)
        req_ready = int(dut.req_ready.value)
        for port in range(NUM_PORTS):
            driven = self.queues[port] and self.driven[port] is self.queues[port][0]
            if driven and (req_ready >> port) & 1:
                request = self.queues[port].pop(0)
                tag = unpack(TAG_FIELDS, request["tag"])
                self.accept_cycle[(port, tag["write"], tag["entry"])] = self.cycle
        rsp_valid = int(dut.rsp_valid.value)
        rsp_ready = int(dut.rsp_ready.value)
        rsp_bits = int(dut.rsp_bits.value)
        for port in range(NUM_PORTS):
            if (rsp_valid >> port) & 1 and (rsp_ready >> port) & 1:
                rsp = unpack(RSP_FIELDS, rsp_bits >> (port * width(RSP_FIELDS)))
                self._on_response(port, rsp)
        tag_err = unpack(TAG_ERR_FIELDS, int(dut.tag_err.value))
        if tag_err["corrected"] or tag_err["uncorrectable"]:
            self._on_tag_err(tag_err)
        data_err = unpack(DATA_ERR_FIELDS, int(dut.data_err.value))
        if data_err["corrected"] or data_err["uncorrectable"]:
            data_err["cycle"] = self.cycle
            self.data_errs.append(data_err)
        stray = int(dut.stray.value)
        if stray >> 13 & 1:
            self.stray_reports.append((self.cycle, "R", stray >> 7 & 0x3F))
        if stray >> 6 & 1:
            self.stray_reports.append((self.cycle, "B", stray & 0x3F))
        evt = unpack(EVT_FIELDS, int(dut.evt.value))
        if evt["occ_drop"]:
            self.occ_drops.append((self.cycle, evt["occ_drop_part"]))
        if evt["stash_alloc"]:
            self.stash_events += 1
        if self.maint_queue and self.maint_driven is self.maint_queue[0] and dut.maint_ready.value:
            self.maint_taken.append((self.cycle, self.maint_queue.pop(0)))
            self.maint_inflight += 1
        self._check_maint_reports()
        if dut.commit_valid.value:
            self.last_commit = unpack(COMMIT_FIELDS, int(dut.commit.value))
            if self.check_victims and self.last_commit["outcome"] == OUT_MISS:
                self._check_victim(self.last_commit)
            self._on_commit(self.last_commit)
        else:
            self.last_commit = None
        if dut.hold.value:
            self.hold_cycles += 1
        self.min_mshr_free = min(self.min_mshr_free, int(dut.mshr_free.value))
        if dut.state_write.value:
            self._on_state_write(int(dut.state_write_set.value), int(dut.state_write_row.value))
        self.mem.sample(dut, self.cycle)
        for watcher in self.watchers:
            watcher()

    def _check_maint_reports(self):
        """Registered reports of the op that left D in the cycle before: done, again and events."""
        dut = self.dut
        lfsr = int(dut.lfsr.value)
        if self.lfsr is not None and lfsr != self.lfsr:
            self.lfsr_steps += 1
        self.lfsr = lfsr
        if int(dut.maint_wb_busy.value):
            self.wb_busy_seen += 1
        done = int(dut.maint_done.value)
        previous = self.last_commit
        maint_before = previous is not None and previous["kind"] == OP_MAINT
        if maint_before:
            evt = unpack(EVT_FIELDS, int(dut.evt.value))
            if evt["hit"] or evt["miss"]:
                self.error(f"maintenance op counted as a hit or miss: {previous}")
        if not done:
            if maint_before and previous["outcome"] == OUT_MAINT:
                self.error(f"no done after maintenance commit {previous}")
            return
        if not (maint_before and previous["outcome"] == OUT_MAINT):
            self.error(f"done without a maintenance commit in the cycle before (cycle {self.cycle})")
            return
        again = int(dut.maint_again.value)
        line = int(dut.maint_done_line.value)
        expect = self.maint_expect.pop(0) if self.maint_expect else None
        self.maint_done.append((self.cycle, line, again))
        self.maint_inflight -= 1
        done_line = expect["done_line"] if expect is not None else previous["line"]
        if line != done_line:
            self.error(f"done line {line:#x}, expected {done_line:#x} after {previous}")
        if expect is not None:
            if again != expect["again"]:
                self.error(f"again {again}, expected {expect['again']} for {previous}")
            evt = unpack(EVT_FIELDS, int(dut.evt.value))
            if evt["occ_dec_count"] != expect["dropped"]:
                self.error(f"occupancy decrement {evt['occ_dec_count']}, expected {expect['dropped']}")
            if expect["dropped"] and evt["occ_dec_part"] != expect["part"]:
                self.error(f"occupancy partition {evt['occ_dec_part']}, expected {expect['part']}")
        if again and self.maint_resend:
            self.maint_queue.insert(0, {"set_walk": previous["src"], "line": line})

    def _maint_in_scope(self, line, part, way):
        cfg = self.maint_cfg
        if cfg["filter"] == FILTER_PART:
            return part == cfg["part"]
        if cfg["filter"] == FILTER_RANGE:
            return cfg["first"] <= line <= cfg["last"]
        if cfg["filter"] == FILTER_WAYS:
            return bool((cfg["ways"] >> way) & 1)
        return True

    def _on_maint_commit(self, commit):
        """Predict what one maintenance op does from the reference state and check the record."""
        outcome = commit["outcome"]
        set_walk = commit["src"] == 1
        if commit["tag"] or commit["seq"] or commit["mshr"]:
            self.error(f"maintenance record with tag, seq or mshr set: {commit}")
        if outcome not in (OUT_MAINT, OUT_REPLAY):
            self.error(f"maintenance op with outcome {OUTCOME_NAMES[outcome]}")
            return
        set_bits = self.num_sets.bit_length() - 1
        start = 0
        if set_walk:
            set_index = commit["line"] % self.num_sets
            start = (commit["line"] >> set_bits) & 0xF
            if commit["line"] >> (set_bits + 4):
                self.error(f"set walk record with line field {commit['line']:#x}")
                return
            if outcome == OUT_REPLAY:
                commit["maint"] = "replay"
                return
            pending = [w for (s, w) in self.pending_ways if s == set_index]
            if pending:
                self.error(f"set walk of set {set_index} committed with pending ways {pending}")
            scope = [w for w in range(start, self.num_ways) if (set_index, w) in self.occupant
                     and self._maint_in_scope(self.occupant[(set_index, w)],
                                              self.occupant_part.get((set_index, w), 0), w)]
        else:
            line = commit["line"]
            set_index = line % self.num_sets
            key = ("maint", line)
            waiting = self.line_queue.setdefault(line, [])
            if key not in waiting:
                waiting.append(key)
            if outcome == OUT_REPLAY:
                commit["maint"] = "replay"
                return
            if waiting[0] != key:
                self.error(f"maintenance op on line {line:#x} finished ahead of {waiting[0]}")
            waiting.remove(key)
            if line in self.live_mshr:
                self.error(f"maintenance op on line {line:#x} committed with a live MSHR")
            scope = [w for w in range(self.num_ways) if self.occupant.get((set_index, w)) == line]
        op = self.maint_cfg["op"]
        act = [w for w in scope if op != MAINT_CLEAN or self.occupant[(set_index, w)] in self.dirty]
        lead = act[0] if act else None
        group = [w for w in act if self.occupant_part.get((set_index, w), 0)
                 == self.occupant_part.get((set_index, lead), 0)]
        write = None
        drop = []
        if op == MAINT_CLEAN and act:
            write = lead
        elif op == MAINT_INV:
            drop = group
        elif op == MAINT_CLEAN_INV:
            dirty = [w for w in group if self.occupant[(set_index, w)] in self.dirty]
            write = dirty[0] if dirty else None
            drop = [w for w in group if w not in dirty] + ([write] if write is not None else [])
        done = set(drop) | ({write} if write is not None else set())
        again = int(any(w not in done for w in act))
        way = write if write is not None else (lead if lead is not None else 0)
        if commit["evict"] != (write is not None) or commit["way"] != way:
            self.error(f"maintenance op evict {commit['evict']} way {commit['way']}, expected "
                       f"write-back way {write} lead {lead} (set {set_index}, in scope {scope}): {commit}")
        commit["maint"] = {"act": act, "write": write, "drop": sorted(drop), "again": again}
        done_line = commit["line"]
        if set_walk and again:
            done_line = set_index | ((lead + 1) << set_bits)
        self.maint_expect.append({"again": again, "dropped": len(drop), "done_line": done_line,
                                  "part": self.occupant_part.get((set_index, lead), 0)})
        if write is not None:
            victim = self.occupant[(set_index, write)]
            self.dirty.discard(victim)
            self.evicted.setdefault(victim, []).append(bytearray(self.ref_line(victim)))
        for w in drop:
            victim = self.occupant.pop((set_index, w))
            self.occupant_part.pop((set_index, w), None)
            if victim in self.dirty:
                # Dirty data is discarded: the line reads as the newest copy on its way to memory
                self.dirty.discard(victim)
                pending = self.evicted.get(victim)
                self.ref[victim] = bytearray(pending[-1] if pending else self.mem.line(victim))

    # Reference model, in commit order

    def _on_tag_err(self, report):
        """A dropped way loses its line, and a dirty line's writes with it."""
        report["cycle"] = self.cycle
        self.tag_errs.append(report)
        if not report["uncorrectable"]:
            return
        line = self.occupant.pop((report["set"], report["way"]), None)
        self.occupant_part.pop((report["set"], report["way"]), None)
        report["line"] = line
        if line is None:
            self.error(f"way {report['way']} of set {report['set']} dropped without a known line")
            return
        dirty = line in self.dirty
        if report["dirty"] != dirty:
            self.error(f"drop of line {line:#x} reports dirty {report['dirty']}, expected {int(dirty)}")
        self.dirty.discard(line)
        self.ref[line] = bytearray(self.mem.line(line))

    def _on_commit(self, commit):
        commit["cycle"] = self.cycle
        self.commits.append(commit)
        self.stats_commit += 1
        line = commit["line"]
        outcome = commit["outcome"]
        tag = unpack(TAG_FIELDS, commit["tag"])
        key = (tag["port"], tag["write"], tag["entry"])
        set_index = line % self.num_sets
        if commit["kind"] == OP_MAINT:
            if commit["stash"]:
                self.error(f"maintenance record with the stash flag: {commit}")
            self._on_maint_commit(commit)
            return
        if commit["kind"] == OP_FILL:
            # A fill of a stash's MSHR writes the stash cost, checked at its state write
            stash, cost = self.mshr_stash.pop(commit["mshr"], (0, 0))
            if commit["stash"] != stash:
                self.error(f"fill stash flag {commit['stash']}, expected {stash}: {commit}")
            if stash:
                self.stash_costs.append((self.cycle, set_index, commit["way"], cost))
            if self.mshr_line.pop(commit["mshr"], None) != line:
                self.error(f"fill of MSHR {commit['mshr']} for line {line:#x} that it does not hold")
            self.live_mshr.pop(line, None)
            self.pending_ways.pop((set_index, commit["way"]), None)
            self.occupant[(set_index, commit["way"])] = line
            part = self.mshr_part.pop(commit["mshr"], 0)
            if commit["src"] != SRC_SELF:
                self.occupant_part[(set_index, commit["way"])] = part
            for read_key in self.mshr_reads.pop(commit["mshr"], []):
                self.expected[read_key] = bytearray(self.ref_line(line))
            return
        # Ops to one line finish in the order they first reached the decision stage
        waiting = self.line_queue.setdefault(line, [])
        if key not in waiting:
            waiting.append(key)
        if outcome == OUT_REPLAY:
            return
        if waiting[0] != key:
            self.error(f"request {key} on line {line:#x} finished ahead of {waiting[0]}")
        waiting.remove(key)
        request = self.outstanding.get(key)
        if request is None:
            self.error(f"commit for unknown request {key}: {commit}")
            return
        stash = request.get("stash", 0) if commit["kind"] == OP_WRITE else 0
        if commit["stash"] != stash:
            self.error(f"stash flag {commit['stash']}, expected {stash}: {commit}")
        if request["line"] != line:
            self.error(f"commit line {line:#x} differs from request line {request['line']:#x}")
        # Ops from one port to one line commit in acceptance order, per direction
        order_key = (key[0], key[1], line)
        last = self.last_seq.get(order_key)
        if last is not None and (commit["seq"] - last) % 4096 >= 2048:
            self.error(f"request {key} seq {commit['seq']} committed after seq {last} on line {line:#x}")
        self.last_seq[order_key] = commit["seq"]
        if outcome in (OUT_MISS, OUT_SELF_FILL):
            if line in self.live_mshr:
                self.error(f"second MSHR for line {line:#x}: {commit}")
            self.live_mshr[line] = commit["mshr"]
            self.mshr_line[commit["mshr"]] = line
            if (set_index, commit["way"]) in self.pending_ways:
                self.error(f"way {commit['way']} of set {set_index} taken while pending: {commit}")
            self.pending_ways[(set_index, commit["way"])] = line
            self.mshr_part[commit["mshr"]] = request["part"]
            if outcome == OUT_MISS and stash:
                self.mshr_stash[commit["mshr"]] = (1, request["stash_cost"])
                self.stash_allocs += 1
        if outcome == OUT_MERGE and self.live_mshr.get(line) != commit["mshr"]:
            self.error(f"merge into MSHR {commit['mshr']} that does not hold line {line:#x}")
        if outcome == OUT_MISS:
            # A decision uses the masks and the ways on of the cycle before
            before = self.recent.get(self.cycle - 1)
            mask = self.way_mask[request["part"]]
            if before is not None:
                mask = (before["mask"] >> (16 * request["part"])) & 0xFFFF
                if not (before["power"]["eligible"] >> commit["way"]) & 1:
                    self.error(f"victim way {commit['way']} was not on in the cycle before: {commit}")
            if not (mask >> commit["way"]) & 1:
                self.error(f"victim way {commit['way']} outside the mask of partition {request['part']}")
            victim = self.occupant.pop((set_index, commit["way"]), None)
            self.occupant_part.pop((set_index, commit["way"]), None)
            commit["victim"] = victim
            # The record flags a write-back, so only a dirty victim may carry it
            victim_dirty = victim is not None and victim in self.dirty
            if commit["evict"] != victim_dirty:
                self.error(f"evict flag {commit['evict']} for victim {victim} (dirty {victim_dirty}): {commit}")
            if victim_dirty:
                self.dirty.discard(victim)
                self.evicted.setdefault(victim, []).append(bytearray(self.ref_line(victim)))
        if commit["kind"] == OP_WRITE:
            self.dirty.add(line)
            data = self.ref_line(line)
            new = int_to_bytes(request["data"])
            for byte in range(LINE_BYTES):
                if (request["mask"] >> byte) & 1:
                    data[byte] = new[byte]
        elif outcome == OUT_HIT:
            self.expected[key] = bytearray(self.ref_line(line))
        elif outcome in (OUT_MERGE, OUT_MISS):
            self.mshr_reads.setdefault(commit["mshr"], []).append(key)
        else:
            self.error(f"unexpected read outcome {OUTCOME_NAMES[outcome]}")

    def _check_victim(self, commit):
        """Restate the victim rule from the row in stage D and the masks and ways on of the cycle before."""
        dut = self.dut
        before = self.recent.get(self.cycle - 1)
        if before is None:
            return
        pipe = dut.u_slice.u_pipe
        request = self.outstanding.get(self._commit_key(commit))
        if request is None:
            return
        row = int(pipe.d_row.value)
        new_row = int(pipe.d_new_row.value)
        valid = int(pipe.valid_ways.value)
        ways = range(self.num_ways)
        state = [unpack(STATE_FIELDS, (row >> (9 * w)) & 0x1FF) for w in ways]
        after = [unpack(STATE_FIELDS, (new_row >> (9 * w)) & 0x1FF)["cost"] for w in ways]
        mask = (before["mask"] >> (16 * request["part"])) & 0xFFFF
        on = before["power"]["eligible"]
        eligible = [w for w in ways if (mask >> w) & 1 and (on >> w) & 1 and not state[w]["pending"]]
        costs = [state[w]["cost"] for w in ways]
        candidates = [w for w in eligible if not (valid >> w) & 1]
        if not candidates:
            lowest = min(costs[w] for w in eligible)
            for w in eligible:
                costs[w] -= lowest
            candidates = [w for w in eligible if costs[w] == 0]
        lfsr = int(dut.lfsr.value)
        start = ((lfsr & 0xFF) * self.num_ways) >> 8
        expected = next(w % self.num_ways for w in range(start, start + self.num_ways)
                        if w % self.num_ways in candidates)
        self.victims_checked += 1
        older = self.recent.get(self.cycle - 2)
        if before["hold"] and older is not None and (older["mask"] != before["mask"]
                                                     or older["power"]["eligible"] != on):
            self.victims_after_change += 1
        if commit["way"] != expected:
            self.error(f"victim way {commit['way']}, expected {expected} from eligible {eligible} "
                       f"and candidates {candidates} at start {start}: {commit}")
        if after != costs:
            self.error(f"costs after the miss {after}, expected {costs} (eligible {eligible}): {commit}")

    @staticmethod
    def _commit_key(commit):
        tag = unpack(TAG_FIELDS, commit["tag"])
        return (tag["port"], tag["write"], tag["entry"])

    def _on_response(self, port, rsp):
        tag = unpack(TAG_FIELDS, rsp["tag"])
        key = (tag["port"], tag["write"], tag["entry"])
        if tag["port"] != port:
            self.error(f"answer for port {tag['port']} left on port {port}")
        request = self.outstanding.pop(key, None)
        if request is None:
            self.error(f"answer for unknown or already answered request {key}")
            return
        self.answered[key] = self.cycle
        if tag["write"]:
            return
        expected = self.expected.pop(key, None)
        if expected is None:
            self.error(f"read {key} answered before its value was known")
            return
        bad_words = self.poisoned.get(request["line"], 0)
        expect_err = bool(word_mask(request["mask"]) & bad_words)
        if rsp["err"] != expect_err:
            self.error(f"read {key} line {request['line']:#x} err {rsp['err']}, expected {int(expect_err)}")
        got = int_to_bytes(rsp["data"])
        for byte in range(LINE_BYTES):
            if (bad_words >> (byte // 8)) & 1:
                continue
            if (request["mask"] >> byte) & 1 and got[byte] != expected[byte]:
                self.error(
                    f"read {key} line {request['line']:#x} byte {byte}: got {got[byte]:#04x} "
                    f"expected {expected[byte]:#04x}"
                )
                break

    def on_writeback(self, line, new, beats):
        values = self.evicted.get(line)
        if not values:
            self.error(f"write-back of line {line:#x} without an eviction")
            return
        value = values.pop(0)
        bad_words = self.poisoned.get(line, 0)
        for word in range(WORDS):
            strobes = (beats[word // 4][1] >> (8 * (word % 4))) & 0xFF
            if (bad_words >> word) & 1:
                if strobes:
                    self.error(f"write-back of line {line:#x} writes poisoned word {word}")
                value[8 * word:8 * word + 8] = new[8 * word:8 * word + 8]
            elif strobes != 0xFF:
                self.error(f"write-back of line {line:#x} drops good word {word}")
        if bytes(new) != bytes(value):
            diff = [i for i in range(LINE_BYTES) if new[i] != value[i]]
            self.error(f"write-back of line {line:#x} carries wrong data in bytes {diff}")
            same_as = [hex(other) for other, data in self.ref.items() if bytes(data) == bytes(new)]
            self.log.info("memory before %s, ref lines equal %s, initial %s",
                          bytes(self.mem.line(line)) == bytes(new), same_as,
                          bytes(initial_line(line)) == bytes(new))

    def _on_state_write(self, set_index, row):
        ways = {}
        for way in range(self.num_ways):
            ways[way] = unpack(STATE_FIELDS, (row >> (9 * way)) & 0x1FF)
        self.state_writes.append((self.cycle, set_index, ways))
        # Ops write state in order, so a fill's write is the first after its commit
        if self.stash_costs and self.stash_costs[0][0] < self.cycle:
            _, fill_set, way, cost = self.stash_costs.pop(0)
            if fill_set != set_index or ways[way]["cost"] != cost:
                self.error(f"stash fill of set {fill_set} way {way} left cost {ways[way]['cost']} "
                           f"in set {set_index}, expected {cost}")

    def dump_line(self, line):
        for commit in self.commits:
            if commit["line"] == line or commit.get("victim") == line:
                tag = unpack(TAG_FIELDS, commit["tag"])
                self.log.info(
                    "cycle %d line %#x kind %d %s src %d way %d mshr %d tag %s evict %d",
                    commit["cycle"], commit["line"],
                    commit["kind"], OUTCOME_NAMES[commit["outcome"]], commit["src"], commit["way"],
                    commit["mshr"], (tag["port"], tag["write"], tag["entry"]), commit["evict"])

    def check(self):
        if self.errors:
            for text in self.errors:
                if " line 0x" in text:
                    self.dump_line(int(text.split(" line 0x")[1].split()[0], 16))
                    break
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
        assert not self.outstanding, f"{len(self.outstanding)} requests never answered"
        assert self.stash_events == self.stash_allocs, \
            f"{self.stash_events} stash allocation events for {self.stash_allocs} stash misses"
