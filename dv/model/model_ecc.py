"""SECDED codes, RAM error injection and the error log."""

from __future__ import annotations

import copy
from dataclasses import dataclass
from functools import lru_cache

from model_defs import LINE_ADDR_BITS, LINE_BYTES, WORDS
from model_stray import IRQ_STRAY, STRAY_FIELDS, STRAY_OVERFLOW, STRAY_VALID, StrayLog
from model_registers import (
    REG_ERR_CORR_COUNT,
    REG_ERR_STATUS,
    REG_ERR_UNCORR_COUNT,
    REG_IRQ_STATUS,
    REG_STRAY_COUNT,
    REG_STRAY_STATUS,
    REG_TAG_CORR_COUNT,
    REG_TAG_ERR_STATUS,
    REG_TAG_UNCORR_COUNT,
)

WORD_BITS = 64
POISON_FLIP = 0x03
COUNT_MAX = 0xFFFFFFFF
LOG_VALID = 1 << 0
LOG_OVERFLOW = 1 << 1

# Ops of a set that read the tags before a corrected tag was written may replay as well. They are among
# the ops that the slice commits next after the op that handled the error.
TAG_FIX_BEHIND = 3
TAG_BEHIND_FIX = "tag error met behind the last tag fix"
TAG_REASONS = ("corrected tag", "uncorrectable tag")

SOURCE_TAG = "tag"
SOURCE_DATA = "data"

# Report cycle after the commit, and the interrupt status bit of an uncorrectable error
REPORT_DELAY = {SOURCE_TAG: 1, SOURCE_DATA: 4}
IRQ_BIT = {SOURCE_TAG: 1 << 3, SOURCE_DATA: 1 << 1}

# Cycles from a report to the registers that a read's setup phase sees: captures, status bits and the
# interrupt status in the second, counts in the third
CAPTURE_DELAY = 2
COUNT_DELAY = 3

# The scoreboard logs a report only this many cycles after it, so that reads under traffic can look back
LOG_READ_LAG = 8
TAG_FIELDS = ("tag_corr_count", "tag_uncorr_count", "tag_first_loc", "tag_first_synd", "tag_err_status")

# Write-back error log
WB_VALID = 1 << 8
WB_OVERFLOW = 1 << 9
WB_POISON = 1 << 10
WB_RESP_ERR = 1 << 11
IRQ_WRITE_BACK = 1 << 0
WB_FLAGS = WB_VALID | WB_OVERFLOW | WB_POISON | WB_RESP_ERR
WB_FIELDS = ("wb_status", "wb_addr", "irq_write_back")
COUNT_REGS = (REG_ERR_CORR_COUNT, REG_ERR_UNCORR_COUNT, REG_TAG_CORR_COUNT, REG_TAG_UNCORR_COUNT)

# Cycles over which a test reads the log registers one after another before it asks the model
WB_READ_SPAN = 32

# Decoder results
CLEAN = 0
CORRECTED = 1
UNCORRECTABLE = 2


def check_width(data_width):
    """Hamming bits for the data width plus one overall parity bit."""
    hamming = 1
    while (1 << hamming) < data_width + hamming + 1:
        hamming += 1
    return hamming + 1


@lru_cache(maxsize=None)
def hsiao_columns(data_width, checks):
    """Odd-weight check vectors of weight 3 and up, lightest first and in rising value."""
    columns = []
    for weight in range(3, checks + 1, 2):
        for value in range(1 << checks):
            if len(columns) < data_width and bin(value).count("1") == weight:
                columns.append(value)
    if len(columns) < data_width:
        raise ValueError(f"{checks} check bits cannot cover {data_width} data bits")
    return tuple(columns)


