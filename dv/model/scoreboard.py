"""Top-level scoreboard for the LLC."""

from __future__ import annotations

from collections import defaultdict, deque

from llc_model import LlcModel, ModelError
from model_bursts import burst_shape
from model_maint import MaintModel
from model_power import (
    ALL_BITS,
    INIT_WAYS_ON,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_WAY_ENABLE,
    REG_WAY_MASK_BASE,
)
from model_defs import (
    BURST_INCR,
    FK_TRAIN,
    LINE_BYTES,
    MAX_TARGETS,
    NUM_PORTS,
    OP_FILL,
    OP_MAINT,
    OP_READ,
    OP_WRITE,
    OUT_FILL,
    OUT_HIT,
    OUT_MAINT,
    OUT_MERGE,
    OUT_MISS,
    OUTCOME_NAMES,
    OUT_REPLAY,
    OUT_SELF_FILL,
    RESP_OKAY,
    RESP_SLVERR,
    SEQ_MASK,
    SRC_MEM,
    SRC_NAMES,
    WB_ENTRIES,
    CommitRecord,
    byte_mask_bits,
    decode_commit,
    make_build,
    stash_request,
)
from model_ecc import LOG_READ_LAG, InjectionError
from model_stray import CHANNEL_B, CHANNEL_R, StrayResponse
from model_registers import (
    PART_CNT_STRIDE,
    REG_INIT_STATUS,
    REG_PART_CNT_BASE,
    REG_SLICE_STATUS_BASE,
    STATUS_IN_FLIGHT_SHIFT,
    RegisterFile,
    counter_place,
)

BUS_MASK = (1 << 256) - 1
IRQ_MAINT_BIT = 1 << 2
IRQ_WAY_DONE = 1 << 5
IRQ_ERROR_BITS = 0x1B
LINE_ORDER_WINDOW = 4
COUNTER_QUIET_CYCLES = 12

# Event order inside one cycle
PRIORITY_ACCEPT = 1
PRIORITY_WDATA = 2
PRIORITY_MEM_B = 3
PRIORITY_MEM = 4
PRIORITY_COMMIT = 5
PRIORITY_RESPONSE = 6
PRIORITY_MAINT_DONE = 7


def _trace_text(value):
    if isinstance(value, int) and not isinstance(value, bool) and value > 9:
        return hex(value)
    if isinstance(value, CommitRecord):
        return value.describe()
    return str(value)


def _replay_stat(reason):
    if reason.startswith("line order"):
        return "replays_line_order_ahead" if "committed" in reason else "replays_line_order"
    return "replays_" + reason.replace(" ", "_")


class ScoreboardError(AssertionError):
    """A mismatch between the design and the model.

    The message is a short case: the stimulus, what the model expected and
    what was seen.
    """


class Request:
    __slots__ = (
        "port",
        "write",
        "seq",
        "id",
        "addr",
        "length",
        "size",
        "burst",
        "user",
        "requester",
        "io",
        "stash",
        "stash_cost",
        "part",
        "snapshot",
        "line",
        "slice",
        "shape",
        "mask",
        "data",
        "accept_cycle",
        "w_beats",
        "w_done_cycle",
        "commit_cycle",
        "commit_index",
        "answered",
        "answer_cycle",
        "expect_data",
        "expect_err",
        "own_view",
        "beats_seen",
    )

    def __init__(self, port, write, seq, id, addr, length, size, burst, user, cycle):
        self.port = port
        self.write = write
        self.seq = seq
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
        self.snapshot = None
        self.line = addr >> 6
        self.slice = None
        self.shape = burst_shape(addr, length, size, burst)
        self.mask = 0 if write else self.shape.mask
        self.data = 0
        self.accept_cycle = cycle
        self.w_beats = 0
        self.w_done_cycle = None
        self.commit_cycle = None
        self.commit_index = None
        self.answered = False
        self.answer_cycle = None
        self.expect_data = None
        self.expect_err = False
        self.own_view = None
        self.beats_seen = 0

    def answer(self, data, err, cycle, own_view=None):
        self.answered = True
        self.answer_cycle = cycle
        self.expect_data = data
        self.expect_err = err
        self.own_view = own_view

    def describe(self):
        kind = "write" if self.write else "read"
        shape = "" if self.shape.supported else " (unsupported)"
        stash = f" (stash, cost {self.stash_cost})" if self.stash else ""
        return (
            f"{kind} port {self.port} id {self.id:#x} seq {self.seq} addr {self.addr:#x} len {self.length} "
            f"size {self.size} burst {self.burst} user {self.user:#x}{stash}{shape} accepted in cycle {self.accept_cycle}"
        )


class MemoryWrite:
    __slots__ = ("entry", "beats")

    def __init__(self, entry):
        self.entry = entry
        self.beats = 0


