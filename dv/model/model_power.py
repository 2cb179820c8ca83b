"""Way power states in the reference model."""

from __future__ import annotations

from bisect import bisect_right, insort
from collections import deque

# Way states, as WAY_STATE shows them
STATE_OFF = 0
STATE_WAKING = 1
STATE_DRAINING = 2
STATE_ON = 3
STATE_NAMES = {STATE_OFF: "off", STATE_WAKING: "waking", STATE_DRAINING: "draining", STATE_ON: "on"}

# Register offsets and fields
REG_INIT_STATUS = 0x0008
REG_IRQ_STATUS = 0x0030
REG_IRQ_ENABLE = 0x0034
REG_WAY_MASK_BASE = 0x0040
REG_WAY_ENABLE = 0x0180
REG_WAY_STATUS = 0x0184
REG_WAY_STATE = 0x0188
REG_WAY_POWER = 0x018C
REG_WAY_WAKE = 0x0190
REG_WAY_FAULT = 0x0194
POWER_REGS = (REG_WAY_ENABLE, REG_WAY_STATUS, REG_WAY_STATE, REG_WAY_POWER, REG_WAY_WAKE, REG_WAY_FAULT)
STATUS_BUSY = 0x1
STATUS_DONE = 0x2
IRQ_WAY_POWER = 1 << 5
IRQ_SUPPLY_FAULT = 1 << 6
IRQ_PREDICTED = IRQ_WAY_POWER | IRQ_SUPPLY_FAULT
INIT_WAYS_ON = 0x2
WAKE_RESET = 64
WAKE_MASK = 0xFFFF
ALL_BITS = 0xFFFFFFFF

# First cycle of the logic after a reset, when every way becomes waking
RESET_WAKE_START = 1
FAR_PAST = -(1 << 62)


def way_list(mask):
    return [way for way in range(mask.bit_length()) if mask >> way & 1]


class PowerError(AssertionError):
    """A way power check failed where no scoreboard reports it."""


class Transition:
    """One accepted WAY_ENABLE write, or the wake of every way after a reset.

    ``start`` is the first cycle with the new states (``t + 1`` for a write
    whose access phase is ``t``, cycle 1 after a reset). The model fills in
    the other cycles as it reaches them: ``drain_done`` (X), and per way the
    cycle of synchronized power-good (P), the cycle it is on, the cycle its
    power-good was first seen low after the drain (c), the cycle it is off,
    and ``complete`` (Q).
    """

    def __init__(self, start, before, after, reset=False):
        self.start = start
        self.before = before
        self.after = after
        self.reset = reset
        self.leaving = 0 if reset else before & ~after
        self.joining = after if reset else after & ~before
        self.drain = None
        self.drain_done = None
        self.drain_entries = None
        self.power_good = {}
        self.wake = {}
        self.on = {}
        self.power_low = {}
        self.off = {}
        self.complete = None

    @property
    def write_cycle(self):
        return self.start - 1

    def describe(self):
        if self.reset:
            return f"wake of every way after reset (ways {way_list(self.joining)})"
        return (f"WAY_ENABLE {self.before:#x} -> {self.after:#x} written in cycle {self.write_cycle}, "
                f"leaving {way_list(self.leaving)}, joining {way_list(self.joining)}")


class Snapshot:
    """Way power state of one cycle."""

    __slots__ = ("states", "lookup", "eligible", "request", "busy", "done", "irq")

    def __init__(self, states, lookup, eligible, request, busy, done, irq):
        self.states = states
        self.lookup = lookup
        self.eligible = eligible
        self.request = request
        self.busy = busy
        self.done = done
        self.irq = irq

    def key(self):
        return (self.states, self.lookup, self.eligible, self.request, self.busy, self.done, self.irq)


