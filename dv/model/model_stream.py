"""Synthetic design stream for the scoreboard's own tests."""

from __future__ import annotations

import heapq
import random
from collections import deque

from llc_model import LlcModel
from model_bursts import burst_shape
from model_registers import (
    REG_BAND,
    REG_IO_COST,
    REG_PART_MAP_BASE,
    REG_PERIOD,
    REG_POLICY_MODE,
    REG_STASH_ENABLE,
    REG_THRESH_INIT,
    REG_THRESH_LIMITS,
    REG_WAY_MASK_BASE,
    RegisterFile,
)
from model_defs import (
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    OP_FILL,
    OP_READ,
    OP_WRITE,
    OUT_FILL,
    OUT_HIT,
    OUT_MERGE,
    OUT_MISS,
    OUT_REPLAY,
    OUT_SELF_FILL,
    RESP_OKAY,
    RESP_SLVERR,
    SRC_MEM,
    SRC_WBUF,
    WB_ENTRIES,
    byte_mask_bits,
    make_build,
    stash_request,
)

BUS_MASK = (1 << 256) - 1
FAULTS = (
    "r_data",
    "victim_way",
    "drop_b",
    "wb_data",
    "early_b",
    "spurious_replay",
    "stale_fetch",
    "fill_order",
    "wb_order",
    "merge_view",
    "skip_line_order",
    "core_stash_flag",
)
STASH_USERS = (0x64, 0xE4, 0x164, 0x1E4, 0x1C2)


def memory_pattern(line):
    value = 0
    for word in range(8):
        value |= ((line * 0x9E3779B97F4A7C15 + word * 0x51ED27) & 0xFFFFFFFFFFFFFFFF) << (64 * word)
    return value


class Op:
    """One slave-port burst as the synthetic design sees it."""

    def __init__(self, port, write, id, addr, length, size, burst, user):
        self.port = port
        self.write = write
        self.id = id
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.user = user
        self.requester = user & 0x1F
        self.io = user >> 5 & 1
        self.stash = False
        self.stash_cost = 0
        self.part = 0
        self.snapshot = 0
        self.line = addr >> 6
        self.shape = burst_shape(addr, length, size, burst)
        self.mask = 0 if write else self.shape.mask
        self.data = 0
        self.w_beats = []
        self.seq = None
        self.slice = None
        self.ready = None
        self.value = None
        self.error = False
        self.response_ready = None
        self.retry = 0

    def answer(self, data, err, cycle, own_view=None):
        pass


