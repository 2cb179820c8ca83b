"""Unexpected memory responses and their log."""

from __future__ import annotations

from dataclasses import dataclass

CHANNEL_R = 0
CHANNEL_B = 1
CHANNEL_NAMES = {CHANNEL_R: "R", CHANNEL_B: "B"}

STRAY_VALID = 1 << 0
STRAY_OVERFLOW = 1 << 1
IRQ_STRAY = 1 << 4
COUNT_MAX = 0xFFFFFFFF

# Cycles from a report to the registers that a read's setup phase sees, as for the other logs
CAPTURE_DELAY = 2
COUNT_DELAY = 3

STRAY_FIELDS = ("stray_count", "stray_first", "stray_status", "irq_stray")


@dataclass
class StrayResponse:
    """An R beat or a B that no entry of the slice waited for, reported in the cycle after its handshake."""

    slice: int
    channel: int
    id: int
    cycle: int

    @property
    def report_cycle(self):
        return self.cycle + 1

    def first_value(self):
        """STRAY_FIRST value of the response."""
        return self.id | self.channel << 8 | self.slice << 12

    def describe(self):
        return f"slice {self.slice} {CHANNEL_NAMES[self.channel]} id {self.id} in cycle {self.cycle}"


class StrayLog:
    """STRAY_COUNT, STRAY_FIRST, STRAY_STATUS and interrupt bit 4."""

    def __init__(self):
        self.pending = []
        self.count = 0
        self.first = None
        self.valid = False
        self.overflow = False
        self.irq = False
        self.unsure = set()
        self.seen = []

    def add(self, response):
        self.pending.append(response)
        self.seen.append(response)
        if len(self.seen) > 4096:
            del self.seen[:1024]

    def settle(self, cycle=None):
        """Log the reports made up to ``cycle``, one cycle at a time: the lowest slice first, R before B."""
        due = sorted((response for response in self.pending if cycle is None or response.report_cycle <= cycle),
                     key=lambda response: (response.report_cycle, response.slice, response.channel))
        self.pending = [response for response in self.pending if response not in due]
        for response in due:
            self.count = min(self.count + 1, COUNT_MAX)
            if self.valid:
                self.overflow = True
            else:
                # The capture stays after a clear of the valid bit, until the next capture
                self.first = response
                self.valid = True
            self.irq = True

    def recent(self, cycle, span):
        """True when a report falls within ``span`` cycles of ``cycle`` on either side."""
        return any(abs(response.report_cycle - cycle) <= span for response in self.pending)

    def clear(self, which, cycle):
        """Clear ``valid``, ``overflow``, ``irq`` or ``count`` as a write acting in ``cycle`` does.

        A change that meets the clear in one cycle stays, so a report from cycle ``cycle - CAPTURE_DELAY``
        on (``cycle - COUNT_DELAY`` for the count) is logged after the clear. Without a cycle the field is
        left unpredicted until it is cleared again.
        """
        if cycle is None:
            self.settle()
            self.unsure.add(which)
        else:
            self.settle(cycle - (COUNT_DELAY if which == "count" else CAPTURE_DELAY) - 1)
            self.unsure.discard(which)
        setattr(self, which, 0 if which == "count" else False)

    def values(self):
        """Register values of the log; None where the model cannot tell."""
        values = {
            "stray_count": None if "count" in self.unsure else self.count,
            "stray_first": self.first.first_value() if self.first is not None else 0,
            "stray_status": (STRAY_VALID if self.valid else 0) | (STRAY_OVERFLOW if self.overflow else 0),
            "irq_stray": None if "irq" in self.unsure else int(self.irq),
        }
        if self.unsure & {"valid", "overflow"}:
            values["stray_first"] = None
            values["stray_status"] = None
        return values