class WayPowerModel:
    """Way states, power requests, WAY_* registers and transition timing of one build.

    The model works cycle by cycle up to ``horizon``. The state of cycle ``k``
    follows from the accepted APB writes, the power-good pins up to cycle
    ``k - 2`` (the synchronizer) and, for a leaving way, the drain's done
    cycle, which needs every commit and memory B up to cycle ``k - 1``. The
    scoreboard therefore advances the model only over cycles whose inputs
    it has processed.

    A new model has every way on since forever, which the model's own tests
    use. ``start_reset`` begins the wake after a reset, as the scoreboard
    does.

    Queries (all take a cycle and advance the model when needed):
    ``state(way, cycle)``, ``states(cycle)``, ``eligible(cycle)``,
    ``lookup(cycle)``, ``request(cycle)``, ``busy(cycle)``,
    ``power_good(cycle)``. ``transitions`` lists every transition since the
    last reset with the cycles worked out so far, and ``all_on_cycle`` is W,
    the first cycle after reset in which every way is on.
    """

    def __init__(self, model, report=None):
        self.model = model
        self.build = model.build
        self.ways = self.build.ways
        self.all_ways = (1 << self.ways) - 1
        self.report = report or self._raise
        # Optional callable(cycle) -> (IRQ_STATUS bits of the other causes, mask of the bits it knows) or None
        self.other_irq = None
        self.irq_compared = 0
        self._reset(awake=True, ack=self.all_ways)

    @staticmethod
    def _raise(cycle, what, stimulus, expected, seen):
        raise PowerError(f"cycle {cycle}: {what}\n  stimulus: {stimulus}\n  expected: {expected}\n  seen:     {seen}")

    def _reset(self, awake, ack):
        ways = self.ways
        state = STATE_ON if awake else STATE_WAKING
        self.enable = self.all_ways
        self.enable_before = self.all_ways
        self.wake_log = [(FAR_PAST, WAKE_RESET)]
        self.irq_enable_log = [(FAR_PAST, 0)]
        self.effects = {}
        self.transitions = []
        self.pending = deque()
        self.current = None
        self.completed_at = None
        self.all_on_cycle = FAR_PAST if awake else None
        self.ack_log = [(FAR_PAST, ack & self.all_ways)]
        self.pins = deque()
        self.pins_seen = False
        self.drained_lines = []
        self.check_from = FAR_PAST if awake else RESET_WAKE_START
        self.last_refusal = None
        first = Snapshot((state,) * ways, self.all_ways if awake else 0, self.all_ways if awake else 0,
                         self.all_ways, False, False, False)
        self.horizon = None if awake else 0
        self.log = [(FAR_PAST, first)]
        self.now = first
        self.faults = SupplyFaults(self, self.check_from)

    def start_reset(self, ack=None, start=RESET_WAKE_START):
        """Begin the wake after a reset: every way waking from cycle ``start``, WAKE at its reset value.

        ack: the power-good pins driven before cycle 0, all high when None.
        start: cycle 1 of the reset, the first in which the logic runs.
        """
        if ack is None:
            ack = self.ack_log[-1][1] if self.pins_seen else self.all_ways
        self._reset(awake=False, ack=ack)
        self.horizon = start - 1
        self.check_from = start
        self.faults = SupplyFaults(self, start)
        transition = Transition(start, 0, self.all_ways, reset=True)
        self.pending.append(transition)
        self.transitions.append(transition)

    # Pins

    def record_pins(self, cycle, request=None, ack=None, irq=None, unknown=0):
        """Note the pins of ``cycle``: way_power_req and irq as seen, way_power_ack as driven.

        The acks are stimulus. The request and irq are compared once the
        model has reached ``cycle``. ``unknown`` holds the unknown bits of
        the request in bits 15:0 and an unknown irq in bit 16. Both outputs
        must be known from cycle 1 after a reset.
        """
        self.pins_seen = True
        if unknown and cycle >= self.check_from:
            names = [f"way_power_req bits {unknown & 0xFFFF:#x}"] if unknown & 0xFFFF else []
            names += ["irq"] if unknown >> 16 & 1 else []
            self.report(cycle, "unknown output", self._context(cycle), "known values", " and ".join(names))
        if ack is not None:
            ack &= self.all_ways
            if self.horizon is not None and cycle + 2 <= self.horizon:
                self.report(cycle, "power-good pins given after the model used them", f"ack {ack:#x}",
                            f"pins of cycle {cycle} before the model reaches cycle {cycle + 2}",
                            f"model at cycle {self.horizon}")
            if ack != self.ack_log[-1][1]:
                if cycle <= self.ack_log[-1][0]:
                    self.ack_log = [entry for entry in self.ack_log if entry[0] < cycle] or [(FAR_PAST, 0)]
                self.ack_log.append((cycle, ack))
        if request is not None or irq is not None:
            self.pins.append((cycle, request, irq))
        self._check_pins()

    def ack(self, cycle):
        index = bisect_right(self.ack_log, (cycle, 1 << 62)) - 1
        return self.ack_log[max(index, 0)][1]

    def power_good(self, cycle):
        """Synchronized power-good of ``cycle``: the acks sampled at the edge that starts ``cycle - 1``."""
        return self.ack(cycle - 2)

    def _check_pins(self):
        horizon = self.horizon
        while self.pins and horizon is not None and self.pins[0][0] <= horizon:
            cycle, request, irq = self.pins.popleft()
            if cycle < self.check_from:
                continue
            snapshot = self.at(cycle)
            if request is not None and request & self.all_ways != snapshot.request:
                self.report(cycle, "way_power_req mismatch", self._context(cycle),
                            f"{snapshot.request:#x}", f"{request & self.all_ways:#x}")
            enable = self._logged(self.irq_enable_log, cycle)
            other = self.other_irq(cycle) if self.other_irq is not None and irq is not None else None
            if irq is not None and (other is not None or not enable & ~IRQ_PREDICTED):
                fault = self.faults.irq(cycle)
                status = int(snapshot.irq) * IRQ_WAY_POWER | int(bool(fault)) * IRQ_SUPPLY_FAULT
                if other is not None:
                    status |= other[0] & ~IRQ_PREDICTED
                    unknown = enable & ~IRQ_PREDICTED & ~other[1]
                    if unknown:
                        self.report(cycle, "irq with an enabled cause that the model cannot predict",
                                    f"IRQ_ENABLE {enable:#x}", f"IRQ_STATUS bits {unknown:#x} predicted",
                                    "not predicted")
                want = int(bool(status & enable))
                self.irq_compared += 1
                if int(bool(irq)) != want:
                    self.report(cycle, "irq mismatch", f"IRQ_ENABLE {enable:#x}, {self._context(cycle)}",
                                f"irq {want} (IRQ_STATUS {status:#x})", f"irq {int(bool(irq))}")

    def _context(self, cycle):
        transition = self.transition_at(cycle)
        return transition.describe() if transition is not None else "no transition"

    def transition_at(self, cycle):
        """The latest transition that started at or before ``cycle``, or None."""
        for transition in reversed(self.transitions):
            if transition.start <= cycle:
                return transition
        return None

    # Timeline

    def advance(self, cycle):
        """Work out the states of every cycle up to ``cycle``."""
        if self.horizon is None:
            if not self.pending:
                return
            self.horizon = self.pending[0].start - 1
        while self.horizon < cycle:
            if self.current is None and self.completed_at is None:
                # Nothing changes until the next transition starts or a register write acts
                target = cycle
                if self.pending:
                    target = min(target, self.pending[0].start - 1)
                if self.effects:
                    target = min(target, min(self.effects) - 1)
                if target > self.horizon:
                    self.horizon = target
                    continue
            self._step(self.horizon + 1)
            self.horizon += 1
        self.faults.update(self.horizon)
        self._check_pins()

    def _step(self, cycle):
        previous = self.now
        states = list(previous.states)
        request = previous.request
        busy, done, irq = previous.busy, previous.done, previous.irq

        # Start a transition
        if self.pending and self.pending[0].start == cycle:
            transition = self.pending.popleft()
            self.current = transition
            for way in way_list(transition.leaving):
                states[way] = STATE_DRAINING
            for way in way_list(transition.joining):
                states[way] = STATE_WAKING
            if transition.reset:
                request = self.all_ways
            else:
                busy = True
                done = False

        # Register writes that act in this cycle, completion of the previous cycle after them
        for action in self.effects.pop(cycle, ()):
            if action == "clear_done":
                done = False
            elif action == "clear_irq":
                irq = False
        if self.completed_at == cycle - 1:
            self.completed_at = None
            busy = False
            done = True
            irq = True

        transition = self.current
        lookup_off = 0
        if transition is not None:
            good = self.power_good(cycle)
            if not transition.reset and cycle == transition.start + 1:
                request |= transition.joining

            # Joining ways wake from their first power-good
            for way in way_list(transition.joining):
                if way not in transition.power_good and good >> way & 1:
                    wake = self._logged(self.wake_log, cycle)
                    transition.power_good[way] = cycle
                    transition.wake[way] = wake
                    transition.on[way] = cycle + 1 + wake
                if states[way] == STATE_WAKING and transition.on.get(way, cycle + 1) <= cycle:
                    states[way] = STATE_ON

            # Leaving ways drain, then shut down once power-good falls
            if transition.leaving:
                if transition.drain_done is None and self._drain_finished(transition, cycle):
                    transition.drain_done = cycle
                    transition.drain.done_cycle = cycle
                done_cycle = transition.drain_done
                if done_cycle is not None:
                    if cycle == done_cycle + 1:
                        self._check_drained(transition, cycle)
                    if cycle >= done_cycle + 1:
                        lookup_off = transition.leaving
                    if cycle == done_cycle + 2:
                        request &= ~transition.leaving
                    for way in way_list(transition.leaving):
                        if cycle >= done_cycle + 1 and way not in transition.power_low and not good >> way & 1:
                            transition.power_low[way] = cycle
                            transition.off[way] = cycle + 1
                        if states[way] == STATE_DRAINING and transition.off.get(way, cycle + 1) <= cycle:
                            states[way] = STATE_OFF

            # Complete once no way drains or wakes
            if not any(state in (STATE_DRAINING, STATE_WAKING) for state in states):
                transition.complete = cycle
                self.current = None
                self.enable_before = self.enable
                if transition.reset:
                    self.all_on_cycle = cycle
                else:
                    self.completed_at = cycle

        lookup = 0
        eligible = 0
        for way, state in enumerate(states):
            if state == STATE_ON:
                lookup |= 1 << way
                eligible |= 1 << way
            elif state == STATE_DRAINING:
                lookup |= 1 << way
        lookup &= ~lookup_off
        snapshot = Snapshot(tuple(states), lookup, eligible, request, busy, done, irq)
        if snapshot.key() != previous.key():
            self.log.append((cycle, snapshot))
            if len(self.log) > 512:
                del self.log[:256]
        self.now = snapshot

    def _drain_finished(self, transition, cycle):
        """True when the drain is done in ``cycle``: at least two cycles after its last commit, and every
        write-back entry busy in the cycle after the last commit has had its B."""
        operation = transition.drain
        if operation is None:
            return False
        if operation.open or len(operation.closed) < self.build.slices * self.build.sets:
            return False
        last = operation.last_commit
        if last is None or cycle < last + 2:
            return False
        if transition.drain_entries is None:
            transition.drain_entries = [entry for entries in self.model.evictions for entry in entries
                                        if entry.evict_cycle <= last and (entry.b_cycle is None or entry.b_cycle > last)]
        return all(entry.b_cycle is not None and entry.b_cycle < cycle for entry in transition.drain_entries)

    def _check_drained(self, transition, cycle):
        # No leaving way may hold a valid line once it leaves the lookup
        for slice_model in self.model.slices:
            for set_index, ways in slice_model.sets.items():
                for way in way_list(transition.leaving):
                    if ways[way].valid or ways[way].pending:
                        what = "valid" if ways[way].valid else "pending"
                        self.report(cycle, "leaving way not empty after the drain", transition.describe(),
                                    f"slice {slice_model.index} set {set_index} way {way} invalid",
                                    f"{what} in the model")
                        return

    def set_drain_done(self, transition, cycle):
        """Give the drain's done cycle X of a transition that has no drain operation attached."""
        if transition.drain is not None:
            raise ValueError("the drain's done cycle comes from its operation")
        transition.drain_done = cycle

    @staticmethod
    def _logged(log, cycle):
        value = log[0][1]
        for when, logged in log:
            if when > cycle:
                break
            value = logged
        return value

    def at(self, cycle):
        """Snapshot of ``cycle``."""
        if self.horizon is None or cycle > self.horizon:
            self.advance(cycle)
        log = self.log
        if cycle >= log[-1][0]:
            return log[-1][1]
        index = bisect_right(log, cycle, key=lambda entry: entry[0]) - 1
        return log[max(index, 0)][1]

    def states(self, cycle):
        return list(self.at(cycle).states)

    def state(self, way, cycle):
        return self.at(cycle).states[way]

    def eligible(self, cycle):
        """Ways that a miss committing in ``cycle + 1`` may take (on)."""
        return self.at(cycle).eligible

    def lookup(self, cycle):
        """Ways that take part in the tag compare of an op committing in ``cycle + 1``."""
        return self.at(cycle).lookup

    def request(self, cycle):
        return self.at(cycle).request

    def busy(self, cycle):
        return self.at(cycle).busy

    def stable_ways(self, cycle):
        """Ways on before the last accepted WAY_ENABLE write and still in it (``ON & NEW``) in ``cycle``."""
        snapshot = self.at(cycle)
        transition = self.transition_at(cycle)
        if snapshot.busy and transition is not None and not transition.reset:
            return transition.before & transition.after
        return self.enable_at(cycle)

    def enable_at(self, cycle):
        transition = self.transition_at(cycle)
        return transition.after if transition is not None and not transition.reset else self.all_ways

    # Registers

    def owns(self, addr):
        return addr in POWER_REGS

    def write(self, cycle, addr, data, strb=0xF, maint_busy=False, init_done=True, masks=(), pslverr=None):
        """Expected PSLVERR of a write to a way power register with its access phase in ``cycle``.

        maint_busy and init_done give MAINT_STATUS.BUSY and INIT_STATUS bit 0
        of the setup phase (True, False or None when unknown), masks the
        WAY_MASK values of the partitions of the build. When the result is
        None, ``pslverr`` (the PSLVERR seen) decides whether the write was
        taken, and without it the write is reported as unpredictable.
        Returns True, False or None.
        """
        setup = cycle - 1
        self.advance(setup)
        if addr in (REG_WAY_STATE, REG_WAY_POWER):
            return True
        if addr == REG_WAY_STATUS:
            if strb & 0x1 and data & STATUS_DONE:
                self._effect(cycle + 1, "clear_done")
            return False
        if addr == REG_WAY_FAULT:
            self.faults.clear(cycle + 1, ways=_merge(0, data, strb) & self.all_ways)
            return False
        if addr == REG_WAY_WAKE:
            value = _merge(self._logged(self.wake_log, cycle), data, strb) & WAKE_MASK
            self.wake_log.append((cycle + 1, value))
            return False

        # WAY_ENABLE
        value = _merge(self.enable, data, strb) & self.all_ways
        refused = None
        reason = None
        if self.busy(setup):
            refused, reason = True, "a transition is busy"
        elif maint_busy:
            refused, reason = True, "a maintenance operation is busy"
        elif init_done is False:
            refused, reason = True, "INIT_STATUS bit 0 is clear"
        elif not value:
            refused, reason = True, "no way of the build set"
        else:
            before = self.enable
            for part, mask in enumerate(masks):
                if not mask & before & value:
                    refused, reason = True, f"partition {part} keeps no way on before and after"
                    break
            if refused is None and maint_busy is not None and init_done is not None:
                refused = False
        decided = refused if refused is not None else (None if pslverr is None else bool(pslverr))
        if decided is None:
            self.report(cycle, "WAY_ENABLE write that the model cannot follow", f"WAY_ENABLE = {value:#x}",
                        "a PSLVERR to follow (MAINT_STATUS.BUSY or INIT_STATUS bit 0 not known)", "none given")
            return None
        self.last_refusal = reason
        if decided:
            return refused
        transition = Transition(cycle + 1, self.enable, value)
        self.enable = value
        self.pending.append(transition)
        self.transitions.append(transition)
        return refused

    def _effect(self, cycle, action):
        self.effects.setdefault(cycle, []).append(action)

    def irq_status_write(self, cycle, data, strb=0xF):
        """A write to IRQ_STATUS: a 1 in bit 5 or 6 clears that bit from the next cycle."""
        if strb & 0x1 and data & IRQ_WAY_POWER:
            self._effect(cycle + 1, "clear_irq")
        if strb & 0x1 and data & IRQ_SUPPLY_FAULT:
            self.faults.clear(cycle + 1, irq=True)

    def irq_enable_write(self, cycle, value):
        self.irq_enable_log.append((cycle + 1, value))
        if len(self.irq_enable_log) > 64:
            del self.irq_enable_log[:32]

    def read(self, cycle, addr):
        """Expected read data of a register of this model, as (value, mask of the bits predicted).

        A read returns the contents of the setup-phase cycle.
        """
        setup = cycle - 1
        snapshot = self.at(setup)
        if addr == REG_WAY_ENABLE:
            return self.enable_at(setup), ALL_BITS
        if addr == REG_WAY_STATUS:
            return int(snapshot.busy) * STATUS_BUSY | int(snapshot.done) * STATUS_DONE, ALL_BITS
        if addr == REG_WAY_STATE:
            value = 0
            for way, state in enumerate(snapshot.states):
                value |= state << (2 * way)
            return value, ALL_BITS
        if addr == REG_WAY_POWER:
            return snapshot.request | self.power_good(setup) << 16, ALL_BITS
        if addr == REG_WAY_WAKE:
            return self._logged(self.wake_log, setup), ALL_BITS
        if addr == REG_IRQ_STATUS:
            return int(snapshot.irq) * IRQ_WAY_POWER | self.faults.irq(setup) * IRQ_SUPPLY_FAULT, IRQ_PREDICTED
        if addr == REG_WAY_FAULT:
            return self.faults.ways(setup), ALL_BITS
        if addr == REG_INIT_STATUS:
            return self.ways_on_after_reset(setup) * INIT_WAYS_ON, INIT_WAYS_ON
        raise KeyError(f"{addr:#x} is not a way power register")

    def ways_on_after_reset(self, cycle):
        """INIT_STATUS bit 1 in ``cycle``: set from W + 1."""
        self.advance(cycle)
        return int(self.all_on_cycle is not None and cycle >= self.all_on_cycle + 1)