class Scoreboard:
    """Checks every port of bw_llc and the slice commit records.

    Put dv/model on sys.path and ``from scoreboard import Scoreboard``.

    Cycle numbering. Every hook takes ``cycle``, counted from the first rising
    edge after reset release (cycle 0 is the period that edge starts). A
    handshake "in cycle n" had valid and ready high during cycle n, so it is
    sampled at the edge that ends cycle n. Hooks must be called with
    nondecreasing cycle numbers. Within one cycle they may come in any order,
    because the scoreboard queues the events of the current cycle and
    processes them in a fixed order once a later cycle (or ``finish``)
    arrives. The APB hooks are the exceptions, they answer
    at once.

    Errors. With ``raise_on_error`` (the default) the first mismatch raises
    ScoreboardError, from the hook call that made the scoreboard process
    that cycle (usually a hook of the next cycle). Otherwise mismatches are
    appended to ``errors`` and the scoreboard carries on with the model's
    own view; ``finish`` raises when the list is not empty. An event the
    model cannot handle (a missing issued count, a maintenance start whose
    PSLVERR is neither predictable nor given) is an error too, never a
    silent pass.
    """

    def __init__(self, build="default", *, issued_at=None, raise_on_error=True, log=None, strict_replays=True, trace=None):
        """Create a scoreboard for one build.

        build: a build name ("default", "min",
            "odd", "max", "mid") or a dict with the keys slices, ways, sets,
            mshrs, parts, hist_entries.
        issued_at: optional callable ``issued_at(cycle) -> sequence of 32
            ints``, the registered issued counts of that cycle. When it is
            None the testbench must call ``issued`` for every cycle in which
            an AR is accepted on a slave port or a last R beat is accepted on
            a memory port (calling it every cycle is simplest).
        log: optional callable taking one string, used for progress lines.
        trace: optional callable taking one string, called with every event
            as it is processed (cycle, handler and arguments), for debugging.
        strict_replays: when True (the default) the replay causes are
            exact. A request must replay, and may only replay, when its
            line has a fifth read target, no eligible way or another
            request of the line that replayed at an earlier decision and
            had not committed with another outcome two or more cycles
            before (for a replayed request, only requests first replayed
            before it count). When False, line order is not required, and a
            replay the model cannot explain passes while another request
            of the line is outstanding or one of the line committed or
            replayed in the last four cycles.
        """
        self.build = make_build(build)
        self.issued_at = issued_at
        self.raise_on_error = raise_on_error
        self.log = log
        self.strict_replays = strict_replays
        self.trace = trace
        self.errors = []
        # A test that sends unexpected memory responses on purpose sets this
        self.expect_strays = False
        # A test that sets this gets the maintenance done cycle from the done rule alone and irq compared
        # under every IRQ_ENABLE value
        self.exact_done = False
        self.last_ack = None
        self._reset_state()

    def _reset_state(self):
        self.model = LlcModel(self.build)
        self.registers = RegisterFile(self.build)
        self.cycle = None
        self.queue = []
        self.issued_counts = {}
        self.read_seq = [0] * NUM_PORTS
        self.write_seq = [0] * NUM_PORTS
        self.uncommitted = defaultdict(deque)
        self.responses = defaultdict(deque)
        self.write_data_wait = [deque() for _ in range(NUM_PORTS)]
        self.early_w = [deque() for _ in range(NUM_PORTS)]
        self.r_burst = [None] * NUM_PORTS
        self.same_id_line = defaultdict(deque)
        self.line_requests = defaultdict(int)
        self.line_responses = defaultdict(list)
        self.line_recent = {}
        self.commit_index = [0] * self.build.slices
        self.last_commit_cycle = [None] * self.build.slices
        self.fill_order = [[] for _ in range(self.build.slices)]
        self.mem_write_queue = [deque() for _ in range(self.build.slices)]
        self.mem_early_w = [deque() for _ in range(self.build.slices)]
        self.mem_in_flight = [{} for _ in range(self.build.slices)]
        self.stats = getattr(self, "stats", None) or defaultdict(int)
        self.init_seen = False
        self.release_cycle = -(1 << 62)
        self.maint = MaintModel(self)
        self.model.power.report = self._error
        self.model.power.other_irq = self._other_irq

    # Error reporting

    def _error(self, cycle, what, stimulus, expected, seen):
        message = f"cycle {cycle}: {what}\n  stimulus: {stimulus}\n  expected: {expected}\n  seen:     {seen}"
        self.errors.append(message)
        if self.log:
            self.log("scoreboard mismatch: " + message)
        if self.raise_on_error:
            raise ScoreboardError(message)

    # Event queue

    def _enqueue(self, cycle, priority, handler, *arguments):
        if self.cycle is not None and cycle < self.cycle:
            raise ScoreboardError(f"hook called for cycle {cycle} after cycle {self.cycle}")
        if self.cycle is None or cycle > self.cycle:
            self._flush()
            self.cycle = cycle
        self.queue.append((priority, len(self.queue), handler, arguments))

    def _flush(self):
        if self.cycle is None:
            return
        cycle = self.cycle
        self.model.advance(cycle)
        # Commits of this cycle see the way states of the cycle before
        self.model.power.advance(cycle - 1)
        queue = sorted(self.queue, key=lambda item: (item[0], item[1]))
        self.queue = []
        for _, _, handler, arguments in queue:
            if self.trace:
                self.trace(f"{cycle} {handler.__name__[4:]} " + " ".join(_trace_text(argument) for argument in arguments))
            try:
                handler(cycle, *arguments)
            except (ModelError, InjectionError) as error:
                self._error(cycle, "model check", "-", "-", str(error))
        # Keep the latest reports pending, so that a log read under traffic still finds the log of its cycle
        self.model.ecc.flush(cycle - LOG_READ_LAG)
        for old in [key for key in self.issued_counts if key < cycle]:
            del self.issued_counts[old]

    def _issued(self, cycle):
        if self.issued_at is not None:
            return self.issued_at(cycle)
        counts = self.issued_counts.get(cycle)
        if counts is None:
            self._error(cycle, "issued counts missing", "an AR or last memory R beat in this cycle", "issued() called for this cycle", "no counts")
            return [0] * 32
        return counts

    # Reset and sideband

    def reset(self, cycle):
        """Reset everything, as a reset of the block does.

        cycle: the number that later hooks give to the first cycle after
        the reset is released (0 when the numbering restarts). All
        outstanding transactions are abandoned, registers return to their
        reset values and every slice is back to all ways invalid and all
        history counters at 1. Errors recorded so far are kept. A request
        accepted less than max(NUM_SETS, HIST_ENTRIES / 32) cycles after
        the release is an error, because the slices are still initializing.
        """
        self.queue = []
        self._reset_state()
        self.release_cycle = cycle
        self.model.power.start_reset(self.last_ack, start=cycle + 1)
        self.stats["resets"] += 1

    @property
    def power(self):
        """The way power model of the current reset (see model_power.WayPowerModel)."""
        return self.model.power

    def pins(self, cycle, way_power_req=None, way_power_ack=None, irq=None, unknown=0):
        """Give the way power pins and irq of ``cycle``.

        way_power_ack is the value the testbench drove in ``cycle``, which the
        model takes as stimulus (the synchronized power-good of cycle
        ``c`` is the value driven in cycle ``c - 2``). way_power_req and irq
        are the values the design showed in ``cycle``, and the scoreboard
        compares them once it has reached that cycle: the request in every
        cycle from cycle 1 after reset, irq in cycles whose IRQ_ENABLE has no
        bit but bit 5. Call it once per cycle, from cycle -1 (the last cycle
        of reset) on, before the model needs the acks of that cycle, that is
        within one cycle. A test without these pins leaves the acks high,
        as they are through a reset with every way on. unknown has the
        unknown bits of way_power_req in bits 15:0 and an unknown irq in
        bit 16, which are errors from cycle 1 on.
        """
        if way_power_ack is not None:
            self.last_ack = way_power_ack
        self.model.power.record_pins(cycle, way_power_req, way_power_ack, irq, unknown)

    def issued(self, cycle, counts):
        """Give the issued counts registered in ``cycle``.

        counts: 32 ints, core_issued_count[i] as sampled at the rising edge
        that starts ``cycle`` (the value the top's register holds during the
        cycle). Only the counts of cycles with an AR handshake or a last
        memory R beat are used.
        """
        if self.cycle is not None and cycle < self.cycle:
            raise ScoreboardError(f"issued() for cycle {cycle} after cycle {self.cycle}")
        self.issued_counts[cycle] = list(counts)

    # APB

    def _catch_up(self, cycle):
        # An APB hook may lag the port hooks by one cycle, because its effect lies two cycles ahead
        if self.cycle is not None and cycle < self.cycle - 1:
            raise ScoreboardError(f"APB hook for cycle {cycle} after cycle {self.cycle}")
        if self.cycle is None or cycle > self.cycle:
            self._flush()
            self.cycle = cycle

    def reg_write(self, cycle, addr, data, strb=0xF, pslverr=None):
        """Record an APB write and return the expected PSLVERR.

        cycle: the access-phase cycle in which PSEL, PENABLE and PREADY are
        high. The write takes effect in the slices two cycles later.
        Returns True (refused, PSLVERR expected) or False (accepted).
        Refused writes change nothing. Writes to the interrupt status and
        the error log clear their bits and counts after the reports made
        before the write's setup phase (before the cycle before it for a
        count), and before the later ones.

        A MAINT_CMD write starts an operation, so call this hook from the
        cycle after the access phase, before any op of that operation can
        commit. Its result is None while BUSY may or may not have fallen,
        and then ``pslverr`` (the PSLVERR seen) decides whether the
        operation started. A WAY_ENABLE write is judged the same way, and an
        accepted one starts the transition and its drain.
        """
        self._catch_up(cycle)
        if self.maint.owns(addr):
            self.stats["reg_writes"] += 1
            return self.maint.reg_write(cycle, addr, data, strb, pslverr)
        power = self.model.power
        if power.owns(addr):
            self.stats["reg_writes"] += 1
            return self._power_write(cycle, addr, data, strb, pslverr)
        stable = power.stable_ways(cycle - 1) if REG_WAY_MASK_BASE <= addr < REG_WAY_MASK_BASE + 64 else None
        refused, changes = self.registers.write(addr, data, strb, stable_ways=stable)
        if not refused:
            self.model.ecc.register_write(addr, data & byte_mask_bits(strb), cycle)
            if addr == REG_IRQ_STATUS:
                power.irq_status_write(cycle, data, strb)
                self.maint.irq_status_write(cycle, data, strb)
            elif addr == REG_IRQ_ENABLE:
                power.irq_enable_write(cycle, self.registers.values[REG_IRQ_ENABLE])
        if changes:
            self.model.schedule(cycle + 2, 1, self.model.set_config, changes)
        self.stats["reg_writes"] += 1
        return refused

    def _power_write(self, cycle, addr, data, strb, pslverr):
        power = self.model.power
        masks = [self.registers.values[REG_WAY_MASK_BASE + 4 * part] for part in range(self.build.parts)]
        count = len(power.transitions)
        maint_busy = self.maint.busy_exact(cycle - 1) if self.exact_done else self.maint.busy_at(cycle - 1)
        refused = power.write(cycle, addr, data, strb, maint_busy=maint_busy,
                              init_done=self._init_done(cycle - 1), masks=masks, pslverr=pslverr)
        if addr == REG_WAY_ENABLE and refused:
            self.stats["way_enable_refused"] += 1
        if len(power.transitions) > count:
            transition = power.transitions[-1]
            self.stats["way_transitions"] += 1
            if self.log:
                self.log(f"way power: {transition.describe()}")
            if transition.leaving:
                transition.drain = self.maint.start_drain(transition.leaving, transition.start)
        return refused

    def _other_irq(self, cycle):
        """IRQ_STATUS bits other than bit 5 in ``cycle`` and the mask of those predicted, or None.

        Only with ``exact_done``. Bit 2 follows the done rule. The error causes are predicted low while
        the model has seen no error, no unexpected response and no injection, and are unknown after.
        """
        if not self.exact_done:
            return None
        known = ALL_BITS & ~IRQ_WAY_DONE
        value = 0
        maint = self.maint.irq_bit(cycle)
        if maint is None:
            known &= ~IRQ_MAINT_BIT
        elif maint:
            value |= IRQ_MAINT_BIT
        ecc = self.model.ecc
        errors = any(count for name, count in self.stats.items()
                     if name.startswith(("ram_errors", "stray_", "stuck_tag", "mem_write_errors")))
        errors = errors or any(ecc.stats.values()) or ecc.irq_status or ecc.pending or self.expect_strays
        if errors:
            known &= ~IRQ_ERROR_BITS
        return value, known

    def _init_done(self, cycle):
        """INIT_STATUS bit 0 in ``cycle``: True, False, or None when the model cannot tell."""
        walk = max(self.build.sets, self.build.hist_entries // 32)
        if cycle - self.release_cycle < walk:
            return False
        self.model.power.advance(cycle)
        ways_on = self.model.power.all_on_cycle
        if ways_on is None or cycle <= ways_on:
            return False
        return True if self.init_seen else None

    def reg_read(self, cycle, addr):
        """Return the expected PRDATA of an APB read, or None.

        Same as ``reg_read_bits`` for a register whose every bit the model
        predicts, None otherwise.
        """
        value, mask = self.reg_read_bits(cycle, addr)
        return value if mask == ALL_BITS else None

    def reg_read_bits(self, cycle, addr):
        """Return the expected PRDATA of an APB read as (value, mask of the predicted bits).

        IRQ_STATUS is predicted in bit 5 alone, and INIT_STATUS in bit 1
        until the first request was accepted or bit 0 was seen. The way power
        registers return the values of the setup-phase cycle. Other registers
        are predicted whole or not at all, as ``reg_read_value`` says.
        """
        power = self.model.power
        if power.owns(addr) or addr == REG_IRQ_STATUS:
            self._catch_up(cycle)
            self.stats["reg_reads"] += 1
            return power.read(cycle, addr)
        if addr == REG_INIT_STATUS and not self.init_seen:
            self._catch_up(cycle)
            self.stats["reg_reads"] += 1
            return power.read(cycle, addr)
        value = self.reg_read_value(cycle, addr)
        return (0, 0) if value is None else (value, ALL_BITS)

    def reg_read_value(self, cycle, addr):
        """Return the expected PRDATA of an APB read, or None.

        cycle: the access-phase cycle. None means the value is not
        predictable at port level (interrupt status, error log, the reset
        walk before the first request was accepted, partition counters
        within 12 cycles of a commit). SLICE_STATUS is predicted from the
        slice state two cycles before the access phase. The testbench compares
        PRDATA only when the result is an int.
        """
        self._catch_up(cycle)
        self.stats["reg_reads"] += 1
        if self.maint.owns(addr):
            return self.maint.reg_read(cycle, addr)
        block = self.registers.block(addr)
        if block == "slice" or addr == REG_INIT_STATUS:
            return self._status_read(cycle, addr)
        if block == "counter" and counter_place(addr)[0] < self.build.parts:
            return self._counter_read(cycle, addr)
        return self.registers.read(addr)

    def _counter_read(self, cycle, addr):
        # Predict counters only after a quiet spell, because the cycle in which a slice reports an event is not specified
        last = max((when for when in self.last_commit_cycle if when is not None), default=None)
        if last is not None and cycle - last <= COUNTER_QUIET_CYCLES:
            return None
        part, name, half = counter_place(addr)
        value = self.expected_counters()[name][part]
        if name == "occupancy":
            return value & 0xFFFFFFFF
        return (value >> 32) & 0xFFFF if half else value & 0xFFFFFFFF

    def _status_read(self, cycle, addr):
        # Status is registered in the cycle before the setup phase
        if not self.init_seen:
            return None
        if addr == REG_INIT_STATUS:
            return 1 | INIT_WAYS_ON | ((1 << self.build.slices) - 1) << 8
        slice_index = (addr - REG_SLICE_STATUS_BASE) // 4
        if slice_index >= self.build.slices:
            return 0
        self.model.advance(cycle - 2)
        slice_model = self.model.slices[slice_index]
        threshold, cs_on = slice_model.status_at(cycle - 2)
        in_flight = slice_model.in_flight.count(cycle - 2)
        return threshold | int(cs_on) << 16 | 1 << 17 | in_flight << STATUS_IN_FLIGHT_SHIFT

    def reg_read_error(self, cycle, addr):
        """Return the expected PSLVERR of an APB read.

        Unmapped and unaligned offsets answer PSLVERR.
        """
        self._catch_up(cycle)
        if self.maint.owns(addr) or self.model.power.owns(addr):
            return False
        return self.registers.read_error(addr)

    def expected_slice_status(self, slice):
        """Return the live threshold and CS state that SLICE_STATUS of a slice shows, as of the events processed so far.

        There is no cycle-exact prediction for the readback path, so compare
        it only after several cycles without a fill commit in the slice.
        """
        slice_model = self.model.slices[slice]
        config = self.model.config
        controller = slice_model.cost.controllers[config.controller_of(config.select)]
        return {
            "threshold": config.live_threshold(controller.threshold),
            "cs_on": bool(config.cs_on(controller.cs_auto)),
        }

    def expected_counters(self):
        """Return the model's per-partition counts, as of the events processed so far.

        hits counts hits and self-fills, misses counts misses and merges,
        high_fills counts fills classified high cost (core and I/O),
        occupancy the valid lines allocated by each partition and stashes
        the stashes that allocated a miss entry. Replays are not counted.
        """
        return {
            "hits": list(self.model.part_hits),
            "misses": list(self.model.part_misses),
            "high_fills": list(self.model.part_high_fills),
            "occupancy": self.model.occupancy(),
            "stashes": list(self.model.part_stashes),
        }

    # Slave ports

    def ar_accepted(self, cycle, port, id, addr, len, size, burst, user, lock=0):
        """Record an AR handshake on slave port ``port`` (0..3).

        The scoreboard numbers it (per port read acceptance count, the
        ``seq`` of the commit record), takes the requester's snapshot from
        the issued counts of this cycle and the partition from the
        requester-to-partition map in effect in this cycle. Unsupported
        bursts are expected back as ARLEN+1 SLVERR beats with zero data and
        never commit.
        """
        self._enqueue(cycle, PRIORITY_ACCEPT, self._on_accept, 0, port, id, addr, len, size, burst, user)

    def aw_accepted(self, cycle, port, id, addr, len, size, burst, user, lock=0):
        """Record an AW handshake on slave port ``port``.

        Numbered like ``ar_accepted`` with the per port write count. The
        write reaches its slice once its last W beat (by AWLEN, WLAST is not
        used) has arrived.
        """
        self._enqueue(cycle, PRIORITY_ACCEPT, self._on_accept, 1, port, id, addr, len, size, burst, user)

    def w_beat(self, cycle, port, data, strb, last=None):
        """Record a W handshake on slave port ``port``.

        data: 256-bit int, strb: 32-bit int. Beats belong to the accepted
        AWs of the port in order (a beat may come before its AW). Strobes
        outside the beat's active lanes are ignored.
        """
        self._enqueue(cycle, PRIORITY_WDATA, self._on_w_beat, port, data, strb)

    def r_beat(self, cycle, port, id, data, resp, last):
        """Check an R handshake on slave port ``port``.

        The beat must belong to the oldest outstanding read of that ID on the
        port, bursts must not interleave on the port, RLAST must mark beat
        ARLEN+1, and data (active byte lanes only; all 256 bits zero for an
        unsupported burst) and RRESP must match the model. Data is not
        compared on a supported read expected with SLVERR. The read must have
        been answered by its slice (or be an unsupported burst).
        """
        self._enqueue(cycle, PRIORITY_RESPONSE, self._on_r_beat, port, id, data, resp, last)

    def b_resp(self, cycle, port, id, resp):
        """Check a B handshake on slave port ``port``.

        The response must belong to the oldest outstanding write of that ID
        on the port, all its W beats must have arrived, it must have
        committed (supported bursts) and BRESP must match.
        """
        self._enqueue(cycle, PRIORITY_RESPONSE, self._on_b_resp, port, id, resp)

    # Slice commit records

    def commit(self, cycle, slice, kind, outcome, src, evict, line, tag_port, tag_write, tag_entry, seq, way, mshr, stash=0):
        """Process one commit record of slice ``slice``.

        Call it for every cycle in which g_slice[slice].u_slice.commit_valid
        is high. The fields are those of bw_pkg::commit_t as ints (enums as
        their codes). The model computes the outcome, source, way and
        eviction from its own state and compares; the design's values are
        never used as input, only the order and cycle of the record and the
        MSHR index that names a miss entry (ARID on the memory port).
        Requests are identified by (tag_port, tag_write, seq). Fills are
        identified by ``mshr``. ``way`` and ``src`` are compared for hits,
        misses, self-fills and fills, and only ``mshr`` for a merge.
        ``evict`` must be set exactly when a miss sends a dirty victim to
        the write-back buffer. ``tag_entry`` is not compared. ``stash`` must
        equal the model's own stash decision for every write record, the
        model's flag of the entry for a fill, and 0 for reads and maintenance.
        """
        record = CommitRecord(kind, outcome, src, evict, line, tag_port, tag_write, tag_entry, seq, way, mshr, stash)
        self._enqueue(cycle, PRIORITY_COMMIT, self._on_commit, slice, record)

    def commit_raw(self, cycle, slice, value):
        """Same as ``commit`` with the packed commit_t as one int."""
        self._enqueue(cycle, PRIORITY_COMMIT, self._on_commit, slice, decode_commit(value))

    # Memory ports

    def mem_ar(self, cycle, slice, id, addr, len, size, burst, **attributes):
        """Check an AR handshake on memory port ``slice``.

        It must fetch the line of the live memory-sourced MSHR ``id`` (ARID
        is the MSHR index from the allocating commit), once, as two 32-byte
        INCR beats. Optional keyword attributes lock, cache, prot, qos and
        region are checked against their driven values when given.
        """
        self._enqueue(cycle, PRIORITY_MEM, self._on_mem_ar, slice, id, addr, len, size, burst, attributes)

    def mem_r(self, cycle, slice, id, data, resp, last):
        """Record an R handshake on memory port ``slice``.

        This is stimulus. The data fills MSHR ``id``; an error response
        poisons the four words of its beat. The cycle of the second beat sets
        the fill's current issued count and its place in the fill order.
        A beat for an entry that does not wait for data (free, not fetched
        from memory, AR in this cycle or later, both beats already taken) is
        dropped and expected in the unexpected response log. RLAST is not
        used.
        """
        self._enqueue(cycle, PRIORITY_MEM, self._on_mem_r, slice, id, data, resp, last)

    def mem_aw(self, cycle, slice, id, addr, len, size, burst, **attributes):
        """Check an AW handshake on memory port ``slice``.

        It must write back a line that the model evicted (oldest unissued
        write-back of that line), with no older write-back of the same line
        still waiting for its B. Attributes as for ``mem_ar``.
        """
        self._enqueue(cycle, PRIORITY_MEM, self._on_mem_aw, slice, id, addr, len, size, burst, attributes)

    def mem_w(self, cycle, slice, data, strb, last):
        """Check a W handshake on memory port ``slice``.

        Beats follow the port's AWs in order (a beat may come before its
        AW). Data on strobed bytes and WSTRB must match the evicted line
        (strobes low for poisoned words), WLAST on the second beat.
        """
        self._enqueue(cycle, PRIORITY_MEM, self._on_mem_w, slice, data, strb, last)

    def mem_b(self, cycle, slice, id, resp):
        """Record a B handshake on memory port ``slice``.

        It retires the write-back entry with AWID ``id``. The entry stays
        visible to misses that commit up to one cycle after this cycle. A B
        for an entry that does not wait for one (free, or its AW or second
        W beat in this cycle or later) is dropped and expected in the
        unexpected response log.
        """
        self._enqueue(cycle, PRIORITY_MEM_B, self._on_mem_b, slice, id, resp)

    # RAM errors

    def ram_error(self, cycle, slice, target, set, way, flip, word=0):
        """Record bits flipped in a RAM word by the testbench in ``cycle``.

        target: "tag" for the tag of ``way`` in ``set``, "data" for word
        ``word`` (0 to 7) of the way's line, "state" for the nine state
        bits of the way. ``flip`` is the mask of bits flipped, as the
        error-injection section of the specification numbers them (for
        the state, bit 8 valid down to bits 3:0 partition).
        """
        self._enqueue(cycle, PRIORITY_ACCEPT, self._on_ram_error, slice, target, set, way, word, flip)

    def stuck_tag_bit(self, cycle, slice, set, way, bit, value=None):
        """Record that the testbench holds code bit ``bit`` of a tag row at ``value`` from ``cycle`` on,
        writing it back after every write of the row, or lets it go again when ``value`` is None."""
        self._enqueue(cycle, PRIORITY_ACCEPT, self._on_stuck_tag_bit, slice, set, way, bit, value)

    def _on_stuck_tag_bit(self, cycle, slice, set, way, bit, value):
        self.stats["stuck_tag_bits"] += value is not None
        if value is None:
            self.model.ecc.release_tag_bit(slice, set, way)
        else:
            self.model.ecc.stick_tag_bit(slice, set, way, bit, value)

    def _on_ram_error(self, cycle, slice, target, set, way, word, flip):
        self.stats[f"ram_errors_{target}"] += 1
        if target != "state" and not self.model.power.eligible(cycle) >> way & 1:
            raise InjectionError(f"slice {slice} set {set} way {way}: the way is not on in cycle {cycle}, so a change "
                                 f"to its {target} RAM has no specified outcome")
        if target == "tag":
            self.model.ecc.inject_tag(slice, set, way, flip)
        elif target == "state":
            self.model.ecc.inject_state(slice, set, way, flip)
        else:
            self.model.ecc.inject_data(slice, set, way, word, flip)

    def expected_error_log(self, cycle=None):
        """Return the error counts, first capture, overflow and interrupt cause the model expects.

        The values hold for reads made after every op that reports an
        error has left the slices and the log has had its report delay.
        """
        if cycle is not None:
            self._catch_up(cycle)
        return self.model.ecc.expected_log(cycle)

    def expected_error_log_at(self, cycle):
        """Return the error log that an APB read with its access phase in ``cycle`` sees, under traffic.

        Reads must be asked in rising cycle order. Fields that the model
        cannot place in time are None (see the ECC model).
        """
        self._catch_up(cycle)
        return self.model.ecc.expected_log_at(cycle - 1)

    def maint_done(self, cycle, how="done"):
        """Record that the maintenance operation was seen done in ``cycle``.

        cycle: the first cycle in which ``irq`` was seen high for the
        maintenance cause, or the setup cycle of a MAINT_STATUS read that
        showed BUSY clear. Every op of the operation must have committed
        with outcome maintenance before ``cycle``, and every write-back
        entry busy after the last of those commits must have had its B on
        the memory port before ``cycle``.
        """
        self._enqueue(cycle, PRIORITY_MAINT_DONE, self._on_maint_done, how)

    def _on_maint_done(self, cycle, how):
        self.maint.done_seen(cycle, how)

    def expected_memory(self):
        """Memory contents the model knows, line -> (data, poisoned words), see MaintModel."""
        return self.maint.expected_memory()

    # End of test

    def finish(self, cycle=None):
        """Run the end-of-test checks and raise on any error.

        Every accepted request must have committed and been answered, every
        expected response must have been seen, every fetch filled and every
        write-back issued, written and acknowledged. Returns ``stats``.
        """
        if cycle is not None:
            self._catch_up(cycle)
        self._flush()
        cycle = self.cycle
        for requests in self.uncommitted.values():
            for request in requests:
                self._error(cycle, "request never committed", request.describe(), "one commit", "none")
        for requests in self.responses.values():
            for request in requests:
                channel = "B" if request.write else "R"
                self._error(cycle, f"{channel} response missing", request.describe(), "a response", f"{request.beats_seen} beats")
        for port in range(NUM_PORTS):
            if self.early_w[port]:
                self._error(cycle, "W beats without AW", f"port {port}", "no extra W beats", f"{len(self.early_w[port])} beats")
        for slice_model in self.model.slices:
            for mshr in slice_model.mshr_by_index.values():
                self._error(cycle, "miss never filled", f"slice {slice_model.index} line {mshr.line:#x}", f"fill of MSHR {mshr.index}", "none")
            for evictions in slice_model.write_backs.values():
                for entry in evictions:
                    if entry.b_cycle is None:
                        self._error(cycle, "write-back not completed", f"slice {slice_model.index} line {entry.line:#x} evicted in cycle {entry.evict_cycle}", "AW, two W beats and B", self._write_back_state(entry))
            if self.mem_early_w[slice_model.index]:
                self._error(cycle, "memory W beats without AW", f"slice {slice_model.index}", "none", f"{len(self.mem_early_w[slice_model.index])} beats")
        self.maint.finish(cycle)
        self._finish_power(cycle)
        if self.log:
            self.log(self.report())
        if self.errors:
            raise ScoreboardError(f"{len(self.errors)} scoreboard errors, first:\n{self.errors[0]}")
        return self.stats

    def _finish_power(self, cycle):
        power = self.model.power
        last = max((entry[0] for entry in power.pins), default=cycle)
        power.advance(max(cycle, last))
        transition = power.current
        if transition is not None and self.log:
            waiting = [way for way, state in enumerate(power.now.states) if state in (1, 2)]
            self.log(f"way power: transition still busy at the end, ways {waiting} waiting: {transition.describe()}")

    def drained_lines(self):
        """Lines that a drain wrote back since the last reset."""
        return sorted({line for drain in self.maint.drains for _, line, _, _, _ in drain.write_backs})

    def check_memory(self, read_line, lines=None):
        """Compare memory with the model's newest write-back of each line and return the lines compared.

        read_line(line) returns the 64 bytes that memory holds. Poisoned
        words, which memory keeps as they were, are skipped, and so is a
        line that is dirty in the cache now, whose data a read returns.
        Call it only while no write-back is in flight.
        """
        expected = self.maint.expected_memory()
        compared = []
        for line in expected if lines is None else lines:
            if line not in expected:
                continue
            slice_model = self.model.slices[self.model.home(line)]
            number = slice_model.find_way(line)
            if number is not None and slice_model.set_ways(line)[number].dirty:
                continue
            data, poison = expected[line]
            want = data.to_bytes(LINE_BYTES, "little")
            seen = bytes(read_line(line))
            for word in range(8):
                if poison >> word & 1:
                    continue
                if seen[8 * word:8 * word + 8] != want[8 * word:8 * word + 8]:
                    self._error(self.cycle, "memory lost a written-back line", f"line {line:#x} word {word}",
                                want[8 * word:8 * word + 8].hex(), seen[8 * word:8 * word + 8].hex())
                    break
            compared.append(line)
        return compared

    def report(self):
        """Return a short multi-line summary of counts and errors."""
        lines = ["scoreboard summary"]
        for name in sorted(self.stats):
            lines.append(f"  {name}: {self.stats[name]}")
        for name in sorted(self.model.stats):
            lines.append(f"  model {name}: {self.model.stats[name]}")
        lines.append(f"  errors: {len(self.errors)}")
        return "\n".join(lines)

    # Handlers for slave ports

    def _on_accept(self, cycle, write, port, id, addr, length, size, burst, user):
        # The ports open once the reset walk is done and every way has woken
        first = self.release_cycle + max(self.build.sets, self.build.hist_entries // 32) + 3
        power = self.model.power
        power.advance(cycle - 1)
        ways_on = power.all_on_cycle
        if ways_on is not None:
            first = max(first, ways_on + 2)
        if cycle < first or ways_on is None:
            channel = "AW" if write else "AR"
            wake = f"every way on in cycle {ways_on}" if ways_on is not None else "a way still waking"
            self._error(cycle, f"{channel} accepted during initialization", f"port {port} addr {addr:#x}, {wake}",
                        f"no acceptance before cycle {first}", "accepted")
        self.init_seen = True
        counter = self.write_seq if write else self.read_seq
        request = Request(port, write, counter[port], id, addr, length, size, burst, user, cycle)
        counter[port] += 1
        request.part = self.model.config.part_map[user & 0x3F]
        # Decide the stash from AWUSER and the enable that the slices see in this cycle, never from the design
        request.stash, request.stash_cost = stash_request(user, write, self.model.config.stash_enable)
        if request.stash:
            self.stats["stashes_accepted"] += 1
        request.slice = self.model.home(request.line)
        if not write and not request.io:
            request.snapshot = self._issued(cycle)[request.requester]
        self.responses[(port, write, id)].append(request)
        self.stats["writes_accepted" if write else "reads_accepted"] += 1

        if not request.shape.supported:
            if not write:
                request.answer(0, True, cycle)
        else:
            self.uncommitted[(port, write, request.seq & SEQ_MASK)].append(request)
            self.same_id_line[(port, write, id, request.line)].append(request)
            if not write:
                self.line_requests[request.line] += 1

        if write:
            self.write_data_wait[port].append(request)
            while self.early_w[port] and self.write_data_wait[port]:
                data, strb = self.early_w[port].popleft()
                self._take_w_beat(cycle, port, data, strb)

    def _on_w_beat(self, cycle, port, data, strb):
        if not self.write_data_wait[port]:
            self.early_w[port].append((data, strb))
            return
        self._take_w_beat(cycle, port, data, strb)

    def _take_w_beat(self, cycle, port, data, strb):
        request = self.write_data_wait[port][0]
        if request.shape.supported:
            low, high = request.shape.beats[request.w_beats]
            base = low & ~31
            lanes = ((1 << (high - low + 1)) - 1) << (low - base)
            enabled = strb & lanes
            bits = byte_mask_bits(enabled) << (8 * base)
            request.data = (request.data & ~bits) | ((data << (8 * base)) & bits)
            request.mask |= enabled << base
        request.w_beats += 1
        if request.w_beats == request.shape.count:
            self.write_data_wait[port].popleft()
            request.w_done_cycle = cycle
            if request.shape.supported:
                self.line_requests[request.line] += 1
            else:
                request.answer(None, True, cycle)

    def _on_r_beat(self, cycle, port, id, data, resp, last):
        self.stats["r_beats"] += 1
        request = self.r_burst[port]
        if request is not None and request.id != id:
            self._error(cycle, "R bursts interleaved", request.describe(), f"next beat of ID {request.id:#x}", f"beat of ID {id:#x}")
            request = None
        if request is None:
            outstanding = self.responses.get((port, 0, id))
            if not outstanding:
                self._error(cycle, "R with no outstanding read", f"port {port} id {id:#x}", "no R", f"data {data:#x} resp {resp}")
                return
            request = outstanding[0]
        if not request.answered or request.answer_cycle >= cycle:
            self._error(cycle, "R before the read was answered", request.describe(), "commit (and fill) in an earlier cycle", f"R beat resp {resp}")
            if not request.answered:
                request.answer(None, False, cycle)

        beat = request.beats_seen
        expected_last = beat == request.shape.count - 1
        expected_resp = RESP_SLVERR if request.expect_err else RESP_OKAY
        if resp != expected_resp:
            self._error(cycle, "RRESP mismatch", request.describe(), f"beat {beat} resp {expected_resp}", f"resp {resp}")
        if bool(last) != expected_last:
            self._error(cycle, "RLAST mismatch", request.describe(), f"beat {beat} of {request.shape.count}, last={expected_last}", f"last={bool(last)}")
        if not request.shape.supported:
            if data & BUS_MASK:
                self._error(cycle, "R data of an unsupported burst", request.describe(), "zero", f"{data:#x}")
        elif request.expect_data is not None and not request.expect_err and beat < request.shape.count:
            # Data of an erroneous read is not specified, so only RRESP is checked
            low, high = request.shape.beats[beat]
            base = low & ~31
            width = 8 * (high - low + 1)
            want = (request.expect_data >> (8 * low)) & ((1 << width) - 1)
            got = (data >> (8 * (low - base))) & ((1 << width) - 1)
            if want != got:
                note = ""
                if request.own_view is not None and got == (request.own_view >> (8 * low)) & ((1 << width) - 1):
                    note = " (matches the line without the writes merged after the read)"
                self._error(cycle, "R data mismatch", request.describe(), f"beat {beat} bytes {low}..{high} = {want:#x}", f"{got:#x}{note}")

        request.beats_seen += 1
        if request.beats_seen >= request.shape.count:
            self.r_burst[port] = None
            outstanding = self.responses[(port, 0, request.id)]
            if outstanding and outstanding[0] is request:
                outstanding.popleft()
            if request.shape.supported:
                self._note_response(cycle, request)
        else:
            self.r_burst[port] = request

    def _on_b_resp(self, cycle, port, id, resp):
        self.stats["b_responses"] += 1
        outstanding = self.responses.get((port, 1, id))
        if not outstanding:
            self._error(cycle, "B with no outstanding write", f"port {port} id {id:#x}", "no B", f"resp {resp}")
            return
        request = outstanding.popleft()
        if request.w_done_cycle is None:
            self._error(cycle, "B before the last W beat", request.describe(), f"{request.shape.count} W beats first", f"{request.w_beats} beats")
        if not request.answered or request.answer_cycle >= cycle:
            self._error(cycle, "B before the write committed", request.describe(), "commit in an earlier cycle", f"B resp {resp}")
        expected_resp = RESP_SLVERR if request.expect_err else RESP_OKAY
        if resp != expected_resp:
            self._error(cycle, "BRESP mismatch", request.describe(), f"resp {expected_resp}", f"resp {resp}")
        if request.shape.supported:
            self._note_response(cycle, request)

    def _note_response(self, cycle, request):
        # Keep a running maximum so that a later request can check it commits after every answered one
        responses = self.line_responses[request.line]
        best = max(request.commit_index or 0, responses[-1][1] if responses else 0)
        responses.append((cycle, best, request))

    # Commit records

    def _on_commit(self, cycle, slice, record):
        self.stats["commits"] += 1
        if not 0 <= slice < self.build.slices:
            self._error(cycle, "commit from a slice outside the build", f"slice {slice}", f"0..{self.build.slices - 1}", record.describe())
            return
        if self.last_commit_cycle[slice] == cycle:
            self._error(cycle, "two commits in one cycle", f"slice {slice}", "one", record.describe())
        self.last_commit_cycle[slice] = cycle
        self.commit_index[slice] += 1
        self.model.ecc.note_commit(slice)
        if self.log and self.stats["commits"] % 10000 == 0:
            self.log(f"scoreboard: {self.stats['commits']} commits checked at cycle {cycle}")

        if record.kind == OP_MAINT or record.outcome == OUT_MAINT:
            if record.stash:
                self._error(cycle, "stash flag on a maintenance record", f"slice {slice}", "stash 0", record.describe())
            self.maint.commit(cycle, slice, record)
            return
        if record.kind == OP_FILL:
            self._commit_fill(cycle, slice, record)
            return
        if record.kind not in (OP_READ, OP_WRITE):
            self._error(cycle, "unknown op kind", f"slice {slice}", "read, write, fill or maintenance", record.describe())
            return
        self._commit_request(cycle, slice, record)

    def _commit_request(self, cycle, slice, record):
        write = record.kind == OP_WRITE
        waiting = self.uncommitted.get((record.tag_port, int(write), record.seq))
        if not waiting or record.tag_write != int(write):
            self._error(cycle, "commit of an unknown request", f"slice {slice}", "an accepted, uncommitted request", record.describe())
            return
        request = waiting[0]
        stimulus = request.describe()

        # Check the record against the request
        if record.line != request.line or slice != request.slice:
            self._error(cycle, "commit of the wrong line or slice", stimulus, f"line {request.line:#x} in slice {request.slice}", f"line {record.line:#x} in slice {slice}")
        if write and (request.w_done_cycle is None or request.w_done_cycle >= cycle):
            self._error(cycle, "write committed before its last W beat", stimulus, "all W beats first", f"{request.w_beats} beats")
        if record.stash != int(request.stash):
            self._error(cycle, "commit mismatch (stash)", stimulus, f"stash {int(request.stash)}", record.describe())
        slice_model = self.model.slices[request.slice]
        decision = slice_model.decide(request, cycle, line_order=self.strict_replays)

        # Replays change nothing but the line order
        recent = self.line_recent.get(request.line)
        self.line_recent[request.line] = (cycle, request)
        if record.outcome == OUT_REPLAY:
            self.stats["replays"] += 1
            if decision.outcome == OUT_REPLAY:
                self.stats[_replay_stat(decision.reason)] += 1
            if decision.outcome != OUT_REPLAY and self._replay_unexplained(cycle, request, recent):
                self._error(cycle, "replay without a cause", stimulus, self._describe_decision(decision), record.describe())
            slice_model.note_replay(request, cycle)
            return
        # A tag error handled by an op that replayed behind an earlier fix leaves nothing for this op
        while decision.outcome == OUT_REPLAY and self.model.ecc.handled_unseen(slice, request.line, decision.reason):
            decision = slice_model.decide(request, cycle, line_order=self.strict_replays)
        if decision.outcome == OUT_REPLAY:
            self._error(cycle, "missing replay", stimulus, f"replay ({decision.reason})", record.describe())
            if not decision.reason.startswith("line order"):
                return
            # Carry on with the design's commit so that one line-order miss is reported once
            decision = slice_model.decide(request, cycle, line_order=False)
            if decision.outcome == OUT_REPLAY:
                return

        # Compare the outcome
        problems = []
        if record.outcome != decision.outcome:
            problems.append("outcome")
        if decision.outcome in (OUT_MISS, OUT_SELF_FILL) and record.src != decision.src:
            problems.append("src")
        if decision.outcome in (OUT_HIT, OUT_MISS, OUT_SELF_FILL) and record.way != decision.way:
            problems.append("way")
        if decision.outcome == OUT_MISS and record.evict != decision.evict:
            problems.append("evict")
        if decision.outcome != OUT_MISS and record.evict:
            problems.append("evict")
        if decision.outcome == OUT_MERGE and record.mshr != decision.mshr.index:
            problems.append("mshr")
        if problems:
            self._error(cycle, "commit mismatch (" + ", ".join(problems) + ")", stimulus, self._describe_decision(decision), record.describe())

        # Check the order against port facts
        key = (request.port, request.write, request.id, request.line)
        same = self.same_id_line[key]
        if same and same[0] is not request:
            self._error(cycle, "same-ID requests to one line committed out of acceptance order", stimulus, f"older {same[0].describe()} first", "this one first")
        if request in same:
            same.remove(request)
        if not same:
            del self.same_id_line[key]
        for response_cycle, best, other in reversed(self.line_responses.get(request.line, ())):
            if response_cycle < request.accept_cycle:
                if best >= self.commit_index[slice]:
                    self._error(cycle, "request committed before one answered ahead of its acceptance", stimulus, f"after {other.describe()}", "before it")
                break

        # Apply the model's own decision
        name = OUTCOME_NAMES.get(decision.outcome, "other")
        if decision.src is not None:
            name += "_" + SRC_NAMES[decision.src]
        self.stats["commit_" + name] += 1
        slice_model.apply(decision, request, cycle, record.mshr)
        waiting.popleft()
        if not waiting:
            del self.uncommitted[(record.tag_port, int(write), record.seq)]
        self.line_requests[request.line] -= 1
        if not self.line_requests[request.line]:
            del self.line_requests[request.line]
        request.commit_cycle = cycle
        request.commit_index = self.commit_index[slice]

    def _replay_unexplained(self, cycle, request, recent):
        if self.model.ecc.replay_explained(request.slice, request, cycle):
            return False
        if self.strict_replays:
            return True
        # Tolerate a replay behind a waiting set op of the set
        slice_model = self.model.slices[request.slice]
        fence = slice_model.set_fences.get(request.line & (slice_model.build.sets - 1))
        if fence is not None and fence.first_cycle < cycle and (fence.done_cycle is None or fence.done_cycle >= cycle - 1):
            return False

        # Tolerate a replay behind another request of the line or a commit of the line in the last four cycles
        neighbour = recent is not None and recent[1] is not request and cycle - recent[0] <= LINE_ORDER_WINDOW
        return self.line_requests[request.line] < 2 and not neighbour

    def _describe_decision(self, decision):
        text = OUTCOME_NAMES.get(decision.outcome, str(decision.outcome))
        if decision.src is not None:
            text += f" src {SRC_NAMES[decision.src]}"
        if decision.way is not None:
            text += f" way {decision.way}"
        if decision.outcome == OUT_MISS:
            if decision.victim_line is None:
                victim = "invalid"
            else:
                victim = f"line {decision.victim_line:#x} " + ("dirty" if decision.evict else "clean")
            text += f" evict {decision.evict} (victim {victim})"
        if decision.mshr is not None:
            text += f" mshr {decision.mshr.index} ({len(decision.mshr.targets)} of {MAX_TARGETS} targets)"
        if decision.reason:
            text += f" ({decision.reason})"
        return text

    def _commit_fill(self, cycle, slice, record):
        slice_model = self.model.slices[slice]
        mshr = slice_model.mshr_by_index.get(record.mshr)
        if mshr is None:
            self._error(cycle, "fill of a miss entry that is not live", f"slice {slice}", "a live MSHR", record.describe())
            return
        stimulus = f"slice {slice} MSHR {mshr.index} line {mshr.line:#x} src {SRC_NAMES[mshr.src]} allocated in cycle {mshr.alloc_cycle}"
        problems = []
        if record.outcome != OUT_FILL:
            problems.append("outcome")
        if record.line != mshr.line:
            problems.append("line")
        if record.src != mshr.src:
            problems.append("src")
        if record.way != mshr.way:
            problems.append("way")
        if record.evict:
            problems.append("evict")
        if record.stash != int(mshr.stash):
            problems.append("stash")
        if problems:
            self._error(cycle, "fill record mismatch (" + ", ".join(problems) + ")", stimulus, f"fill line {mshr.line:#x} src {SRC_NAMES[mshr.src]} way {mshr.way} stash {int(mshr.stash)}", record.describe())

        # Check data arrival and the order of memory fills
        if mshr.src == SRC_MEM:
            if mshr.last_cycle is None or mshr.last_cycle >= cycle:
                self._error(cycle, "fill committed before its last memory beat", stimulus, "both R beats first", f"{len(mshr.beats)} beats")
            order = self.fill_order[slice]
            if order and order[0] is not mshr:
                self._error(cycle, "memory fills committed out of last-beat order", stimulus, f"MSHR {order[0].index} (last beat in cycle {order[0].last_cycle}) first", f"MSHR {mshr.index}")
            if mshr in order:
                order.remove(mshr)
        slice_model.fill(mshr, cycle)

    # Memory ports

    def _check_attributes(self, cycle, channel, stimulus, attributes):
        driven = {"lock": 0, "cache": 0b0011, "prot": 0, "qos": 0, "region": 0}
        for name, value in attributes.items():
            if name in driven and value != driven[name]:
                self._error(cycle, f"memory {channel} attribute {name}", stimulus, driven[name], value)

    def _on_mem_ar(self, cycle, slice, id, addr, length, size, burst, attributes):
        self.stats["mem_reads"] += 1
        stimulus = f"slice {slice} AR id {id} addr {addr:#x}"
        mshr = self.model.slices[slice].mshr_by_index.get(id) if slice < self.build.slices else None
        if mshr is None or mshr.src != SRC_MEM or mshr.fetched:
            self._error(cycle, "memory read with no miss waiting for it", stimulus, "ARID of a live memory miss not yet fetched", "none")
            return
        if addr != mshr.line * LINE_BYTES or length != 1 or size != 5 or burst != BURST_INCR:
            self._error(cycle, "memory read fields", stimulus, f"addr {mshr.line * LINE_BYTES:#x} len 1 size 5 INCR", f"addr {addr:#x} len {length} size {size} burst {burst}")
        self._check_attributes(cycle, "AR", stimulus, attributes)
        mshr.fetched = True
        mshr.ar_cycle = cycle

        # Take the depth from the requests in flight in this cycle, then count this read from the next
        in_flight = self.model.slices[slice].in_flight
        mshr.depth = in_flight.count(cycle)
        mshr.flight = in_flight.start(cycle)

    def _on_mem_r(self, cycle, slice, id, data, resp, last):
        # A miss entry waits for data from the cycle after its AR handshake until its second beat
        mshr = self.model.slices[slice].mshr_by_index.get(id) if slice < self.build.slices else None
        if mshr is None or not mshr.fetched or mshr.ar_cycle >= cycle or len(mshr.beats) >= 2:
            self._stray(cycle, slice, CHANNEL_R, id)
            return
        beat = len(mshr.beats)
        mshr.beats[beat] = (data & BUS_MASK, resp != RESP_OKAY)
        if beat == 1:
            mshr.last_cycle = cycle
            self.model.slices[slice].in_flight.end(mshr.flight, cycle)
            if mshr.kind == FK_TRAIN:
                mshr.now = self._issued(cycle)[mshr.requester]
                # The weight is the one in force in the cycle of the last beat
                mshr.weight = self.model.config.qdepth_weight
            self.fill_order[slice].append(mshr)

    def _on_mem_aw(self, cycle, slice, id, addr, length, size, burst, attributes):
        self.stats["mem_writes"] += 1
        stimulus = f"slice {slice} AW id {id} addr {addr:#x}"
        slice_model = self.model.slices[slice]
        line = addr // LINE_BYTES
        if addr % LINE_BYTES or length != 1 or size != 5 or burst != BURST_INCR or id >= WB_ENTRIES:
            self._error(cycle, "memory write fields", stimulus, "line address, len 1, size 5, INCR, id below 16", f"len {length} size {size} burst {burst}")
        self._check_attributes(cycle, "AW", stimulus, attributes)
        if id in self.mem_in_flight[slice]:
            self._error(cycle, "write-back ID reused before its B", stimulus, "a free entry", f"entry {id} still waits for B")
        entries = slice_model.write_backs.get(line, [])
        entry = next((candidate for candidate in entries if candidate.awid is None), None)
        if entry is None:
            self._error(cycle, "write-back of a line that was not evicted", stimulus, "an evicted dirty line", "none")
            return
        for older in entries:
            if older is entry:
                break
            if older.b_cycle is None or older.b_cycle >= cycle:
                self._error(cycle, "write-back issued before an older one of its line got B", stimulus, f"B of the entry evicted in cycle {older.evict_cycle} first", self._write_back_state(older))
        if entry.evict_cycle >= cycle:
            self._error(cycle, "write-back issued before its eviction committed", stimulus, f"after cycle {entry.evict_cycle}", "earlier")
        entry.awid = id
        entry.aw_cycle = cycle
        entry.flight = slice_model.in_flight.start(cycle)
        self.mem_in_flight[slice][id] = entry
        self.mem_write_queue[slice].append(MemoryWrite(entry))
        while self.mem_early_w[slice] and self.mem_write_queue[slice]:
            self._take_mem_w(cycle, slice, *self.mem_early_w[slice].popleft())

    def _on_mem_w(self, cycle, slice, data, strb, last):
        if not self.mem_write_queue[slice]:
            self.mem_early_w[slice].append((data, strb, last))
            return
        self._take_mem_w(cycle, slice, data, strb, last)

    def _take_mem_w(self, cycle, slice, data, strb, last):
        write = self.mem_write_queue[slice][0]
        entry = write.entry
        beat = write.beats
        stimulus = f"slice {slice} write-back of line {entry.line:#x} (entry {entry.awid}) beat {beat}"
        poison = (entry.poison >> (4 * beat)) & 0xF
        want_strb = 0
        for word in range(4):
            if not poison >> word & 1:
                want_strb |= 0xFF << (8 * word)
        if strb != want_strb:
            self._error(cycle, "memory WSTRB mismatch", stimulus, f"{want_strb:#010x}", f"{strb:#010x}")
        bits = byte_mask_bits(want_strb)
        want = (entry.data >> (256 * beat)) & bits
        if data & bits != want:
            self._error(cycle, "write-back data mismatch", stimulus, f"{want:#x}", f"{data & bits:#x}")
        if bool(last) != (beat == 1):
            self._error(cycle, "memory WLAST mismatch", stimulus, f"last={beat == 1}", f"last={bool(last)}")
        write.beats += 1
        if write.beats == 2:
            entry.written = True
            entry.written_cycle = cycle
            self.mem_write_queue[slice].popleft()

    def _on_mem_b(self, cycle, slice, id, resp):
        # A write-back entry waits for its B from the cycle after its AW and second W beat
        entry = self.mem_in_flight[slice].get(id) if slice < self.build.slices else None
        if entry is None or not entry.written or entry.written_cycle >= cycle:
            self._stray(cycle, slice, CHANNEL_B, id)
            return
        del self.mem_in_flight[slice][id]
        entry.b_cycle = cycle
        self.model.slices[slice].in_flight.end(entry.flight, cycle)
        self.model.slices[slice].live_write_backs -= 1
        if resp != RESP_OKAY:
            self.stats["mem_write_errors"] += 1
        self.model.ecc.write_back_done(slice, entry, resp != RESP_OKAY)

    def _stray(self, cycle, slice, channel, id):
        """Drop an unexpected R beat or B and expect it in the log."""
        response = StrayResponse(slice, channel, id, cycle)
        if not self.expect_strays:
            self._error(cycle, "memory response that no entry waits for", response.describe(),
                        "responses only to requests of the port", "dropped and logged")
        self.stats["stray_r" if channel == CHANNEL_R else "stray_b"] += 1
        if self.log and self.stats["stray_r"] + self.stats["stray_b"] <= 4:
            self.log(f"cycle {cycle}: unexpected memory response {response.describe()}, expected dropped and logged")
        self.model.ecc.stray(response)

    def _write_back_state(self, entry):
        return f"awid {entry.awid} aw cycle {entry.aw_cycle} written {entry.written} b cycle {entry.b_cycle}"
