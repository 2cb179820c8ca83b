"""Maintenance operations in the reference model."""

from __future__ import annotations

from llc_model import ReplayEntry
from model_defs import LINE_ADDR_BITS, OUT_MAINT, OUT_REPLAY, OUTCOME_NAMES

# Register offsets and fields
REG_MAINT_CMD = 0x0100
REG_MAINT_ADDR_LO = 0x0104
REG_MAINT_ADDR_HI = 0x0108
REG_MAINT_END_LO = 0x010C
REG_MAINT_END_HI = 0x0110
REG_MAINT_STATUS = 0x0114
MAINT_REGS = (REG_MAINT_CMD, REG_MAINT_ADDR_LO, REG_MAINT_ADDR_HI, REG_MAINT_END_LO, REG_MAINT_END_HI,
              REG_MAINT_STATUS)
CMD_FIELDS = 0xF33
STATUS_BUSY = 0x1
STATUS_DONE = 0x2

OP_CLEAN = 1
OP_INVALIDATE = 2
OP_CLEAN_INVALIDATE = 3
OP_NAMES = {OP_CLEAN: "clean", OP_INVALIDATE: "invalidate", OP_CLEAN_INVALIDATE: "clean-invalidate"}
SCOPE_RANGE = 0
SCOPE_PART = 1
SCOPE_ALL = 2
# The drain of a way power transition, which software cannot start
SCOPE_WAYS = 3
SCOPE_NAMES = {SCOPE_RANGE: "range", SCOPE_PART: "partition", SCOPE_ALL: "all", SCOPE_WAYS: "leaving ways"}

IRQ_MAINT_DONE = 1 << 2

SRC_LINE_OP = 0
SRC_SET_OP = 1


def command(op, scope=SCOPE_RANGE, part=0):
    return op | scope << 4 | part << 8


class MaintOp:
    """One op in flight: a line of a range or a set of a walk.

    ``line`` is what line order compares, so a set op carries None there.
    """

    __slots__ = ("key", "line", "first_cycle", "replays", "commits", "start_way", "fence", "tags")

    def __init__(self, key, line, cycle):
        self.key = key
        self.line = line
        self.first_cycle = cycle
        self.replays = 0
        self.commits = 0
        self.start_way = 0
        self.fence = None
        # The tag check reads the set through ``line``. A maintenance op has no acceptance cycle, so it
        # counts as issued before any tag fix of its set.
        self.tags = TagView(line if line is not None else key[1])


class TagView:
    __slots__ = ("line", "accept_cycle")

    def __init__(self, line):
        self.line = line
        self.accept_cycle = None


class MaintDecision:
    __slots__ = ("replay", "reason", "way", "evict", "clean", "invalidate", "write_back", "again", "ways", "lead")

    def __init__(self, replay=False, reason=""):
        self.replay = replay
        self.reason = reason
        self.way = 0
        self.evict = 0
        self.clean = []
        self.invalidate = []
        self.write_back = None
        self.again = False
        self.ways = None
        self.lead = 0

    def describe(self):
        if self.replay:
            return f"replay ({self.reason})"
        text = f"maintenance way {self.way} evict {self.evict}"
        if self.invalidate:
            text += f", invalidates ways {self.invalidate}"
        if self.clean:
            text += f", cleans ways {self.clean}"
        if self.again:
            text += ", ways left for another op"
        return text


