"""LLC transaction-level reference model."""

from __future__ import annotations

import heapq
from collections import defaultdict
from dataclasses import dataclass, field, replace

from model_defs import (
    BAND_HI_RESET,
    BAND_LO_RESET,
    COST_MAX,
    COUNT_MASK,
    FK_IO,
    FK_KEEP,
    FK_LOOKUP,
    FK_TRAIN,
    HIST_RESET,
    LFSR_SEED_BASE,
    LINE_ALL,
    MAX_TARGETS,
    MODE_AUTO,
    MODE_FORCE_ON,
    NUM_REQUESTERS,
    OUT_HIT,
    OUT_MERGE,
    OUT_MISS,
    OUT_REPLAY,
    OUT_SELF_FILL,
    PERIOD_LOG2_RESET,
    SRC_FULL,
    SRC_MEM,
    SRC_SELF,
    SRC_WBUF,
    THRESH_HI_RESET,
    THRESH_LO_RESET,
    THRESH_RESET,
    THRESH_STEP,
    TOLERANCE_RESET,
    WB_ENTRIES,
    byte_mask_bits,
    hist_index,
    home_slice,
    lfsr_next,
    lfsr_start_way,
    make_build,
    words_covered,
    words_touched,
)
from model_ecc import EccModel
from model_power import WayPowerModel


class ModelError(AssertionError):
    """The design did something the model can tell is wrong."""


@dataclass
class Config:
    """Register values as the slices and the ingress see them."""

    mode: int = MODE_AUTO
    thresh_lo: int = THRESH_LO_RESET
    thresh_hi: int = THRESH_HI_RESET
    band_lo: int = BAND_LO_RESET
    band_hi: int = BAND_HI_RESET
    period_log2: int = PERIOD_LOG2_RESET
    tolerance: int = TOLERANCE_RESET
    io_high: int = 0
    stash_enable: int = 1
    thresh_init: int = THRESH_RESET
    scope: int = 0
    select: int = 0
    qdepth_weight: int = 0
    way_mask: list = field(default_factory=list)
    part_map: list = field(default_factory=lambda: [0] * NUM_REQUESTERS)

    def cs_on(self, auto_state):
        if self.mode == MODE_AUTO:
            return auto_state
        return self.mode == MODE_FORCE_ON

    def live_threshold(self, threshold):
        return min(max(threshold, self.thresh_lo), self.thresh_hi)

    def controller_of(self, part):
        return part if self.scope else 0


class Way:
    __slots__ = ("line", "valid", "dirty", "pending", "cost", "part", "owner", "born", "learned")

    def __init__(self):
        self.line = None
        self.valid = False
        self.dirty = False
        self.pending = False
        self.cost = 0
        self.part = 0
        self.owner = None
        self.born = 0
        self.learned = False


class Mshr:
    __slots__ = (
        "index",
        "line",
        "way",
        "src",
        "kind",
        "requester",
        "io",
        "snapshot",
        "part",
        "stash",
        "stash_cost",
        "targets",
        "merge_mask",
        "merge_data",
        "dirty",
        "base_data",
        "base_poison",
        "beats",
        "fetched",
        "ar_cycle",
        "last_cycle",
        "now",
        "alloc_cycle",
        "depth",
        "weight",
        "flight",
    )

    def __init__(self, index, line, way, src, kind, request, cycle):
        self.index = index
        self.line = line
        self.way = way
        self.src = src
        self.kind = kind
        self.requester = request.requester
        self.io = request.io
        self.snapshot = request.snapshot
        self.part = request.part
        self.stash = False
        self.stash_cost = 0
        self.targets = []
        self.merge_mask = 0
        self.merge_data = 0
        self.dirty = False
        self.base_data = 0
        self.base_poison = 0
        self.beats = {}
        self.fetched = False
        self.ar_cycle = None
        self.last_cycle = None
        self.now = None
        self.alloc_cycle = cycle
        self.depth = 0
        self.weight = 0
        self.flight = None

    def merge_write(self, mask, data):
        bits = byte_mask_bits(mask)
        self.merge_data = (self.merge_data & ~bits) | (data & bits)
        self.merge_mask |= mask
        # An empty-strobe write still makes the line dirty
        self.dirty = True

    def add_target(self, request):
        # Keep the merges seen so far only to explain an R data mismatch
        self.targets.append((request, self.merge_mask, self.merge_data))