class Secded:
    """Hsiao SECDED code of one data width. A code word holds the check bits above the data."""

    def __init__(self, data_width):
        self.data_width = data_width
        self.checks = check_width(data_width)
        self.width = data_width + self.checks
        self.columns = hsiao_columns(data_width, self.checks)
        self.data_mask = (1 << data_width) - 1
        self.bit_of = {column: bit for bit, column in enumerate(self.columns)}
        # Per-byte tables keep the encoder fast on 64-bit words
        self.byte_tables = []
        for base in range(0, data_width, 8):
            table = []
            for value in range(256):
                check = 0
                for bit in range(8):
                    if value >> bit & 1 and base + bit < data_width:
                        check ^= self.columns[base + bit]
                table.append(check)
            self.byte_tables.append(table)

    def encode(self, data):
        check = 0
        for index, table in enumerate(self.byte_tables):
            check ^= table[(data >> (8 * index)) & 0xFF]
        return check

    def code(self, data, check_flip=0):
        data &= self.data_mask
        return data | (self.encode(data) ^ check_flip) << self.data_width

    def decode(self, code):
        """Return (corrected data, syndrome, CLEAN, CORRECTED or UNCORRECTABLE)."""
        data = code & self.data_mask
        syndrome = (code >> self.data_width) ^ self.encode(data)
        if not syndrome:
            return data, 0, CLEAN
        if bin(syndrome).count("1") == 1:
            return data, syndrome, CORRECTED
        bit = self.bit_of.get(syndrome)
        if bit is not None:
            return data ^ (1 << bit), syndrome, CORRECTED
        return data, syndrome, UNCORRECTABLE


DATA_CODE = Secded(WORD_BITS)


@lru_cache(maxsize=None)
def tag_code(set_bits):
    return Secded(LINE_ADDR_BITS - set_bits)


class InjectionError(AssertionError):
    """An injection whose outcome the code does not define, such as three flips that alias."""


@dataclass
class EccEvent:
    cycle: int
    slice: int
    source: str
    uncorrectable: bool
    set: int
    way: int
    word: int
    syndrome: int
    dirty: bool = False

    @property
    def report_cycle(self):
        return self.cycle + REPORT_DELAY[self.source]

    def location(self):
        """ERR_FIRST_LOC or TAG_FIRST_LOC value of the event."""
        value = self.set | self.way << 16 | self.slice << 24
        if self.source == SOURCE_DATA:
            return value | self.word << 20
        return value | int(self.dirty) << 28

    def describe(self):
        kind = "uncorrectable" if self.uncorrectable else "corrected"
        place = f" word {self.word}" if self.source == SOURCE_DATA else (" dirty" if self.dirty else " clean")
        return (f"{kind} {self.source} error in slice {self.slice} set {self.set} way {self.way}{place}, "
                f"syndrome {self.syndrome:#04x}, commit cycle {self.cycle}")


class ErrorLog:
    """Counts, first-error capture and overflow of one kind of error."""

    def __init__(self, source):
        self.source = source
        self.corrected = 0
        self.uncorrectable = 0
        self.first = None
        self.valid = False
        self.overflow = False

    def report(self, events):
        """Take the events that the slices report in one cycle."""
        for event in events:
            if event.uncorrectable:
                self.uncorrectable = min(self.uncorrectable + 1, COUNT_MAX)
            else:
                self.corrected = min(self.corrected + 1, COUNT_MAX)
        captured = sorted((event for event in events if event.uncorrectable), key=lambda event: (event.slice, event.word))
        if not captured:
            return False
        if not self.valid:
            # The capture fields stay after a clear of the valid bit, until the next capture
            self.first = captured[0]
            self.valid = True
            captured = captured[1:]
        self.overflow |= bool(captured)
        return True

    def status(self):
        return (LOG_VALID if self.valid else 0) | (LOG_OVERFLOW if self.overflow else 0)


@dataclass
class WriteBackError:
    """A write-back that carried poisoned words, received an error response, or both.

    It is reported once, in the cycle after its B.
    """

    slice: int
    line: int
    poison: bool
    resp_error: bool
    b_cycle: int

    @property
    def report_cycle(self):
        return self.b_cycle + 1