class Operation:
    def __init__(self, build, home, op, scope, part, first, last, cycle, ways=0):
        self.op = op
        self.scope = scope
        self.part = part
        self.ways = ways
        self.first = first
        self.last = last
        self.start_cycle = cycle
        self.line_ops = scope == SCOPE_RANGE and last - first + 1 <= build.sets * build.ways
        self.build = build
        self.home = home
        self.open = {}
        self.closed = set()
        self.newest_key = [None] * build.slices
        self.last_commit = None
        self.done_cycle = None
        self.write_backs = []
        self.commits = 0
        self.replays = 0

    def describe(self):
        text = f"{OP_NAMES.get(self.op, self.op)} of {SCOPE_NAMES.get(self.scope, self.scope)}"
        if self.scope == SCOPE_PART:
            text += f" {self.part}"
        if self.scope == SCOPE_WAYS:
            text += f" {[way for way in range(self.ways.bit_length()) if self.ways >> way & 1]}"
        if self.scope == SCOPE_RANGE:
            text += f" lines {self.first:#x}..{self.last:#x}"
        text += " as line ops" if self.line_ops else " as a set walk"
        return text + f" started in cycle {self.start_cycle}"

    def expected_keys(self):
        if self.line_ops:
            return {(self.home(line), line) for line in range(self.first, self.last + 1)}
        return {(s, index) for s in range(self.build.slices) for index in range(self.build.sets)}

    def missing(self):
        """Ops that have not committed with outcome maintenance for the last time."""
        if self.open:
            return sorted(self.open)
        if len(self.closed) == (self.last - self.first + 1 if self.line_ops else self.build.slices * self.build.sets):
            return []
        return sorted(self.expected_keys() - self.closed)

    def in_scope(self, way, number=None):
        if not way.valid:
            return False
        if self.scope == SCOPE_ALL:
            return True
        if self.scope == SCOPE_PART:
            return way.part == self.part
        if self.scope == SCOPE_WAYS:
            return bool(self.ways >> number & 1)
        return self.first <= way.line <= self.last

    def to_act(self, way, number=None):
        return self.in_scope(way, number) and (self.op != OP_CLEAN or way.dirty)