class ReplayEntry:
    __slots__ = ("request", "first_cycle", "done_cycle")

    def __init__(self, request, cycle):
        self.request = request
        self.first_cycle = cycle
        self.done_cycle = None


class WriteBack:
    __slots__ = ("line", "data", "poison", "evict_cycle", "awid", "aw_cycle", "b_cycle", "written", "written_cycle",
                 "flight")

    def __init__(self, line, data, poison, cycle):
        self.line = line
        self.data = data
        self.poison = poison
        self.evict_cycle = cycle
        self.awid = None
        self.aw_cycle = None
        self.b_cycle = None
        self.written = False
        self.written_cycle = None
        self.flight = None


@dataclass
class PeriodResult:
    """High-cost count and average of a finished period, with the stored threshold and CS state it leaves.

    A period end that a THRESH_SCOPE restart drops keeps its entry, marked dropped.
    """

    high_count: int
    average: int
    threshold: int
    cs_auto: bool
    commit_cycle: int = None
    controller: int = 0
    dropped: bool = False


@dataclass
class FillNote:
    """A fill as the cost learning saw it, kept while a test asks for the trace."""

    slice: int
    cycle: int
    controller: int
    part: int
    scope: int
    counted: bool
    high: bool
    line: int
    issued: int = None
    depth: int = 0
    weight: int = 0
    last_cycle: int = None


@dataclass
class RestartNote:
    """A controller restarted by a THRESH_SCOPE write.

    dropped holds the offsets from the effect cycle of the period ends that the restart dropped, and
    count_before the period count that the restart cleared.
    """

    slice: int
    cycle: int
    controller: int
    dropped: list
    count_before: int = 0
    period: int = 0


@dataclass
class Decision:
    """What the model expects a committing request to do."""

    outcome: int
    src: int = None
    way: int = None
    evict: int = 0
    reason: str = ""
    mshr: Mshr = None
    victim_line: int = None
    decrement: int = 0
    wb_entry: WriteBack = None
    eligible: list = None


class LineLives:
    """Hits, misses and line lifetimes per requester.

    A requester is keyed by ``AxUSER[5:0]``. A lifetime is the number of
    allocations into the line's set from its fill up to and including the
    miss that evicts it. Lines whose cost came from the history table (CS on
    at the fill) are kept apart from lines filled at cost 1.
    """

    def __init__(self):
        self.hits = defaultdict(int)
        self.misses = defaultdict(int)
        self.lives = defaultdict(list)
        self.counted = defaultdict(int)
        self.issued = defaultdict(int)

    def hit_rate(self, user):
        total = self.hits[user] + self.misses[user]
        return self.hits[user] / total if total else None

    def mean_issued(self, user):
        return self.issued[user] / self.counted[user] if self.counted[user] else None

    def mean_life(self, users, learned=True):
        lives = [life for user in users for life in self.lives[(user, learned)]]
        return sum(lives) / len(lives) if lives else None


class InFlight:
    """Requests that the memory port of one slice has in flight, by the waiting windows of the slice.

    A read is in flight from the cycle after its AR handshake up to the cycle of its second taken R beat,
    a write from the cycle after its AW handshake up to the cycle of its taken B. Entries that ended a
    while ago are kept, so that the count of a recent cycle can still be asked for.
    """

    KEEP_CYCLES = 64

    def __init__(self):
        self.entries = []

    def start(self, cycle):
        self.entries = [entry for entry in self.entries if entry[1] is None or entry[1] >= cycle - self.KEEP_CYCLES]
        entry = [cycle, None]
        self.entries.append(entry)
        return entry

    @staticmethod
    def end(entry, cycle):
        if entry is not None and entry[1] is None:
            entry[1] = cycle

    def count(self, cycle):
        """Requests in flight in ``cycle``, those whose last response arrives in it included."""
        return sum(1 for start, end in self.entries if start < cycle and (end is None or end >= cycle))