def _merge(old, data, strb):
    value = old
    for lane in range(4):
        if strb >> lane & 1:
            value = (value & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
    return value & 0xFFFFFFFF


# Kinds of power-good change, as the supply fault rules sort them
FAULT_FALL_ON = "fall while on"
FAULT_FALL_DRAINING = "fall while draining before the drain is done"
FAULT_FALL_WAKING = "fall while waking after the RAMs left shutdown"
FAULT_RISE_OFF = "rise while off"
EXPECTED_FALL_DRAINED = "fall while draining after the drain is done"
EXPECTED_RISE_WAKING = "rise while waking with the RAMs shut down"
IGNORED_FALL_WAKING = "fall while waking with the RAMs shut down"
IGNORED_FALL_OFF = "fall while off"
IGNORED_RISE = "rise while on, draining, or waking after power-good"
FAULT_KINDS = (FAULT_FALL_ON, FAULT_FALL_DRAINING, FAULT_FALL_WAKING, FAULT_RISE_OFF)


class SupplyFaults:
    """WAY_FAULT and IRQ_STATUS bit 6 of one reset, from the power-good pins and the way states.

    A change of the synchronized power-good of a way between cycles c - 1 and c is sorted by the state of
    the way in cycle c. A fault sets its WAY_FAULT bit and IRQ_STATUS bit 6 from cycle c + 2. A write of 1
    clears a bit from the cycle after its access phase, and a set in that same cycle wins. Changes before
    ``first`` (cycle 1 after reset) meet the reset and count for nothing.

    ``changes`` lists every change seen as (c, way, kind), faults and expected ones alike.
    """

    def __init__(self, power, first):
        self.power = power
        self.first = first
        self.done = first - 1
        self.changes = []
        self.events = []

    @property
    def faults(self):
        return [change for change in self.changes if change[2] in FAULT_KINDS]

    def update(self, horizon):
        """Sort every change of power-good up to cycle ``horizon``, whose states the model has worked out."""
        if horizon is None or horizon <= self.done:
            return
        power = self.power
        log = power.ack_log
        index = max(bisect_right(log, (self.done - 2, 1 << 62)), 1)
        for when, _ in log[index:]:
            cycle = when + 2
            if cycle > horizon:
                break
            if cycle <= self.done or cycle < self.first:
                continue
            changed = power.power_good(cycle - 1) ^ power.power_good(cycle)
            for way in way_list(changed):
                kind = self._kind(way, cycle, power.power_good(cycle) >> way & 1)
                self.changes.append((cycle, way, kind))
                if kind in FAULT_KINDS:
                    insort(self.events, (cycle + 2, 1, 1 << way, True))
        self.done = horizon

    def _kind(self, way, cycle, rise):
        power = self.power
        state = power.at(cycle).states[way]
        transition = power.transition_at(cycle)
        if rise:
            if state == STATE_OFF:
                return FAULT_RISE_OFF
            first = transition.power_good.get(way) if state == STATE_WAKING else None
            return EXPECTED_RISE_WAKING if first == cycle else IGNORED_RISE
        if state == STATE_ON:
            return FAULT_FALL_ON
        if state == STATE_DRAINING:
            done = transition.drain_done
            return FAULT_FALL_DRAINING if done is None or cycle <= done else EXPECTED_FALL_DRAINED
        if state == STATE_WAKING:
            good = transition.power_good.get(way)
            return FAULT_FALL_WAKING if good is not None and cycle >= good + 1 else IGNORED_FALL_WAKING
        return IGNORED_FALL_OFF

    def clear(self, cycle, ways=0, irq=False):
        """A write of 1 to WAY_FAULT bits or IRQ_STATUS bit 6 that acts in ``cycle``."""
        if ways or irq:
            insort(self.events, (cycle, 0, ways, irq))

    def _state(self, cycle):
        power = self.power
        power.at(cycle)
        self.update(cycle if power.horizon is None else min(cycle, power.horizon))
        ways, irq = 0, False
        for when, order, bits, flag in self.events:
            if when > cycle:
                break
            if order:
                ways |= bits
                irq = irq or flag
            else:
                ways &= ~bits
                irq = irq and not flag
        return ways, irq

    def ways(self, cycle):
        """WAY_FAULT in ``cycle``."""
        return self._state(cycle)[0]

    def irq(self, cycle):
        """IRQ_STATUS bit 6 in ``cycle``."""
        return int(self._state(cycle)[1])