class SyntheticDesign:
    """Plays a cache that behaves as specified and reports to a scoreboard.

    Outcomes come from a private LlcModel, but read data comes from a flat
    image of the address space written in commit order and write-back data
    from that image at eviction, so the scoreboard's data path is checked
    against an independent reading of the ordering rules.
    """

    def __init__(self, scoreboard, build="min", seed=1, fault=None, memory_latency=(8, 40)):
        self.scoreboard = scoreboard
        self.build = make_build(build)
        self.random = random.Random(seed)
        self.stash_random = random.Random(seed + 1000)
        self.fault = fault
        self.fault_done = False
        self.memory_latency = memory_latency
        self.shadow = LlcModel(self.build)
        self.image = {}
        self.memory = {}
        self.counts = [self.random.getrandbits(16) for _ in range(32)]
        self.read_seq = [0] * 4
        self.write_seq = [0] * 4
        self.outstanding = {}
        self.w_queue = [deque() for _ in range(4)]
        self.r_burst = [None] * 4
        self.slice_inbox = [deque() for _ in range(self.build.slices)]
        self.replay_queue = [deque() for _ in range(self.build.slices)]
        self.fill_ready = [[] for _ in range(self.build.slices)]
        self.fill_waiters = {}
        self.ar_queue = [deque() for _ in range(self.build.slices)]
        self.r_pending = [[] for _ in range(self.build.slices)]
        self.wb_pending = [[] for _ in range(self.build.slices)]
        self.wb_in_flight = [{} for _ in range(self.build.slices)]
        self.wb_w_queue = [deque() for _ in range(self.build.slices)]
        self.wb_b_pending = [[] for _ in range(self.build.slices)]
        self.order = 0
        self.r_beats_sent = 0
        self.b_sent = 0
        self.done_ops = 0
        self.total_ops = 0
        self.registers = RegisterFile(self.build)
        self.register_writes = 0

    # Stimulus

    def random_op(self, port, lines):
        op = self.plain_op(port, lines)

        # Turn some writes into stash requests, from a generator of their own so that plain streams stay as they were
        if op.write and self.stash_random.random() < 0.3:
            op.user = self.stash_random.choice(STASH_USERS)
            op.requester = op.user & 0x1F
            op.io = op.user >> 5 & 1
        return op

    def plain_op(self, port, lines):
        choice = self.random.random()
        line = self.random.choice(lines)
        base = line << 6
        user = self.random.choice([0, 1, 2, 3, 31, 32 + 4])
        id = self.random.randrange(4)
        if choice < 0.04:
            return Op(port, self.random.random() < 0.5, id, base + 32, 1, 5, BURST_INCR, user)
        if choice < 0.45:
            kind = self.random.random()
            if kind < 0.5:
                return Op(port, False, id, base, 1, 5, BURST_INCR, user)
            if kind < 0.75:
                return Op(port, False, id, base + 8 * self.random.randrange(8), 0, 3, BURST_FIXED, user)
            if kind < 0.9:
                return Op(port, False, id, base + 4 * self.random.randrange(16), 3, 2, BURST_WRAP, user)
            return Op(port, False, id, base + self.random.randrange(60), 2, 0, BURST_INCR, user)
        kind = self.random.random()
        if kind < 0.3:
            return Op(port, True, id, base, 1, 5, BURST_INCR, user)
        if kind < 0.6:
            return Op(port, True, id, base + 8 * self.random.randrange(8), 0, 3, BURST_INCR, user)
        if kind < 0.8:
            return Op(port, True, id, base + self.random.randrange(60), 1, 1, BURST_INCR, user)
        return Op(port, True, id, base + 16 * self.random.randrange(4), 0, 4, BURST_INCR, user)

    def make_lines(self, count, set_count=2):
        lines = set()
        while len(lines) < count:
            lines.add((self.random.getrandbits(30) << self.build.set_bits) | self.random.randrange(set_count))
        return sorted(lines)

    # Main loop

    def run(self, ops_per_port=200, line_count=None, max_cycles=200000, offer=0.3, config_every=0):
        if line_count is None:
            line_count = self.build.ways * self.build.slices * 3
        lines = self.make_lines(line_count)
        remaining = [ops_per_port] * 4
        self.total_ops = 4 * ops_per_port
        cycle = 0
        while cycle < max_cycles:
            self.shadow.advance(cycle)
            self.step_counts(cycle)
            if config_every and cycle % config_every == config_every - 1:
                self.write_register(cycle)
            if config_every and cycle % config_every == config_every // 2 and self.stash_random.random() < 0.3:
                self.register_write(cycle, REG_STASH_ENABLE, self.stash_random.getrandbits(32))
            for port in range(4):
                if remaining[port] and self.random.random() < offer:
                    self.accept(cycle, self.random_op(port, lines))
                    remaining[port] -= 1
                self.send_w(cycle, port)
            for slice_index in range(self.build.slices):
                self.memory_side(cycle, slice_index)
                self.slice_step(cycle, slice_index)
            for port in range(4):
                self.respond(cycle, port)
            if not any(remaining) and self.idle():
                return cycle
            cycle += 1
        raise AssertionError(f"synthetic design hung: {self.done_ops} of {self.total_ops} ops done after {max_cycles} cycles")

    def idle(self):
        if self.outstanding and any(self.outstanding.values()):
            return False
        for slice_index in range(self.build.slices):
            if self.slice_inbox[slice_index] or self.replay_queue[slice_index] or self.fill_ready[slice_index]:
                return False
            if self.ar_queue[slice_index] or self.r_pending[slice_index] or self.wb_pending[slice_index]:
                return False
            if self.wb_in_flight[slice_index] or self.shadow.slices[slice_index].mshr_by_index:
                return False
        return True

    def write_register(self, cycle):
        parts = self.build.parts
        choice = self.random.randrange(8)
        if choice == 0:
            addr, data = REG_PERIOD, self.random.choice([3, 4, 5, 6])
        elif choice == 1:
            addr, data = REG_THRESH_LIMITS, self.random.randrange(200) | self.random.randrange(100, 400) << 16
        elif choice == 2:
            addr, data = REG_BAND, self.random.randrange(8) | self.random.randrange(4, 16) << 16
        elif choice == 3:
            addr, data = REG_POLICY_MODE, self.random.randrange(4)
        elif choice == 4:
            addr, data = REG_WAY_MASK_BASE + 4 * self.random.randrange(parts), self.random.getrandbits(16)
        elif choice == 5:
            addr, data = REG_PART_MAP_BASE + 4 * self.random.randrange(8), self.random.getrandbits(32)
            if self.random.random() < 0.8:
                data = sum(self.random.randrange(parts) << (4 * slot) for slot in range(8))
        elif choice == 6:
            addr, data = REG_THRESH_INIT, self.random.randrange(300)
        else:
            addr, data = REG_IO_COST, self.random.randrange(2)
        self.register_write(cycle, addr, data)

    def register_write(self, cycle, addr, data):
        refused, changes = self.registers.write(addr, data)
        expected = self.scoreboard.reg_write(cycle, addr, data)
        if expected != refused:
            raise AssertionError(f"register write {addr:#x} {data:#x}: scoreboard says refused={expected}, design {refused}")
        if changes:
            self.shadow.schedule(cycle + 2, 1, self.shadow.set_config, changes)
        self.register_writes += 1

    def step_counts(self, cycle):
        for core in range(32):
            if self.random.random() < 0.7:
                self.counts[core] = (self.counts[core] + self.random.randrange(1, 9)) & 0xFFFF
        self.scoreboard.issued(cycle, self.counts)

    # Slave side

    def accept(self, cycle, op):
        op.stash, op.stash_cost = stash_request(op.user, op.write, self.shadow.config.stash_enable)
        op.part = self.shadow.config.part_map[op.user & 0x3F]
        op.slice = self.shadow.home(op.line)
        if op.write:
            op.seq = self.write_seq[op.port]
            self.write_seq[op.port] += 1
            self.scoreboard.aw_accepted(cycle, op.port, op.id, op.addr, op.length, op.size, op.burst, op.user)
            self.make_w_beats(op)
            self.w_queue[op.port].append(op)
        else:
            op.seq = self.read_seq[op.port]
            self.read_seq[op.port] += 1
            op.snapshot = self.counts[op.requester]
            self.scoreboard.ar_accepted(cycle, op.port, op.id, op.addr, op.length, op.size, op.burst, op.user)
            if op.shape.supported:
                op.ready = cycle + 2
                self.slice_inbox[op.slice].append(op)
            else:
                op.value = 0
                op.error = True
                op.response_ready = cycle + 3
        self.outstanding.setdefault((op.port, op.write, op.id), deque()).append(op)

    def make_w_beats(self, op):
        for beat in range(op.shape.count):
            data = self.random.getrandbits(256)
            if op.shape.supported:
                low, high = op.shape.beats[beat]
                base = low & ~31
                lanes = ((1 << (high - low + 1)) - 1) << (low - base)
                strb = lanes if self.random.random() < 0.8 else lanes & self.random.getrandbits(32)
                if op.size == 5 and op.length == 1 and self.random.random() < 0.5:
                    strb = lanes
                enabled = strb & lanes
                bits = byte_mask_bits(enabled) << (8 * base)
                op.data = (op.data & ~bits) | ((data << (8 * base)) & bits)
                op.mask |= enabled << base
            else:
                strb = self.random.getrandbits(32)
            op.w_beats.append((data, strb))

    def send_w(self, cycle, port):
        queue = self.w_queue[port]
        if not queue:
            return
        op = queue[0]
        data, strb = op.w_beats.pop(0)
        self.scoreboard.w_beat(cycle, port, data, strb, int(not op.w_beats))
        if op.w_beats:
            return
        queue.popleft()
        if op.shape.supported:
            op.ready = cycle + 2
            self.slice_inbox[op.slice].append(op)
        else:
            op.error = True
            op.response_ready = cycle + 2

    def respond(self, cycle, port):
        # R channel, bursts never interleaved
        op = self.r_burst[port]
        if op is None:
            for key, queue in self.outstanding.items():
                if key[0] == port and not key[1] and queue and queue[0].response_ready is not None and queue[0].response_ready <= cycle:
                    op = queue[0]
                    op.retry = 0
                    break
        if op is not None:
            beat = op.retry
            if op.shape.supported:
                low, _ = op.shape.beats[beat]
                data = (op.value >> (8 * (low & ~31))) & BUS_MASK
            else:
                data = 0
            self.r_beats_sent += 1
            if self.fault == "r_data" and not self.fault_done and op.shape.supported and self.r_beats_sent > 20:
                data ^= 1 << (8 * (low & 31))
                self.fault_done = True
            last = beat == op.shape.count - 1
            self.scoreboard.r_beat(cycle, port, op.id, data, RESP_SLVERR if op.error else RESP_OKAY, int(last))
            op.retry += 1
            if last:
                self.r_burst[port] = None
                self.outstanding[(port, False, op.id)].popleft()
                self.done_ops += 1
            else:
                self.r_burst[port] = op

        # B channel
        for key, queue in self.outstanding.items():
            if key[0] == port and key[1] and queue and queue[0].response_ready is not None and queue[0].response_ready <= cycle:
                op = queue.popleft()
                self.b_sent += 1
                self.done_ops += 1
                if self.fault == "drop_b" and not self.fault_done and self.b_sent == 5:
                    self.fault_done = True
                    break
                self.scoreboard.b_resp(cycle, port, op.id, RESP_SLVERR if op.error else RESP_OKAY)
                break

    # Slice

    def emit(self, cycle, slice_index, kind, outcome, src, evict, line, op, way, mshr, stash=0):
        fields = dict(
            kind=kind,
            outcome=outcome,
            src=src or 0,
            evict=evict,
            line=line,
            tag_port=op.port if op else 0,
            tag_write=int(op.write) if op else 0,
            tag_entry=(op.seq & 0x7F) if op else 0,
            seq=(op.seq & 0xFFF) if op else 0,
            way=way or 0,
            mshr=mshr or 0,
            stash=int(op.stash) if op else int(stash),
        )
        if self.fault == "core_stash_flag" and not self.fault_done and op and op.write and op.user == 0x1C2:
            fields["stash"] = 1
            self.fault_done = True
        if self.fault == "victim_way" and not self.fault_done and outcome == OUT_MISS and evict:
            fields["way"] = (fields["way"] + 1) % self.build.ways
            self.fault_done = True
        if self.fault == "stale_fetch" and not self.fault_done and outcome == OUT_MISS and src == SRC_WBUF:
            fields["src"] = SRC_MEM
            self.fault_done = True
        self.scoreboard.commit(cycle, slice_index, **fields)

    def slice_step(self, cycle, slice_index):
        shadow_slice = self.shadow.slices[slice_index]
        # Fills go first
        ready = self.fill_ready[slice_index]
        if ready and ready[0][0] <= cycle:
            if self.fault == "fill_order" and not self.fault_done:
                self.swap_memory_fills(cycle, shadow_slice, ready)
            _, _, mshr_index = heapq.heappop(ready)
            mshr = shadow_slice.mshr_by_index[mshr_index]
            self.emit(cycle, slice_index, OP_FILL, OUT_FILL, mshr.src, 0, mshr.line, None, mshr.way, mshr_index, mshr.stash)
            shadow_slice.fill(mshr, cycle)
            # Answer the read targets with the line as the fill leaves it
            value = self.line_value(mshr.line)
            for waiter in self.fill_waiters.pop((slice_index, mshr_index), []):
                waiter.response_ready = cycle + 4
                if self.fault == "merge_view" and not self.fault_done and waiter.value != value:
                    self.fault_done = True
                    continue
                waiter.value = value
            return

        # Then replays, then new requests
        op = None
        replays = self.replay_queue[slice_index]
        if replays and replays[0].retry <= cycle:
            op = replays[0]
            from_replay = True
        else:
            inbox = self.slice_inbox[slice_index]
            if inbox and inbox[0].ready <= cycle:
                op = inbox[0]
                from_replay = False
        if op is None:
            return

        decision = shadow_slice.decide(op, cycle)
        if self.fault == "spurious_replay" and not self.fault_done and decision.outcome == OUT_HIT and not from_replay:
            self.fault_done = True
            self.emit(cycle, slice_index, OP_WRITE if op.write else OP_READ, OUT_REPLAY, 0, 0, op.line, op, 0, 0)
            return
        if self.fault == "skip_line_order" and not self.fault_done and decision.reason.startswith("line order"):
            unordered = shadow_slice.decide(op, cycle, line_order=False)
            if unordered.outcome in (OUT_HIT, OUT_MERGE):
                decision = unordered
                self.fault_done = True
        if decision.outcome == OUT_REPLAY:
            if not from_replay:
                self.slice_inbox[slice_index].popleft()
                replays.append(op)
            # Retry a line-order replay soon, so that ops often meet the cycle after an older commit
            op.retry = cycle + (2 if decision.reason.startswith("line order") else 5)
            shadow_slice.apply(decision, op, cycle, None)
            self.emit(cycle, slice_index, OP_WRITE if op.write else OP_READ, OUT_REPLAY, 0, 0, op.line, op, 0, 0)
            return

        # Admit a miss only with a free MSHR and, for a dirty victim, a free write-back entry
        mshr_index = None
        if decision.outcome in (OUT_MISS, OUT_SELF_FILL):
            free = [index for index in range(self.build.mshrs) if index not in shadow_slice.mshr_by_index]
            if not free or (decision.evict and shadow_slice.live_write_backs >= WB_ENTRIES):
                return
            mshr_index = free[0]
        if from_replay:
            replays.popleft()
        else:
            self.slice_inbox[slice_index].popleft()

        # The flat image gives the value every read must return
        current = self.line_value(op.line)
        if op.write:
            bits = byte_mask_bits(op.mask)
            self.image[op.line] = (current & ~bits) | (op.data & bits)
            op.response_ready = cycle + 4
        else:
            op.value = current
        victim_value = None
        if decision.outcome == OUT_MISS and decision.evict:
            victim_value = self.line_value(decision.victim_line)

        merge_mshr = decision.mshr.index if decision.mshr is not None else None
        fields = (decision.src, decision.evict, op.line, op, decision.way, mshr_index if mshr_index is not None else merge_mshr)
        kind = OP_WRITE if op.write else OP_READ
        self.emit(cycle, slice_index, kind, decision.outcome, *fields)
        evictions_before = len(self.shadow.evictions[slice_index])
        shadow_slice.apply(decision, op, cycle, mshr_index)

        # Follow up in the memory system
        if decision.outcome == OUT_MISS and decision.evict:
            entry = self.shadow.evictions[slice_index][evictions_before]
            self.wb_pending[slice_index].append([entry, victim_value, cycle])
        if decision.outcome in (OUT_MISS, OUT_MERGE) and not op.write:
            target = decision.mshr.index if decision.outcome == OUT_MERGE else mshr_index
            self.fill_waiters.setdefault((slice_index, target), []).append(op)
        elif decision.outcome != OUT_MISS and not op.write:
            op.response_ready = cycle + 4
        if decision.outcome == OUT_MISS:
            if decision.src == SRC_MEM:
                self.ar_queue[slice_index].append(mshr_index)
            else:
                self.push_fill(slice_index, cycle + 4, mshr_index)
        elif decision.outcome == OUT_SELF_FILL:
            self.push_fill(slice_index, cycle + 4, mshr_index)
        if self.fault == "early_b" and not self.fault_done and op.write and decision.outcome == OUT_MISS:
            op.response_ready = cycle
            self.fault_done = True

    def line_value(self, line):
        value = self.image.get(line)
        if value is None:
            value = self.memory.get(line, memory_pattern(line))
        return value

    def swap_memory_fills(self, cycle, shadow_slice, ready):
        due = sorted(item for item in ready if item[0] <= cycle)
        memory_fills = [item for item in due if shadow_slice.mshr_by_index[item[2]].src == SRC_MEM]
        if len(memory_fills) >= 2:
            first, second = memory_fills[0], memory_fills[1]
            ready.remove(first)
            ready.remove(second)
            ready.append((first[0], first[1], second[2]))
            ready.append((second[0], second[1], first[2]))
            heapq.heapify(ready)
            self.fault_done = True

    def push_fill(self, slice_index, cycle, mshr_index):
        self.order += 1
        heapq.heappush(self.fill_ready[slice_index], (cycle, self.order, mshr_index))

    # Memory side

    def memory_side(self, cycle, slice_index):
        shadow_slice = self.shadow.slices[slice_index]

        # Issue one line read
        if self.ar_queue[slice_index]:
            mshr_index = self.ar_queue[slice_index].popleft()
            mshr = shadow_slice.mshr_by_index[mshr_index]
            self.scoreboard.mem_ar(cycle, slice_index, mshr_index, mshr.line << 6, 1, 5, BURST_INCR, cache=0b0011, prot=0)
            value = self.memory.get(mshr.line, memory_pattern(mshr.line))
            due = cycle + self.random.randint(*self.memory_latency)
            self.order += 1
            heapq.heappush(self.r_pending[slice_index], (due, self.order, mshr_index, 0, value & BUS_MASK))
            self.order += 1
            heapq.heappush(self.r_pending[slice_index], (due + self.random.randint(1, 3), self.order, mshr_index, 1, value >> 256))

        # Return at most one read beat
        pending = self.r_pending[slice_index]
        if pending and pending[0][0] <= cycle:
            _, _, mshr_index, beat, data = heapq.heappop(pending)
            self.scoreboard.mem_r(cycle, slice_index, mshr_index, data, RESP_OKAY, beat)
            mshr = shadow_slice.mshr_by_index[mshr_index]
            mshr.beats[beat] = (data, False)
            if beat == 1:
                mshr.last_cycle = cycle
                mshr.now = self.counts[mshr.requester]
                self.push_fill(slice_index, cycle + 3, mshr_index)

        # Start one write-back whose older same-line writes have their B
        in_flight = self.wb_in_flight[slice_index]
        for position, item in enumerate(self.wb_pending[slice_index]):
            entry, value, evict_cycle = item
            if evict_cycle >= cycle:
                break
            older_busy = any(other[0].line == entry.line for other in self.wb_pending[slice_index][:position])
            older_busy = older_busy or any(busy[0].line == entry.line for busy in in_flight.values())
            if older_busy and self.fault == "wb_order" and not self.fault_done:
                older_busy = False
                self.fault_done = True
            free = [index for index in range(WB_ENTRIES) if index not in in_flight]
            if older_busy or not free:
                continue
            del self.wb_pending[slice_index][position]
            awid = self.random.choice(free)
            in_flight[awid] = [entry, value, 0]
            self.scoreboard.mem_aw(cycle, slice_index, awid, entry.line << 6, 1, 5, BURST_INCR)
            self.wb_w_queue[slice_index].append(awid)
            break

        # Send one write beat
        if self.wb_w_queue[slice_index]:
            awid = self.wb_w_queue[slice_index][0]
            item = in_flight[awid]
            entry, value, beat = item
            data = (value >> (256 * beat)) & BUS_MASK
            if self.fault == "wb_data" and not self.fault_done:
                data ^= 1 << 17
                self.fault_done = True
            self.scoreboard.mem_w(cycle, slice_index, data, 0xFFFFFFFF, beat)
            item[2] += 1
            if item[2] == 2:
                self.wb_w_queue[slice_index].popleft()
                self.memory[entry.line] = value
                self.order += 1
                heapq.heappush(self.wb_b_pending[slice_index], (cycle + self.random.randint(1, 12), self.order, awid))

        # Return at most one B
        b_pending = self.wb_b_pending[slice_index]
        if b_pending and b_pending[0][0] <= cycle:
            _, _, awid = heapq.heappop(b_pending)
            entry = in_flight.pop(awid)[0]
            self.scoreboard.mem_b(cycle, slice_index, awid, RESP_OKAY)
            entry.b_cycle = cycle
            shadow_slice.live_write_backs -= 1