class Controller:
    """Period counters, stored threshold, previous average and automatic CS state of one threshold controller."""

    def __init__(self, index):
        self.index = index
        self.threshold = THRESH_RESET
        self.period_count = 0
        self.high_count = 0
        self.issued_sum = 0
        self.old_avg = 0
        self.cs_auto = True
        self.period_ends = 0
        self.period_results = []
        self.status_log = [(-(1 << 62), THRESH_RESET, True)]

    def count(self, issued, high):
        self.period_count += 1
        self.high_count += int(high)
        self.issued_sum += issued

    def end_period(self, config, cycle=None):
        """Close the period with the settings of the commit cycle.

        Returns the PeriodResult, whose stored threshold and automatic CS
        state take effect two cycles later.
        """
        # Step from the live threshold in a signed, wider sum, then clamp
        live = config.live_threshold(self.threshold)
        step = live
        if self.high_count < config.band_lo:
            step = live + THRESH_STEP
        elif self.high_count > config.band_hi:
            step = live - THRESH_STEP
        threshold = min(max(step, config.thresh_lo), config.thresh_hi)

        # Compare period averages
        average = self.issued_sum >> config.period_log2
        # Decide the automatic state in every mode
        cs_auto = abs(average - self.old_avg) <= config.tolerance
        result = PeriodResult(self.high_count, average, threshold, cs_auto, cycle, self.index)
        self.period_results.append(result)
        self.old_avg = average
        self.period_ends += 1
        self.period_count = 0
        self.high_count = 0
        self.issued_sum = 0
        return result

    def restart(self, value, cycle):
        # Drop the ends that would take effect in the restart cycle or the one after
        for result in self.period_results[-2:]:
            if result.commit_cycle is not None and cycle - 2 <= result.commit_cycle <= cycle - 1:
                result.dropped = True
        self.threshold = value
        self.old_avg = 0
        self.cs_auto = True
        self.period_count = 0
        self.high_count = 0
        self.issued_sum = 0

    def log_status(self, cycle):
        self.status_log.append((cycle, self.threshold, self.cs_auto))
        if len(self.status_log) > 64:
            del self.status_log[:32]

    def status_at(self, cycle):
        threshold, cs_auto = None, None
        for when, stored, auto in self.status_log:
            if when > cycle:
                break
            threshold, cs_auto = stored, auto
        return threshold, cs_auto


def _controller_zero(name):
    return property(lambda self: getattr(self.controllers[0], name),
                    lambda self, value: setattr(self.controllers[0], name, value))


class CostLearning:
    """History table and threshold controllers of one slice.

    The attributes of one controller (threshold, counts, CS state, period
    results) read and write controller 0, the controller of slice scope.
    """

    threshold = _controller_zero("threshold")
    period_count = _controller_zero("period_count")
    high_count = _controller_zero("high_count")
    issued_sum = _controller_zero("issued_sum")
    old_avg = _controller_zero("old_avg")
    cs_auto = _controller_zero("cs_auto")
    period_ends = _controller_zero("period_ends")
    period_results = _controller_zero("period_results")

    def __init__(self, hist_bits, parts=1):
        self.hist_bits = hist_bits
        self.history = {}
        self.controllers = [Controller(index) for index in range(max(1, parts))]

    def counter(self, line):
        return self.history.get(hist_index(line, self.hist_bits), HIST_RESET)

    def train(self, line, high):
        index = hist_index(line, self.hist_bits)
        value = self.history.get(index, HIST_RESET)
        value = min(value + 1, COST_MAX) if high else max(value - 1, 0)
        self.history[index] = value
        return value

    def end_period(self, config, cycle=None):
        """Close the period of controller 0; returns its stored threshold and automatic CS state."""
        result = self.controllers[0].end_period(config, cycle)
        return result.threshold, result.cs_auto