class WriteBackLog:
    """Capture, overflow and interrupt bit 0 of write-back errors."""

    def __init__(self):
        self.pending = []
        self.valid = False
        self.overflow = False
        self.irq = False
        self.captured = None
        self.unsure = set()

    def add(self, error):
        self.pending.append(error)

    def settle(self, cycle=None):
        """Log the reports made up to ``cycle``, one cycle at a time, the lowest slice first."""
        due = sorted((error for error in self.pending if cycle is None or error.report_cycle <= cycle),
                     key=lambda error: (error.report_cycle, error.slice))
        self.pending = [error for error in self.pending if error not in due]
        for error in due:
            if self.valid:
                self.overflow = True
            else:
                # The capture fields stay after a clear of the valid bit, until the next capture
                self.captured = error
                self.valid = True
            self.irq = True

    def recent(self, cycle, span):
        """True when a report falls within ``span`` cycles of ``cycle`` on either side."""
        return any(abs(error.report_cycle - cycle) <= span for error in self.pending)

    def clear(self, which, cycle):
        """Clear ``valid``, ``overflow`` or ``irq`` as a write acting in ``cycle`` does.

        A report from cycle ``cycle - CAPTURE_DELAY`` on, the setup phase of the write, is logged
        after the clear, because its bits change in the cycle of the clear or later and a bit set
        and cleared in one cycle stays set. Without a cycle the field is left unpredicted until it
        is cleared again.
        """
        if cycle is None:
            self.settle()
            self.unsure.add(which)
        else:
            self.settle(cycle - CAPTURE_DELAY - 1)
            self.unsure.discard(which)
        setattr(self, which, False)

    def values(self):
        """WB status bits, byte address and interrupt bit 0; None where the model cannot tell."""
        values = {"wb_status": None, "wb_addr": None,
                  "irq_write_back": None if "irq" in self.unsure else int(self.irq)}
        if self.unsure & {"valid", "overflow"}:
            return values
        status = (WB_VALID if self.valid else 0) | (WB_OVERFLOW if self.overflow else 0)
        if self.captured is not None:
            status |= (WB_POISON if self.captured.poison else 0) | (WB_RESP_ERR if self.captured.resp_error else 0)
        values.update(wb_status=status, wb_addr=self.captured.line * LINE_BYTES if self.captured else 0)
        return values