class MaintModel:
    """Maintenance registers, ops and the done rule, driven by the scoreboard.

    Every op is decided from the model's own state at its commit. The commit
    record is compared, never used as input, except for the order of the ops.
    """

    def __init__(self, scoreboard):
        self.board = scoreboard
        self.build = scoreboard.build
        self.model = scoreboard.model
        self.values = {REG_MAINT_CMD: 0, REG_MAINT_ADDR_LO: 0, REG_MAINT_ADDR_HI: 0, REG_MAINT_END_LO: 0,
                       REG_MAINT_END_HI: 0}
        self.operation = None
        self.drain = None
        self.drains = []
        self.history = []
        self.done_bit = False
        self.done_clear_cycle = None
        self.unknown_start = None
        self.irq_clears = []

    # Registers

    def owns(self, addr):
        return addr in MAINT_REGS

    def busy_state(self, cycle):
        """True when BUSY is surely set in ``cycle``, False when surely clear, None when unknown."""
        operation = self.operation
        if self.unknown_start is not None:
            return None
        if operation is None or operation.done_cycle is not None:
            return False
        if cycle <= operation.start_cycle:
            return None
        if self._must_wait(operation, cycle) is not None:
            return True
        return None

    def busy_at(self, cycle):
        """MAINT_STATUS.BUSY in ``cycle`` from the done rule: True, False, or None in the cycle of done itself
        and after a start that was not followed."""
        operation = self.operation
        if self.unknown_start is not None:
            return None
        if operation is None or cycle <= operation.start_cycle:
            return False
        if operation.done_cycle is not None and cycle > operation.done_cycle:
            return False
        if self._must_wait(operation, cycle) is not None:
            return True
        done = self._done_cycle(operation)
        if cycle == done:
            return None
        return cycle < done

    def _done_cycle(self, operation):
        """The cycle of done of an operation whose ops have all committed and whose write-backs have had their B."""
        last = operation.last_commit if operation.last_commit is not None else operation.start_cycle
        done = last + 1
        for entries in self.model.evictions:
            for entry in entries:
                if entry.evict_cycle <= last and entry.b_cycle is not None and entry.b_cycle > last:
                    done = max(done, entry.b_cycle + 1)
        return done

    def exact_done(self, operation):
        """The cycle of done by the rule of the specification, or None while an op or a B is still to come.

        Done is the second cycle after the last commit or, when later, the cycle after the last B of the
        write-back entries that held a line in the cycle after that commit. The events of every cycle
        before the one asked about must have been processed.
        """
        done = getattr(operation, "rule_done", None)
        if done is not None:
            return done
        if operation.missing():
            return None
        last = operation.last_commit if operation.last_commit is not None else operation.start_cycle
        done = last + 2
        for entries in self.model.evictions:
            for entry in entries:
                if entry.evict_cycle <= last and (entry.b_cycle is None or entry.b_cycle > last):
                    if entry.b_cycle is None:
                        return None
                    done = max(done, entry.b_cycle + 1)
        operation.rule_done = done
        return done

    def busy_exact(self, cycle):
        """MAINT_STATUS.BUSY in ``cycle`` from the done rule alone, or None after a start that was not followed."""
        operation = self.operation
        if self.unknown_start is not None:
            return None
        if operation is None or cycle <= operation.start_cycle:
            return False
        done = self.exact_done(operation)
        return done is None or cycle <= done

    def irq_bit(self, cycle):
        """IRQ_STATUS bit 2 in ``cycle``: set from the cycle after the cycle of done, cleared from the cycle after a
        write of 1."""
        if self.unknown_start is not None:
            return None
        raised = None
        for operation in self.history:
            done = self.exact_done(operation)
            if done is not None and done + 1 <= cycle:
                raised = done + 1 if raised is None else max(raised, done + 1)
        if raised is None:
            return False
        return not any(raised < clear <= cycle for clear in self.irq_clears)

    def irq_status_write(self, cycle, data, strb):
        if strb & 0x1 and data & IRQ_MAINT_DONE:
            self.irq_clears.append(cycle + 1)

    def _must_wait(self, operation, cycle):
        """What keeps the operation from being done in ``cycle``, or None."""
        missing = operation.missing()
        if missing:
            return f"{len(missing)} ops not finished, first {self._key_text(operation, missing[0])}"
        if operation.last_commit is not None and operation.last_commit >= cycle:
            return f"last op committed in cycle {operation.last_commit}"
        last = operation.last_commit if operation.last_commit is not None else operation.start_cycle
        for slice_index, entries in enumerate(self.model.evictions):
            for entry in entries:
                if entry.evict_cycle <= last and (entry.b_cycle is None or entry.b_cycle >= cycle):
                    state = "no B yet" if entry.b_cycle is None else f"B in cycle {entry.b_cycle}"
                    return (f"write-back of line {entry.line:#x} in slice {slice_index} (evicted in cycle "
                            f"{entry.evict_cycle}, {state})")
        return None

    def _key_text(self, operation, key):
        slice_index, where = key
        return f"slice {slice_index} {'line' if operation.line_ops else 'set'} {where:#x}"

    def reg_write(self, cycle, addr, data, strb, seen=None):
        """Expected PSLVERR of a write (True, False or None when not predictable)."""
        if addr == REG_MAINT_STATUS:
            if data & strb & STATUS_DONE:
                self.done_bit = False
                self.done_clear_cycle = cycle
            return False
        value = self.values[addr]
        for lane in range(4):
            if strb >> lane & 1:
                value = (value & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
        if addr != REG_MAINT_CMD:
            if addr in (REG_MAINT_ADDR_LO, REG_MAINT_END_LO):
                value &= ~0x3F
            else:
                value &= 0xFFFF
            self.values[addr] = value & 0xFFFFFFFF
            return False

        # Refusal rules, fixed ones first
        value &= CMD_FIELDS
        op, scope, part = value & 0x3, value >> 4 & 0x3, value >> 8 & 0xF
        first, last = self._bounds()
        refused = op == 0 or scope == 3 or (scope == SCOPE_PART and part >= self.build.parts)
        refused = refused or (scope == SCOPE_RANGE and last < first)
        refused = refused or self.model.power.busy(cycle - 1)
        if not refused:
            walk = max(self.build.sets, self.build.hist_entries // 32)
            if cycle - self.board.release_cycle < walk:
                refused = True
            else:
                busy = self.busy_state(cycle)
                if busy:
                    refused = True
                elif busy is None or not self.board.init_seen:
                    refused = None
        decided = refused if refused is not None else seen
        if decided is None:
            # Without the PSLVERR seen the model cannot tell whether this started, so it stops predicting
            self.unknown_start = cycle
            self.board.stats["maint_start_unknown"] += 1
            return None
        if not decided:
            self.unknown_start = None
            self.values[REG_MAINT_CMD] = value
            self.done_bit = False
            self.done_clear_cycle = cycle
            if self.operation is not None and self.operation.done_cycle is None:
                self.board._error(cycle, "maintenance start while an operation runs", f"MAINT_CMD {value:#x}",
                                  "refused while BUSY", self.operation.describe())
            self.operation = Operation(self.build, self.model.home, op, scope, part, first, last, cycle)
            self.history.append(self.operation)
            self.board.stats["maint_started"] += 1
            if self.board.log:
                self.board.log(f"maintenance: {self.operation.describe()}")
        return refused

    def start_drain(self, ways, cycle):
        """Start the drain of a way power transition: a clean-invalidate set walk of ``ways``."""
        drain = Operation(self.build, self.model.home, OP_CLEAN_INVALIDATE, SCOPE_WAYS, 0, 0, 0, cycle, ways)
        self.drain = drain
        self.drains.append(drain)
        self.board.stats["drains_started"] += 1
        if self.board.log:
            self.board.log(f"drain: {drain.describe()}")
        return drain

    def running(self):
        """The operation that owns maintenance commits now: a drain that is not done, else the software one."""
        if self.drain is not None and self.drain.done_cycle is None:
            return self.drain
        return self.operation

    def _bounds(self):
        mask = (1 << LINE_ADDR_BITS) - 1
        first = (self.values[REG_MAINT_ADDR_LO] | self.values[REG_MAINT_ADDR_HI] << 32) >> 6
        last = (self.values[REG_MAINT_END_LO] | self.values[REG_MAINT_END_HI] << 32) >> 6
        return first & mask, last & mask

    def reg_read(self, cycle, addr):
        """Expected read data, or None when it depends on the cycle of done."""
        if addr == REG_MAINT_CMD and self.unknown_start is not None:
            return None
        if addr != REG_MAINT_STATUS:
            return self.values[addr]
        # A read returns the contents of the setup-phase cycle
        setup = cycle - 1
        busy = self.busy_state(setup)
        if busy is None:
            return None
        if self.done_clear_cycle is not None and setup <= self.done_clear_cycle + 2:
            return None
        if busy:
            return STATUS_BUSY
        return STATUS_DONE if self.done_bit else 0

    # Ops

    def commit(self, cycle, slice_index, record):
        board = self.board
        board.stats["commit_maint_" + OUTCOME_NAMES.get(record.outcome, "other")] += 1
        operation = self.running()
        where = f"slice {slice_index} maintenance op {record.describe()}"
        if record.outcome not in (OUT_MAINT, OUT_REPLAY) or record.kind != 3:
            board._error(cycle, "maintenance commit with the wrong kind or outcome", where,
                         "kind 3 with outcome maintenance or replay", record.describe())
            return
        if operation is None or operation.done_cycle is not None:
            note = "an op"
            if self.unknown_start is not None:
                note += f" (the start in cycle {self.unknown_start} was given no PSLVERR, so it is not followed)"
            board._error(cycle, "maintenance commit with no operation running", where, "no maintenance op", note)
            return
        if record.tag_port or record.tag_write or record.tag_entry or record.seq or record.mshr:
            board._error(cycle, "maintenance commit fields", where, "tag, seq and mshr 0", record.describe())

        # Identify the op
        want_src = SRC_LINE_OP if operation.line_ops else SRC_SET_OP
        if record.src != want_src:
            board._error(cycle, "maintenance op of the wrong kind", where,
                         f"src {want_src} for {operation.describe()}", f"src {record.src}")
            return
        if operation.line_ops:
            if not operation.first <= record.line <= operation.last:
                board._error(cycle, "line op outside the range", where, operation.describe(), f"line {record.line:#x}")
                return
            if self.model.home(record.line) != slice_index:
                board._error(cycle, "line op in the wrong slice", where,
                             f"home slice {self.model.home(record.line)}", f"slice {slice_index}")
                return
        elif record.line >> (self.build.set_bits + 4):
            board._error(cycle, "set op beyond the sets", where,
                         f"set below {self.build.sets}, start way above it, zero above that", f"line field {record.line:#x}")
            return
        where_key = record.line if operation.line_ops else record.line & (self.build.sets - 1)
        start_way = 0 if operation.line_ops else record.line >> self.build.set_bits
        key = (slice_index, where_key)
        if key in operation.closed:
            board._error(cycle, "maintenance op after the last op of its line or set", where,
                         "no further op", "another op")
            return
        op = operation.open.get(key)
        if op is None:
            newest = operation.newest_key[slice_index]
            if newest is not None and where_key <= newest:
                board._error(cycle, "maintenance ops out of ascending order", where,
                             f"a line or set above {newest:#x} in slice {slice_index}", f"{where_key:#x}")
            operation.newest_key[slice_index] = where_key
            op = MaintOp(key, record.line if operation.line_ops else None, cycle)
            operation.open[key] = op
        if start_way != op.start_way:
            board._error(cycle, "set op with the wrong start way", where, f"start way {op.start_way}",
                         f"start way {start_way}")

        # Decide and compare
        slice_model = self.model.slices[slice_index]
        decision = self.decide(operation, slice_model, op, where_key, cycle)
        if record.outcome == OUT_REPLAY:
            op.replays += 1
            operation.replays += 1
            board.stats["maint_replays"] += 1
            if (not decision.replay and board.strict_replays
                    and not self.model.ecc.replay_explained(slice_index, op.tags, cycle)):
                board._error(cycle, "maintenance replay without a cause", where, decision.describe(), "replay")
            if op.line is not None:
                slice_model.note_replay(op, cycle)
            elif op.fence is None:
                op.fence = ReplayEntry(op, cycle)
                slice_model.set_fences[where_key] = op.fence
            return
        # A tag error that an op let through behind an earlier fix may already be handled
        while decision.replay and self.model.ecc.handled_unseen(slice_index, op.tags.line, decision.reason):
            decision = self.decide(operation, slice_model, op, where_key, cycle)
        if decision.replay:
            board._error(cycle, "missing maintenance replay", where, decision.describe(), "maintenance")
            if not decision.reason.startswith("line order"):
                return
            decision = self.decide_line(operation, slice_model, op, cycle, line_order=False)
            if decision.replay:
                return
        if record.way != decision.way or record.evict != decision.evict:
            problems = [name for name, bad in (("way", record.way != decision.way),
                                               ("evict", record.evict != decision.evict)) if bad]
            board._error(cycle, "maintenance commit mismatch (" + ", ".join(problems) + ")",
                         where + f" of {operation.describe()}", decision.describe(), record.describe())

        # Apply the model's own decision
        self.apply(operation, slice_model, decision, cycle)
        if op.line is not None:
            slice_model.note_done(op, cycle)
        if op.fence is not None:
            op.fence.done_cycle = cycle
            op.fence = None
        op.commits += 1
        operation.commits += 1
        operation.last_commit = cycle
        if decision.again:
            board.stats["maint_again"] += 1
            op.start_way = decision.lead + 1
        else:
            del operation.open[key]
            operation.closed.add(key)

    def decide(self, operation, slice_model, op, where_key, cycle):
        """Handle the lowest tag error of the set as a read does, then decide the op itself."""
        reason = self.model.ecc.check_tags(slice_model, op.tags, cycle)
        if reason:
            return MaintDecision(True, reason)
        if operation.line_ops:
            return self.decide_line(operation, slice_model, op, cycle)
        return self.decide_set(operation, slice_model, where_key, op.start_way)

    def decide_line(self, operation, slice_model, op, cycle, line_order=True):
        if line_order:
            blocker = slice_model.line_order_blocker(op, cycle)
            if blocker is not None:
                return MaintDecision(True, f"line order behind the op first replayed in cycle {blocker.first_cycle}")
        if op.line in slice_model.mshr_by_line:
            mshr = slice_model.mshr_by_line[op.line]
            return MaintDecision(True, f"live miss entry {mshr.index}")
        decision = MaintDecision()
        number = slice_model.find_way(op.line)
        if number is None:
            return decision
        decision.ways = slice_model.set_ways(op.line)
        way = decision.ways[number]
        if not operation.to_act(way):
            return decision
        decision.way = number
        if operation.op == OP_CLEAN:
            decision.clean = [number]
            decision.write_back = number
        elif operation.op == OP_INVALIDATE:
            decision.invalidate = [number]
        else:
            decision.invalidate = [number]
            decision.write_back = number if way.dirty else None
        decision.evict = int(decision.write_back is not None)
        return decision

    def decide_set(self, operation, slice_model, set_index, start_way=0):
        ways = slice_model.set_ways(set_index)
        pending = [number for number, way in enumerate(ways) if way.pending]
        if pending:
            return MaintDecision(True, f"pending ways {pending}")
        decision = MaintDecision()
        decision.ways = ways
        acting = [number for number, way in enumerate(ways) if number >= start_way and operation.to_act(way, number)]
        if not acting:
            return decision
        lead = acting[0]
        group = [number for number in acting if ways[number].part == ways[lead].part]
        decision.way = lead
        decision.lead = lead
        if operation.op == OP_CLEAN:
            decision.clean = [lead]
            decision.write_back = lead
        elif operation.op == OP_INVALIDATE:
            decision.invalidate = group
        else:
            dirty = [number for number in group if ways[number].dirty]
            decision.write_back = dirty[0] if dirty else None
            decision.invalidate = [number for number in group if not ways[number].dirty or number == decision.write_back]
        if decision.write_back is not None:
            decision.way = decision.write_back
            decision.evict = 1
        changed = set(decision.clean) | set(decision.invalidate)
        decision.again = any(operation.to_act(way, number) for number, way in enumerate(ways)
                             if number > lead and number not in changed)
        return decision

    def apply(self, operation, slice_model, decision, cycle):
        stats = self.model.stats
        ways = decision.ways
        for number in sorted(set(decision.clean) | set(decision.invalidate)):
            way = ways[number]
            line = way.line
            line_data = slice_model.data[line]
            if number == decision.write_back:
                # The write-back reads the line from the data array, so its errors are counted and its
                # uncorrectable words go out poisoned
                bad = self.model.ecc.read_line(slice_model, line, number, cycle)
                line_data = [line_data[0], line_data[1] | bad]
                slice_model._evict(line, line_data, cycle)
                operation.write_backs.append((slice_model.index, line, line_data[0], line_data[1], cycle))
                stats["maint_write_backs"] = stats.get("maint_write_backs", 0) + 1
            if number in decision.invalidate:
                del slice_model.data[line]
                slice_model.occupancy[way.part] -= 1
                way.valid = False
                way.dirty = False
                way.line = None
                stats["maint_invalidations"] = stats.get("maint_invalidations", 0) + 1
            else:
                way.dirty = False
                stats["maint_cleans"] = stats.get("maint_cleans", 0) + 1

    # Done

    def done_seen(self, cycle, how):
        """Check the done rule for a done that the testbench saw in ``cycle`` or earlier."""
        board = self.board
        operation = self.operation
        if operation is None or operation.done_cycle is not None:
            board._error(cycle, "maintenance done with no operation running", how, "no done", "done")
            return
        reason = self._must_wait(operation, cycle)
        if reason is not None:
            board._error(cycle, "maintenance done too early", f"{how}, {operation.describe()}",
                         "every op committed and the B of every write-back entry busy after the last commit",
                         reason)
        operation.done_cycle = cycle
        self.done_bit = True
        board.stats["maint_done"] += 1
        if board.log:
            board.log(f"maintenance done in cycle {cycle} ({how}): {operation.commits} ops, {operation.replays} "
                      f"replays, {len(operation.write_backs)} write-backs, last op in cycle {operation.last_commit}")

    def finish(self, cycle):
        drain = self.drain
        if drain is not None and drain.done_cycle is None and drain.missing():
            self.board._error(cycle, "drain never done", drain.describe(), "every op of the drain",
                              f"{len(drain.missing())} ops not finished")
        operation = self.operation
        if operation is not None and operation.done_cycle is None:
            missing = operation.missing()
            self.board._error(cycle, "maintenance operation never done", operation.describe(), "done",
                              f"{len(missing)} ops not finished" if missing else "no done seen")

    def expected_memory(self):
        """Memory contents the model knows: line -> (data, poisoned words).

        Memory holds the last write-back of a line, except its poisoned words,
        and a valid clean line matches memory.
        """
        expected = {}
        for entries in self.model.evictions:
            for entry in entries:
                expected[entry.line] = (entry.data, entry.poison)
        for slice_model in self.model.slices:
            for ways in slice_model.sets.values():
                for way in ways:
                    if way.valid and not way.dirty:
                        expected[way.line] = tuple(slice_model.data[way.line])
        return expected