class SliceModel:
    def __init__(self, index, model):
        self.index = index
        self.model = model
        self.build = model.build
        self.config = model.config
        self.sets = {}
        self.data = {}
        self.mshr_by_index = {}
        self.mshr_by_line = {}
        self.write_backs = {}
        self.live_write_backs = 0
        self.lfsr = (LFSR_SEED_BASE + index) & 0xFFFF
        self.cost = CostLearning(self.build.hist_bits, self.build.parts)
        self.threshold_load_cycle = None
        self.occupancy = [0] * 16
        self.line_replays = {}
        self.set_fences = {}
        self.set_allocations = defaultdict(int)
        self.in_flight = InFlight()

    def set_of(self, line):
        return line & (self.build.sets - 1)

    def set_ways(self, line):
        set_index = line & (self.build.sets - 1)
        ways = self.sets.get(set_index)
        if ways is None:
            ways = [Way() for _ in range(self.build.ways)]
            self.sets[set_index] = ways
        return ways

    def find_way(self, line):
        for number, way in enumerate(self.set_ways(line)):
            if way.valid and way.line == line:
                return number
        return None

    def matching_write_back(self, line, cycle):
        """Newest write-back entry that a miss committing in ``cycle`` sees."""
        entries = self.write_backs.get(line)
        if not entries:
            return None
        # Drop entries whose window has closed
        entries[:] = [entry for entry in entries if entry.b_cycle is None or entry.b_cycle >= cycle - 1]
        if not entries:
            del self.write_backs[line]
            return None
        for entry in reversed(entries):
            if entry.evict_cycle < cycle:
                return entry
        return None

    # Line order

    def line_order_blocker(self, request, cycle):
        """Replayed op of the line that makes ``request`` replay in ``cycle``, or None.

        An op blocks from the cycle after its first replay until the cycle
        after its commit with another outcome. A replayed request is blocked
        only by ops whose first replay came before its own.
        """
        entries = self.line_replays.get(request.line)
        if entries:
            entries[:] = [entry for entry in entries if entry.done_cycle is None or entry.done_cycle >= cycle - 1]
            if not entries:
                del self.line_replays[request.line]
        # A waiting maintenance set op fences its whole set in the same way
        fence = self.set_fences.get(request.line & (self.build.sets - 1))
        if fence is not None and fence.done_cycle is not None and fence.done_cycle < cycle - 1:
            del self.set_fences[request.line & (self.build.sets - 1)]
            fence = None
        if not entries and fence is None:
            return None
        entries = list(entries or ())
        own = next((entry for entry in entries if entry.request is request), None)
        if fence is not None:
            entries.append(fence)
        for entry in entries:
            if entry is own or entry.first_cycle >= cycle:
                continue
            if own is not None and entry.first_cycle >= own.first_cycle:
                continue
            return entry
        return None

    def note_replay(self, request, cycle):
        entries = self.line_replays.setdefault(request.line, [])
        if not any(entry.request is request for entry in entries):
            entries.append(ReplayEntry(request, cycle))

    def note_done(self, request, cycle):
        for entry in self.line_replays.get(request.line, ()):
            if entry.request is request:
                entry.done_cycle = cycle

    # Decide a request

    def decide(self, request, cycle, line_order=True):
        line = request.line
        reason = self.model.ecc.check_tags(self, request, cycle)
        if reason:
            return Decision(OUT_REPLAY, reason=reason)

        if line_order:
            blocker = self.line_order_blocker(request, cycle)
            if blocker is not None:
                reason = f"line order behind the op first replayed in cycle {blocker.first_cycle}"
                if blocker.done_cycle is not None:
                    reason += f", committed in cycle {blocker.done_cycle}"
                return Decision(OUT_REPLAY, reason=reason)

        mshr = self.mshr_by_line.get(line)
        if mshr is not None:
            # The read that allocated the entry is one of its four targets
            if not request.write and len(mshr.targets) >= MAX_TARGETS:
                return Decision(OUT_REPLAY, reason="fifth read target", mshr=mshr)
            return Decision(OUT_MERGE, mshr=mshr)

        ways = self.set_ways(line)
        hit = self.find_way(line)
        if hit is not None:
            if request.write and not _whole_words(request.mask):
                return Decision(OUT_SELF_FILL, src=SRC_SELF, way=hit)
            return Decision(OUT_HIT, way=hit)

        # Find the eligible ways, among those on in the cycle before the commit
        mask = self.config.way_mask[request.part] if request.part < len(self.config.way_mask) else 0
        mask &= self.model.power.eligible(cycle - 1)
        eligible = [number for number in range(self.build.ways) if mask >> number & 1 and not ways[number].pending]
        if not eligible:
            return Decision(OUT_REPLAY, reason="no eligible way")
        candidates = [number for number in eligible if not ways[number].valid]
        decrement = 0
        if not candidates:
            decrement = min(ways[number].cost for number in eligible)
            candidates = [number for number in eligible if ways[number].cost == decrement]

        # Pick the first candidate at or after the LFSR start way
        start = lfsr_start_way(self.lfsr, self.build.ways)
        victim = None
        for step in range(self.build.ways):
            number = (start + step) % self.build.ways
            if number in candidates:
                victim = number
                break

        # Choose the fill source
        victim_way = ways[victim]
        evict = int(victim_way.valid and victim_way.dirty)
        entry = None
        if request.write and request.mask == LINE_ALL:
            src = SRC_FULL
        else:
            entry = self.matching_write_back(line, cycle)
            src = SRC_WBUF if entry is not None else SRC_MEM
        return Decision(
            OUT_MISS,
            src=src,
            way=victim,
            evict=evict,
            victim_line=victim_way.line if victim_way.valid else None,
            decrement=decrement,
            wb_entry=entry,
            eligible=eligible,
        )

    # Apply a decision

    def apply(self, decision, request, cycle, mshr_index):
        outcome = decision.outcome
        stats = self.model.stats
        if outcome == OUT_REPLAY:
            self.note_replay(request, cycle)
            return
        self.note_done(request, cycle)

        if outcome == OUT_MERGE:
            mshr = decision.mshr
            if request.write:
                mshr.merge_write(request.mask, request.data)
                request.answer(None, False, cycle)
            else:
                mshr.add_target(request)
            self.model.part_misses[request.part] += 1
            self.model.lines.misses[_user(request)] += 1
            stats["merges"] += 1
            return

        ways = self.set_ways(request.line)
        if outcome == OUT_HIT:
            way = ways[decision.way]
            line_data = self.data[request.line]
            if request.write:
                bits = byte_mask_bits(request.mask)
                line_data[0] = (line_data[0] & ~bits) | (request.data & bits)
                line_data[1] &= ~words_covered(request.mask)
                self.model.ecc.written(self.index, self.set_of(request.line), decision.way, words_covered(request.mask))
                way.dirty = True
                request.answer(None, False, cycle)
            else:
                bad = self.model.ecc.read_line(self, request.line, decision.way, cycle)
                request.answer(line_data[0], bool((line_data[1] | bad) & words_touched(request.mask)), cycle)
            way.cost = min(way.cost + 1, COST_MAX)
            self.model.part_hits[request.part] += 1
            self.model.lines.hits[_user(request)] += 1
            stats["hits"] += 1
            return

        if outcome == OUT_SELF_FILL:
            way = ways[decision.way]
            mshr = self._new_mshr(mshr_index, request, decision.way, SRC_SELF, FK_KEEP, cycle)
            line_data = self.data[request.line]
            mshr.base_data = line_data[0]
            mshr.base_poison = line_data[1] | self.model.ecc.read_line(self, request.line, decision.way, cycle)
            mshr.merge_write(request.mask, request.data)
            way.pending = True
            way.cost = min(way.cost + 1, COST_MAX)
            request.answer(None, False, cycle)
            self.model.part_hits[request.part] += 1
            self.model.lines.hits[_user(request)] += 1
            stats["self_fills"] += 1
            return

        # Age the eligible ways, evict and allocate
        if decision.decrement:
            for number in decision.eligible:
                ways[number].cost -= decision.decrement
        victim = ways[decision.way]
        set_index = self.set_of(request.line)
        self.set_allocations[set_index] += 1
        if victim.valid:
            bad = self.model.ecc.read_line(self, victim.line, decision.way, cycle) if victim.dirty else 0
            old = self.data.pop(victim.line)
            self.occupancy[victim.part] -= 1
            self.model.lines.lives[(victim.owner, victim.learned)].append(
                self.set_allocations[set_index] - victim.born)
            if victim.dirty:
                self._evict(victim.line, [old[0], old[1] | bad], cycle)
        self.model.ecc.written(self.index, self.set_of(request.line), decision.way, tag=True)
        victim.valid = False
        victim.dirty = False
        victim.pending = True
        victim.line = None
        self.lfsr = lfsr_next(self.lfsr)

        if decision.src == SRC_MEM:
            kind = FK_LOOKUP if request.write else (FK_IO if request.io else FK_TRAIN)
        else:
            kind = FK_LOOKUP
        mshr = self._new_mshr(mshr_index, request, decision.way, decision.src, kind, cycle)
        # Only the stash that allocates the entry sets its cost, never a later merge
        if request.write and request.stash:
            mshr.stash = True
            mshr.stash_cost = request.stash_cost
            self.model.part_stashes[request.part] += 1
            stats["stash_allocations"] += 1
        if decision.src == SRC_WBUF:
            mshr.base_data = decision.wb_entry.data
            mshr.base_poison = decision.wb_entry.poison
        if request.write:
            mshr.merge_write(request.mask, request.data)
            request.answer(None, False, cycle)
        else:
            mshr.add_target(request)
        self.model.part_misses[request.part] += 1
        self.model.lines.misses[_user(request)] += 1
        stats["misses"] += 1

    def _new_mshr(self, index, request, way, src, kind, cycle):
        if index in self.mshr_by_index:
            raise ModelError(f"slice {self.index}: MSHR {index} allocated while still live for line {self.mshr_by_index[index].line:#x}")
        if index >= self.build.mshrs:
            raise ModelError(f"slice {self.index}: MSHR index {index} is beyond the {self.build.mshrs} MSHRs of this build")
        mshr = Mshr(index, request.line, way, src, kind, request, cycle)
        self.mshr_by_index[index] = mshr
        self.mshr_by_line[request.line] = mshr
        return mshr

    def _evict(self, line, line_data, cycle):
        entry = WriteBack(line, line_data[0], line_data[1], cycle)
        self.write_backs.setdefault(line, []).append(entry)
        self.live_write_backs += 1
        if self.live_write_backs > WB_ENTRIES:
            raise ModelError(f"slice {self.index}: eviction of line {line:#x} makes {self.live_write_backs} write-backs live, more than {WB_ENTRIES}")
        self.model.evictions[self.index].append(entry)
        self.model.stats["evictions"] += 1

    # Fill

    def fill(self, mshr, cycle):
        """Commit the fill of ``mshr``. Returns (cost, high) for the record."""
        config = self.config

        # Assemble the line
        if mshr.src == SRC_MEM:
            base = mshr.beats.get(0, (0, 0))[0] | (mshr.beats.get(1, (0, 0))[0] << 256)
            poison = (0x0F if mshr.beats.get(0, (0, 0))[1] else 0) | (0xF0 if mshr.beats.get(1, (0, 0))[1] else 0)
        else:
            base = mshr.base_data
            poison = mshr.base_poison
        bits = byte_mask_bits(mshr.merge_mask)
        line_data = (base & ~bits) | (mshr.merge_data & bits)
        poison &= ~words_covered(mshr.merge_mask)

        # Learn the cost with the controller that the scope of the commit cycle gives
        cost_unit = self.cost
        controller = cost_unit.controllers[config.controller_of(mshr.part)]
        high = None
        issued = None
        if mshr.kind == FK_TRAIN:
            # Classify by the weighted delta, but add the raw delta to the issued sum
            issued = (mshr.now - mshr.snapshot) & COUNT_MASK
            weighted = max(issued - mshr.depth * mshr.weight, 0)
            high = weighted < config.live_threshold(controller.threshold)
            counter = cost_unit.train(mshr.line, high)
            controller.count(issued, high)
            self.model.lines.counted[mshr.requester] += 1
            self.model.lines.issued[mshr.requester] += issued
            if controller.period_count >= 1 << config.period_log2:
                result = controller.end_period(config, cycle)
                self.model.schedule(cycle + 2, 0, self._period_end, (controller, result))
        elif mshr.kind == FK_IO:
            high = bool(config.io_high)
            counter = cost_unit.train(mshr.line, high)
        else:
            counter = cost_unit.counter(mshr.line)
        cs_on = bool(config.cs_on(controller.cs_auto))
        cost = counter if cs_on else 1
        if self.model.fill_trace is not None:
            self.model.fill_trace.append(FillNote(self.index, cycle, controller.index, mshr.part, config.scope,
                                                  mshr.kind == FK_TRAIN, high, mshr.line, issued, mshr.depth,
                                                  mshr.weight, mshr.last_cycle))
        if mshr.stash:
            cost = mshr.stash_cost
        if high:
            self.model.part_high_fills[mshr.part] += 1

        # Write the state row
        way = self.set_ways(mshr.line)[mshr.way]
        stored_poison = poison
        if mshr.kind == FK_KEEP:
            # A self-fill writes only the touched words, so the others keep their stored codes
            touched = words_touched(mshr.merge_mask)
            stored_poison = (poison & touched) | (self.data[mshr.line][1] & ~touched)
            self.model.ecc.written(self.index, self.set_of(mshr.line), mshr.way, touched, tag=True)
            way.dirty = way.dirty or mshr.dirty
            way.pending = False
        else:
            way.line = mshr.line
            way.valid = True
            way.dirty = mshr.dirty
            way.pending = False
            way.cost = cost
            way.part = mshr.part
            way.owner = mshr.requester | mshr.io << 5
            way.born = self.set_allocations[self.set_of(mshr.line)]
            way.learned = cs_on
            self.occupancy[mshr.part] += 1
            self.model.ecc.written(self.index, self.set_of(mshr.line), mshr.way, tag=True)
        self.data[mshr.line] = [line_data, stored_poison]

        # Answer every read target with the line as the fill leaves it
        for target, merge_mask, merge_data in mshr.targets:
            bits = byte_mask_bits(merge_mask)
            own_view = (base & ~bits) | (merge_data & bits)
            if own_view != line_data:
                self.model.stats["targets_after_merges"] += 1
            target.answer(line_data, bool(poison & words_touched(target.mask)), cycle, own_view)
        del self.mshr_by_index[mshr.index]
        del self.mshr_by_line[mshr.line]
        self.model.stats["fills"] += 1
        return cost, high

    def _period_end(self, event):
        controller, result = event
        if result.dropped:
            return
        # A threshold write that took effect after the commit replaces the step
        loaded = self.threshold_load_cycle
        commit_cycle = result.commit_cycle
        if loaded is None or not commit_cycle < loaded <= commit_cycle + 2:
            controller.threshold = result.threshold
        controller.cs_auto = result.cs_auto
        controller.log_status(self.model.now)

    def threshold_load(self, value):
        for controller in self.cost.controllers:
            controller.threshold = value
            controller.log_status(self.model.now)
        self.threshold_load_cycle = self.model.now

    def restart(self, value):
        """Restart every controller in the effect cycle of a THRESH_SCOPE write."""
        cycle = self.model.now
        for controller in self.cost.controllers:
            count = controller.period_count
            controller.restart(value, cycle)
            controller.log_status(cycle)
            dropped = [cycle - result.commit_cycle for result in controller.period_results[-2:] if result.dropped
                       and result.commit_cycle is not None and result.commit_cycle >= cycle - 2]
            self.model.restart_notes.append(RestartNote(self.index, cycle, controller.index, dropped, count,
                                                        1 << self.config.period_log2))

    def status_at(self, cycle):
        """Live threshold and CS state that SLICE_STATUS shows in ``cycle`` (recent cycles only)."""
        config = self.model.config_at(cycle)
        controller = self.cost.controllers[config.controller_of(config.select)]
        threshold, cs_auto = controller.status_at(cycle)
        return config.live_threshold(threshold), bool(config.cs_on(cs_auto))