class EccModel:
    """Injected RAM errors of every slice and the errors the design must report for them."""

    def __init__(self, model):
        self.model = model
        self.build = model.build
        self.tag_code = tag_code(self.build.set_bits)
        self.tag_flips = {}
        self.data_flips = {}
        self.fixed_tags = {}
        self.stuck_bits = {}
        self.last_correction = {}
        self.commits = [0] * self.build.slices
        self.deferred = set()
        self.tag_report_late = False
        self.pending = []
        self.logs = {SOURCE_TAG: ErrorLog(SOURCE_TAG), SOURCE_DATA: ErrorLog(SOURCE_DATA)}
        self.irq_status = 0
        self.write_back_log = WriteBackLog()
        self.stray_log = StrayLog()
        self.events = []
        self.stats = {"tag_corrected": 0, "tag_dropped": 0, "data_corrected": 0, "data_uncorrectable": 0,
                      "tag_window_replays": 0}

    # Injection

    def inject_tag(self, slice_index, set_index, way, flip):
        key = (slice_index, set_index, way)
        self.tag_flips[key] = self.tag_flips.get(key, 0) ^ flip
        if not self.tag_flips[key]:
            del self.tag_flips[key]

    def stick_tag_bit(self, slice_index, set_index, way, bit, value):
        """Hold one code bit of a tag row at a value from now on, through every write of the row."""
        self.stuck_bits[(slice_index, set_index, way)] = (bit, value)

    def release_tag_bit(self, slice_index, set_index, way_number):
        """Stop holding the bit. The row keeps the value it holds, so an error there stays until a fill."""
        key = (slice_index, set_index, way_number)
        way = self.model.slices[slice_index].set_ways(set_index)[way_number]
        flip = self._stuck_flip(key, way)
        del self.stuck_bits[key]
        if flip:
            self.inject_tag(slice_index, set_index, way_number, flip)

    def _stuck_flip(self, key, way):
        """Bits by which a held bit makes the stored tag of a valid way differ from its code."""
        if key not in self.stuck_bits or not way.valid:
            return 0
        bit, value = self.stuck_bits[key]
        return (self.stored_tag(way.line) >> bit & 1 ^ value) << bit

    def _tag_flip(self, key, way):
        return self.tag_flips.get(key, 0) ^ self._stuck_flip(key, way)

    def inject_data(self, slice_index, set_index, way, word, flip):
        words = self.data_flips.setdefault((slice_index, set_index, way), {})
        words[word] = words.get(word, 0) ^ flip
        if not words[word]:
            del words[word]
        if not words:
            del self.data_flips[(slice_index, set_index, way)]

    def inject_state(self, slice_index, set_index, way_number, flip):
        """Change the state fields of one way as the state-error table of the specification says.

        ``flip`` holds the nine bits of the way, valid in bit 8 down to the partition in bits 3:0.
        Changes whose outcome the table does not give raise InjectionError.
        """
        slice_model = self.model.slices[slice_index]
        way = slice_model.set_ways(set_index)[way_number]
        place = f"slice {slice_index} set {set_index} way {way_number}"
        valid, dirty, pending = flip >> 8 & 1, flip >> 7 & 1, flip >> 6 & 1
        if not way.valid and (valid or dirty):
            raise InjectionError(f"{place}: valid or dirty set on an invalid way, whose stored line the model "
                                 f"does not keep")
        if pending and way.pending:
            raise InjectionError(f"{place}: pending cleared during the way's own miss")
        part = way.part ^ (flip & 0xF)
        if part >= self.build.parts:
            raise InjectionError(f"{place}: partition {part} is not implemented in this build")
        way.cost ^= flip >> 4 & 0x3
        way.part = part
        way.pending = way.pending or bool(pending)
        if dirty:
            way.dirty = not way.dirty
        if valid:
            # The line is lost without a report, and its occupancy is not given back
            slice_model.data.pop(way.line, None)
            self.tag_flips.pop((slice_index, set_index, way_number), None)
            way.valid = False
            way.dirty = False
            way.line = None
        self.stats["state_changes"] = self.stats.get("state_changes", 0) + 1

    def stored_tag(self, line, flip=0):
        """Tag RAM row of a line as a fill writes it, with bits flipped."""
        return self.tag_code.code(line >> self.build.set_bits) ^ flip

    def stored_word(self, value, poisoned, flip=0):
        """Data RAM word as written, with the poison marking and bits flipped."""
        return DATA_CODE.code(value, POISON_FLIP if poisoned else 0) ^ flip

    # Reports

    def _report(self, event):
        self.pending.append(event)
        self.events.append(event)
        if len(self.events) > 4096:
            del self.events[:1024]

    def flush(self, cycle=None):
        """Log the reports due up to ``cycle`` (all of them when None)."""
        due = [event for event in self.pending if cycle is None or event.report_cycle <= cycle]
        if not due:
            return
        self.pending = [event for event in self.pending if event not in due]
        self.irq_status |= self._log(self.logs, due)

    @staticmethod
    def _log(logs, events):
        """Enter events into the logs, one report cycle at a time; returns the interrupt bits they set."""
        groups = {}
        for event in events:
            groups.setdefault((event.report_cycle, event.source), []).append(event)
        irq = 0
        for (_, source), group in sorted(groups.items()):
            if logs[source].report(group):
                irq |= IRQ_BIT[source]
        return irq

    # Tags

    def note_commit(self, slice_index):
        """Count a commit record of any kind, so that ops behind a tag fix are known by their place."""
        self.commits[slice_index] += 1

    def _behind_fix(self, slice_index, set_index, request):
        """True for another op among the slice's next commits after a tag correction in its set, accepted
        before that correction was found, so that it may have read the tags before the write."""
        fixed, handler, cycle = self.fixed_tags.get((slice_index, set_index), (None, None, None))
        if fixed is None or request is handler or not 0 < self.commits[slice_index] - fixed <= TAG_FIX_BEHIND:
            return False
        accepted = getattr(request, "accept_cycle", None)
        return accepted is None or accepted < cycle

    def check_tags(self, slice_model, request, cycle):
        """Handle the lowest way in error of the request's set; returns a replay reason or None."""
        set_index = slice_model.set_of(request.line)
        ways = slice_model.set_ways(request.line)
        place = (slice_model.index, set_index)
        behind = self._behind_fix(slice_model.index, set_index, request)
        if behind and self._tag_in_error(slice_model, set_index):
            # An op that may have read the tags before the last fix replays without handling the next error
            self.deferred.add(place)
            return TAG_BEHIND_FIX

        # The first op of the set that reads the tags after a correction was written checks that it held
        checked = None
        if not behind and self.last_correction.get(slice_model.index, (None,))[0] == set_index:
            checked = self.last_correction.pop(slice_model.index)[1]
        for number, way in enumerate(ways):
            key = (slice_model.index, set_index, number)
            flip = self._tag_flip(key, way)
            if not flip or not way.valid or way.pending:
                continue
            _, syndrome, status = self.tag_code.decode(self.stored_tag(way.line, flip))
            if status == CLEAN:
                self.tag_flips.pop(key, None)
                continue
            uncorrectable = status == UNCORRECTABLE or number == checked
            self._report(EccEvent(cycle, slice_model.index, SOURCE_TAG, uncorrectable, set_index, number, 0, syndrome,
                                  way.dirty))
            self.tag_flips.pop(key, None)
            if uncorrectable:
                # Ops behind see the dropped way through the forwarded row, so none replays for it
                self._drop(slice_model, way, key)
                return f"uncorrectable tag in way {number}, way dropped"
            self.fixed_tags[place] = (self.commits[slice_model.index], request, cycle)
            self.last_correction[slice_model.index] = (set_index, number)
            self.stats["tag_corrected"] += 1
            return f"corrected tag in way {number}"
        self.deferred.discard(place)
        return None

    def _tag_in_error(self, slice_model, set_index):
        ways = slice_model.sets.get(set_index, ())
        return any(self._tag_flip((slice_model.index, set_index, number), way) and way.valid and not way.pending
                   for number, way in enumerate(ways))

    def handled_unseen(self, slice_index, line, reason):
        """True when a tag that the model just handled may already have been handled by an op it let replay.

        The design then commits the op without a replay, and the model keeps the handling it applied.
        """
        place = (slice_index, line & (self.build.sets - 1))
        if place not in self.deferred or not reason.startswith(TAG_REASONS):
            return False
        self.stats["tag_handled_in_window"] = self.stats.get("tag_handled_in_window", 0) + 1
        self.tag_report_late = True
        return True

    def _drop(self, slice_model, way, key):
        """Invalidate the way; its data is lost, dirty or not."""
        self.data_flips.pop(key, None)
        slice_model.occupancy[way.part] -= 1
        slice_model.data.pop(way.line, None)
        way.valid = False
        way.dirty = False
        way.line = None
        self.stats["tag_dropped"] += 1

    def replay_explained(self, slice_index, request, cycle):
        """True for a replay of another op that may have read its set's tags before the last corrected tag
        was written.

        The op that handled the fix is woken only after the corrected tag is written, so it never counts.
        """
        if self._behind_fix(slice_index, request.line & (self.build.sets - 1), request):
            self.stats["tag_window_replays"] += 1
            return True
        return False

    # Data

    def read_line(self, slice_model, line, way, cycle):
        """Check the eight words of a resident line read from the data array; returns the uncorrectable words."""
        set_index = line & (self.build.sets - 1)
        flips = self.data_flips.get((slice_model.index, set_index, way), {})
        value, poison = slice_model.data[line]
        bad = 0
        for word in range(WORDS):
            flip = flips.get(word, 0)
            poisoned = bool(poison >> word & 1)
            if not flip and not poisoned:
                continue
            good = (value >> (WORD_BITS * word)) & DATA_CODE.data_mask
            decoded, syndrome, status = DATA_CODE.decode(self.stored_word(good, poisoned, flip))
            if status == CLEAN:
                continue
            uncorrectable = status == UNCORRECTABLE
            if not uncorrectable and decoded != good:
                raise InjectionError(f"slice {slice_model.index} set {set_index} way {way} word {word}: flips "
                                     f"{flip:#x} alias to a single-bit error")
            self._report(EccEvent(cycle, slice_model.index, SOURCE_DATA, uncorrectable, set_index, way, word,
                                  syndrome))
            self.stats["data_uncorrectable" if uncorrectable else "data_corrected"] += 1
            if uncorrectable:
                bad |= 1 << word
        return bad

    def written(self, slice_index, set_index, way, words=(1 << WORDS) - 1, tag=False):
        """Forget the flips of words (and the tag) of a way that were written again."""
        key = (slice_index, set_index, way)
        if tag:
            self.tag_flips.pop(key, None)
        flips = self.data_flips.get(key)
        if not flips:
            return
        for word in list(flips):
            if words >> word & 1:
                del flips[word]
        if not flips:
            del self.data_flips[key]

    # Registers

    def write_back_done(self, slice_index, entry, resp_error):
        """Enter a write-back whose B has arrived, if it carried poisoned words or got an error response."""
        if entry.poison or resp_error:
            self.write_back_log.add(WriteBackError(slice_index, entry.line, bool(entry.poison), resp_error,
                                                   entry.b_cycle))

    def register_write(self, addr, value, cycle=None):
        """Clear what an accepted write to the error log or interrupt status clears.

        ``cycle`` is the access phase, and the write acts in the next cycle. Captures, status bits
        and interrupt bits change in the second cycle after a report and counts in the third, and
        a change that meets the clear in one cycle stays. A report in the setup phase or later is
        therefore logged after a clear of a bit, and one in the cycle before the setup phase or
        later after a clear of a count.
        """
        act = None if cycle is None else cycle + 1
        self._stray_write(addr, value, act)
        clears = []
        if addr == REG_ERR_STATUS:
            clears += ["valid"] if value & WB_VALID else []
            clears += ["overflow"] if value & WB_OVERFLOW else []
        if addr == REG_IRQ_STATUS and value & IRQ_WRITE_BACK:
            clears.append("irq")
        for which in clears:
            self.write_back_log.clear(which, act)

        # Log the data and tag reports that come before the clear
        delay = COUNT_DELAY if addr in COUNT_REGS else CAPTURE_DELAY
        self.flush(None if act is None else act - delay - 1)
        if addr in (REG_ERR_STATUS, REG_TAG_ERR_STATUS):
            log = self.logs[SOURCE_DATA if addr == REG_ERR_STATUS else SOURCE_TAG]
            if value & LOG_VALID:
                log.valid = False
            if value & LOG_OVERFLOW:
                log.overflow = False
        elif addr == REG_ERR_CORR_COUNT:
            self.logs[SOURCE_DATA].corrected = 0
        elif addr == REG_ERR_UNCORR_COUNT:
            self.logs[SOURCE_DATA].uncorrectable = 0
        elif addr == REG_TAG_CORR_COUNT:
            self.logs[SOURCE_TAG].corrected = 0
        elif addr == REG_TAG_UNCORR_COUNT:
            self.logs[SOURCE_TAG].uncorrectable = 0
        elif addr == REG_IRQ_STATUS:
            self.irq_status &= ~value

    def stray(self, response):
        """Enter an unexpected memory response that a slice dropped."""
        self.stray_log.add(response)

    def _stray_write(self, addr, value, act):
        log = self.stray_log
        clears = []
        if addr == REG_STRAY_STATUS:
            clears += ["valid"] if value & STRAY_VALID else []
            clears += ["overflow"] if value & STRAY_OVERFLOW else []
        elif addr == REG_STRAY_COUNT:
            clears.append("count")
        elif addr == REG_IRQ_STATUS and value & IRQ_STRAY:
            clears.append("irq")
        for which in clears:
            log.clear(which, act)

    def expected_log(self, cycle=None):
        """Register values of the log once every report so far has arrived.

        The write-back fields are None when a write-back error was reported within WB_READ_SPAN cycles
        of ``cycle``, because the log registers are read one after another before the model is asked.
        """
        self.flush()
        self.tag_report_late = False
        values = self._values(self.logs, self.irq_status)
        log = self.write_back_log
        if cycle is not None and log.recent(cycle, WB_READ_SPAN):
            values.update(dict.fromkeys(WB_FIELDS))
        else:
            log.settle(None if cycle is None else cycle - CAPTURE_DELAY)
            values.update(log.values())
        if cycle is not None and self.stray_log.recent(cycle, WB_READ_SPAN):
            values.update(dict.fromkeys(STRAY_FIELDS))
        else:
            self.stray_log.settle(None if cycle is None else cycle - COUNT_DELAY)
            values.update(self.stray_log.values())
        return values

    def expected_log_at(self, setup):
        """Register values that a read with its setup phase in cycle ``setup`` returns, while ops still run.

        Reads must come in rising cycle order, with no write to the log in the cycles just before them and
        no scoreboard cycle more than ``LOG_READ_LAG - COUNT_DELAY`` cycles ahead of ``setup``. The tag fields
        and the interrupt status are None while the
        model cannot place a tag report in time: an op behind a tag fix left the next error of its set to
        a later op, or the design handled an error at an earlier commit than the model did.
        """
        self.flush(setup - COUNT_DELAY)
        values = self._values(self.logs, self.irq_status)
        logs = {source: copy.copy(log) for source, log in self.logs.items()}
        irq = self.irq_status | self._log(logs, [event for event in self.pending
                                                 if event.report_cycle <= setup - CAPTURE_DELAY])
        later = self._values(logs, irq)
        for name in ("err_first_loc", "err_first_synd", "err_status", "tag_first_loc", "tag_first_synd",
                     "tag_err_status", "irq_ecc"):
            values[name] = later[name]
        if self.deferred or self.tag_report_late:
            for name in TAG_FIELDS + ("irq_ecc",):
                values[name] = None
        values.update(dict.fromkeys(WB_FIELDS))
        values.update(self._stray_at(setup))
        return values

    def _stray_at(self, setup):
        """Stray log fields that a read with its setup phase in ``setup`` returns."""
        log = self.stray_log
        log.settle(setup - COUNT_DELAY - LOG_READ_LAG)
        counted = copy.deepcopy(log)
        counted.settle(setup - COUNT_DELAY)
        captured = copy.deepcopy(counted)
        captured.settle(setup - CAPTURE_DELAY)
        values = captured.values()
        values["stray_count"] = counted.values()["stray_count"]
        return values

    @staticmethod
    def _values(logs, irq):
        data, tag = logs[SOURCE_DATA], logs[SOURCE_TAG]
        return {
            "err_corr_count": data.corrected,
            "err_uncorr_count": data.uncorrectable,
            "err_first_loc": data.first.location() if data.first else None,
            "err_first_synd": data.first.syndrome if data.first else None,
            "err_status": data.status(),
            "tag_corr_count": tag.corrected,
            "tag_uncorr_count": tag.uncorrectable,
            "tag_first_loc": tag.first.location() if tag.first else None,
            "tag_first_synd": tag.first.syndrome if tag.first else None,
            "tag_err_status": tag.status(),
            "irq_ecc": irq,
        }
