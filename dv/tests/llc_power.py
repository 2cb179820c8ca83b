"""Supply switches of the ways' RAMs."""

import random

from llc_agents import TestbenchError
from llc_defs import resolve_bits

# Delay ranges in cycles, both ends included
DEFAULT_RISE = (0, 12)
DEFAULT_FALL = (0, 12)
DEFAULT_LATE = (400, 1200)
FAR_PAST = -(1 << 62)


class Switch:
    """Supply and power-good of one way."""

    __slots__ = ("way", "request", "supply", "good", "pending", "held", "forced", "rise", "fall", "late",
                 "late_range")

    def __init__(self, way):
        self.way = way
        self.request = True
        self.supply = True
        self.good = True
        self.pending = None
        self.held = None
        self.forced = None
        self.rise = None
        self.fall = None
        self.late = None
        self.late_range = None


class PowerSwitches:
    """One supply switch per way, driving ``way_power_ack`` from ``way_power_req``.

    A switch turns its supply on when it sees its request high and raises
    power-good a rise delay later. When it sees the request low, it turns
    the supply off and drops power-good a fall delay later. Each change of
    the request draws its own delay from ``rise`` or ``fall``, or, with
    probability ``late``, from ``late_range``. A delay of ``d`` cycles
    changes the pin in cycle ``r + 1 + d``, where ``r`` is the first cycle
    in which the request shows its new value, so a delay of zero follows in
    the next cycle. A request that returns to its old value before
    power-good has followed cancels the change, and the supply then never
    went off.

    Every switch starts on with power-good high, and during reset a switch
    follows a rising request only, so a reset with every way on keeps every
    power-good high and the reset figures of the specification hold.

    ``hold(way, value)`` holds power-good of one way at a value until
    ``release(way)``, for a late or a missing power-good. Power-good must
    never rise while the request is low and the supply is off, and the
    switches raise TestbenchError when a hold would do that.

    ``fault(way, value, cycle)`` is a supply fault: it forces power-good of
    one way to a value from a cycle on, whatever the request, the supply or
    a hold, until ``restore(way, cycle)``. A forced rise while the request
    is low is allowed. The switch itself goes on following its request, so
    power-good takes the switch's value again at the restore.

    The pins are driven right after the clock edge, like every other input.
    ``ack`` is the value driven now, and ``ack_at(cycle)`` the value driven
    in a cycle since the last release of reset.
    """

    def __init__(self, dut, ways, rng=None, log=None):
        self.dut = dut
        self.ways = ways
        self.all_ways = (1 << ways) - 1
        self.rng = rng or random.Random(1)
        self.log = log
        self.switches = [Switch(way) for way in range(ways)]
        self.rise = DEFAULT_RISE
        self.fall = DEFAULT_FALL
        self.late = 0.0
        self.late_range = DEFAULT_LATE
        self.step_count = 0
        self.ack = self.all_ways
        self.changes = [(FAR_PAST, self.all_ways)]
        self.events = []
        self.scheduled = []
        self.stats = {"rises": 0, "falls": 0, "cancelled": 0, "late": 0, "faults": 0}

    # Test interface

    def configure(self, rise=None, fall=None, late=None, late_range=None, way=None):
        """Set the delay ranges (min, max) in cycles and the probability of a late delay.

        With ``way`` the settings apply to that way alone and override the
        common ones. A range of (0, 0) makes the switch follow in the next
        cycle.
        """
        targets = [self.switches[way]] if way is not None else [self]
        for target in targets:
            if rise is not None:
                target.rise = _range(rise)
            if fall is not None:
                target.fall = _range(fall)
            if late is not None:
                target.late = float(late)
            if late_range is not None:
                target.late_range = _range(late_range)

    def hold(self, way, value):
        """Hold power-good of ``way`` at ``value`` (0 or 1) from the next cycle on."""
        self.switches[way].held = int(bool(value))

    def release(self, way):
        """Let power-good of ``way`` follow its supply again."""
        self.switches[way].held = None

    def fault(self, way, value, cycle=None):
        """Drive power-good of ``way`` at ``value`` from ``cycle`` on, or from the next cycle when None."""
        self.scheduled.append((cycle, way, int(bool(value))))

    def restore(self, way, cycle=None):
        """End the fault of ``way`` from ``cycle`` on, or from the next cycle when None."""
        self.scheduled.append((cycle, way, None))

    @property
    def faulty(self):
        """Ways whose power-good a fault drives now."""
        return sum(1 << switch.way for switch in self.switches if switch.forced is not None)

    @property
    def supply(self):
        return sum(1 << switch.way for switch in self.switches if switch.supply)

    def ack_at(self, cycle):
        """Power-good driven in ``cycle`` (cycles since the last release of reset)."""
        value = self.changes[0][1]
        for when, ack in self.changes:
            if when > cycle:
                break
            value = ack
        return value

    def first_all_on(self, wake=64, start=1):
        """W of the specification for the reset just released: the first cycle in which every way is on.

        A way's power-good is seen in cycle ``c`` when it was driven in
        cycle ``c - 2``, and the way is on ``1 + wake`` cycles after the
        first such cycle at or after ``start``. None while a way has not
        seen power-good.
        """
        last = None
        for way in range(self.ways):
            cycle = start
            limit = self.changes[-1][0] + 2
            while not self.ack_at(cycle - 2) >> way & 1:
                cycle += 1
                if cycle > max(limit, start):
                    return None
            last = cycle if last is None else max(last, cycle)
        return last + 1 + wake

    # Clock loop

    def read_request(self):
        """way_power_req as sampled at the edge just taken, unknown bits read as low."""
        value, _ = resolve_bits(str(self.dut.way_power_req.value))
        return value & self.all_ways

    def released(self):
        """Start the cycle numbering of ``ack_at`` at a release of reset, with the value driven now."""
        self.changes = [(FAR_PAST, self.ack)]

    def step(self, cycle, request, in_reset=False):
        """Take the request seen at this edge and drive power-good for ``cycle``.

        cycle: the cycle that this edge starts, or None in reset.
        """
        self.step_count += 1
        now = self.step_count
        self._apply_faults(cycle)
        ack = 0
        for switch in self.switches:
            want = bool(request >> switch.way & 1)
            if in_reset and not want:
                want = switch.request
            if want != switch.request:
                switch.request = want
                self._request_changed(switch, want, now)
            if switch.pending is not None and switch.pending[1] <= now:
                self._apply(switch)
            value = switch.good if switch.held is None else bool(switch.held)
            if switch.forced is not None:
                value = bool(switch.forced)
            elif value and not self.ack >> switch.way & 1 and not switch.request and not switch.supply:
                raise TestbenchError(f"way {switch.way}: power-good would rise while its request is low and its "
                                     f"supply is off (cycle {cycle})")
            ack |= int(value) << switch.way
        if ack != self.ack:
            self.dut.way_power_ack.value = ack
            self.ack = ack
            if cycle is not None:
                self.changes.append((cycle, ack))
                if len(self.changes) > 4096:
                    del self.changes[1:2048]
        return ack

    def start(self):
        """Drive every power-good high before the first clock edge."""
        self.dut.way_power_ack.value = self.ack

    def _apply_faults(self, cycle):
        due = [entry for entry in self.scheduled if entry[0] is None or (cycle is not None and entry[0] <= cycle)]
        if not due:
            return
        self.scheduled = [entry for entry in self.scheduled if entry not in due]
        for when, way, value in due:
            self.switches[way].forced = value
            if value is not None:
                self.stats["faults"] += 1
            if self.log is not None:
                what = "restored" if value is None else f"forced to {value}"
                self.log.info("supply of way %d: power-good %s in cycle %s", way, what,
                              "of reset" if cycle is None else cycle)

    def _request_changed(self, switch, want, now):
        if want:
            switch.supply = True
            if switch.good:
                # The supply never went off
                if switch.pending is not None:
                    self.stats["cancelled"] += 1
                switch.pending = None
                return
            switch.pending = (True, now + self._delay(switch, "rise"))
        else:
            if not switch.good and switch.pending is not None:
                self.stats["cancelled"] += 1
            switch.pending = (False, now + self._delay(switch, "fall"))

    def _apply(self, switch):
        good, _ = switch.pending
        switch.pending = None
        if good:
            switch.good = True
            self.stats["rises"] += 1
        else:
            switch.supply = False
            switch.good = False
            self.stats["falls"] += 1

    def _delay(self, switch, edge):
        late = switch.late if switch.late is not None else self.late
        if late and self.rng.random() < late:
            self.stats["late"] += 1
            low, high = switch.late_range or self.late_range
        else:
            low, high = getattr(switch, edge) or getattr(self, edge)
        return self.rng.randint(low, high)


def _range(value):
    if isinstance(value, int):
        return (value, value)
    low, high = value
    if not 0 <= low <= high:
        raise ValueError(f"delay range {value} must be 0 <= min <= max")
    return (int(low), int(high))