def _user(request):
    return request.requester | request.io << 5


def _whole_words(mask):
    return words_touched(mask) == words_covered(mask)


class LlcModel:
    """The whole cache: slices, effective configuration and timed events."""

    def __init__(self, build="default"):
        self.build = make_build(build)
        self.reset()

    def reset(self):
        self.config = Config(way_mask=[(1 << self.build.ways) - 1] * 16)
        self.config_log = [(-(1 << 62), replace(self.config))]
        self.now = -(1 << 62)
        self.events = []
        self.event_order = 0
        self.stats = {
            "hits": 0,
            "merges": 0,
            "misses": 0,
            "self_fills": 0,
            "fills": 0,
            "evictions": 0,
            "targets_after_merges": 0,
            "stash_allocations": 0,
        }
        self.part_hits = [0] * 16
        self.part_misses = [0] * 16
        self.part_high_fills = [0] * 16
        self.lines = LineLives()
        self.part_stashes = [0] * 16
        self.fill_trace = None
        self.restart_notes = []
        self.evictions = [[] for _ in range(self.build.slices)]
        self.slices = [SliceModel(index, self) for index in range(self.build.slices)]
        self.ecc = EccModel(self)
        self.power = WayPowerModel(self)

    def home(self, line):
        return home_slice(line, self.build.slices)

    def schedule(self, cycle, priority, action, argument):
        """Run ``action(argument)`` before anything else of ``cycle``.

        Priority 0 runs before priority 1 in the same cycle, so a period end
        sees the configuration of the cycle before it takes effect.
        """
        self.event_order += 1
        heapq.heappush(self.events, (cycle, priority, self.event_order, action, argument))

    def advance(self, cycle):
        events = self.events
        while events and events[0][0] <= cycle:
            when, _, _, action, argument = heapq.heappop(events)
            self.now = when
            action(argument)
        self.now = max(self.now, cycle)

    def config_at(self, cycle):
        """Configuration in effect in ``cycle`` (recent cycles only)."""
        result = self.config_log[0][1]
        for when, config in self.config_log:
            if when > cycle:
                break
            result = config
        return result

    def set_config(self, changes):
        for name, value in changes.items():
            if name == "way_mask":
                part, mask = value
                self.config.way_mask[part] = mask
            elif name == "part_map":
                for requester, part in value.items():
                    self.config.part_map[requester] = part
            elif name == "thresh_init":
                self.config.thresh_init = value
                for slice_model in self.slices:
                    slice_model.threshold_load(value)
            elif name == "scope":
                self.config.scope = value
                for slice_model in self.slices:
                    slice_model.restart(self.config.thresh_init)
            else:
                setattr(self.config, name, value)
        self.config_log.append((self.now, replace(self.config, way_mask=list(self.config.way_mask), part_map=list(self.config.part_map))))
        if len(self.config_log) > 64:
            del self.config_log[:32]

    def resident(self, user):
        """Valid lines that ``user`` filled, in every slice."""
        return sum(1 for slice_model in self.slices for ways in slice_model.sets.values() for way in ways
                   if way.valid and way.owner == user)

    def occupancy(self):
        totals = [0] * 16
        for slice_model in self.slices:
            for part, count in enumerate(slice_model.occupancy):
                totals[part] += count
        return totals
