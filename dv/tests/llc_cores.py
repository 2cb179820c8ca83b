"""Core models with programmable stall behaviour."""

from collections import deque
from dataclasses import dataclass

from llc_agents import Txn, make_write
from llc_defs import BURST_INCR, LINE_BYTES

WORD_BYTES = 8
TAGS_PER_CORE = 10000


@dataclass
class StallPolicy:
    """How a core issues instructions around its reads.

    rate: instructions per cycle while the core runs.
    window: instructions the core may issue past the snapshot of its oldest
        read in flight before it stalls, 0 to stall at once, None to never
        stall.
    depth: requests the core keeps in flight.
    on_miss: only reads that the commit record shows as a miss or merge
        count toward the window, from the cycle after that record.
    """

    rate: float
    window: int = None
    depth: int = 1
    on_miss: bool = False


class Core:
    """One core: drives its issued count and sends reads and writes into chosen sets of one slice."""

    def __init__(self, env, core, policy, rng, slice_index=0, sets=(0,), reuse=0.4, writes=0.2, pool=8,
                 issue_chance=1.0, port=None):
        self.env = env
        self.core = core
        self.policy = policy
        self.rng = rng
        self.slice_index = slice_index
        self.sets = list(sets)
        self.reuse = reuse
        self.writes = writes
        self.pool = deque(maxlen=pool)
        self.issue_chance = issue_chance
        self.port = core % 4 if port is None else port
        self.active = False
        self.next_tag = 0
        self.reads = []
        self.in_flight = 0
        self.total = 0
        self.fraction = 0.0
        self.totals = {}
        self.stalled = False
        self.sent = {"reads": 0, "writes": 0, "new_lines": 0}
        env.cores.attach(core, self)
        env.cycle_hooks.append(self.on_cycle)

    # Issued count

    def _limit(self):
        limit = None
        for txn in self.reads:
            if self.policy.on_miss and not txn.missed:
                continue
            if txn.snapshot_total is None and txn.accept_cycle is not None:
                txn.snapshot_total = self.totals.get(txn.accept_cycle, txn.sent_total)
            base = txn.sent_total if txn.snapshot_total is None else txn.snapshot_total
            if limit is None or base + self.policy.window < limit:
                limit = base + self.policy.window
        return limit

    def step(self, next_cycle):
        """Instructions issued in next_cycle."""
        self.reads = [txn for txn in self.reads if txn.done_cycle is None]
        self.fraction += self.policy.rate
        whole = int(self.fraction)
        self.fraction -= whole
        issued = whole
        self.stalled = False
        if self.policy.window is not None:
            limit = self._limit()
            if limit is not None:
                issued = max(0, min(whole, limit - self.total))
                self.stalled = self.total + issued >= limit
        self.total += issued
        self.totals[next_cycle] = self.total
        self.totals.pop(next_cycle - 4096, None)
        return issued

    # Requests

    def _new_line(self):
        tag = self.core * TAGS_PER_CORE + self.next_tag
        set_index = self.sets[self.next_tag % len(self.sets)]
        self.next_tag += 1
        self.sent["new_lines"] += 1
        line = self.env.addr_for(self.slice_index, set_index, tag) // LINE_BYTES
        self.pool.append(line)
        return line

    def _done(self, txn):
        self.in_flight -= 1

    def on_cycle(self, cycle):
        if not self.active or self.stalled or self.in_flight >= self.policy.depth:
            return
        if self.rng.random() >= self.issue_chance:
            return

        # Pick a line the core used lately or a new one
        if self.pool and self.rng.random() < self.reuse:
            line = self.rng.choice(self.pool)
        else:
            line = self._new_line()

        # Send a word write or a full-line read
        if self.rng.random() < self.writes:
            offset = WORD_BYTES * self.rng.randrange(LINE_BYTES // WORD_BYTES)
            values = {line * LINE_BYTES + offset + byte: self.rng.randrange(256) for byte in range(WORD_BYTES)}
            txn = make_write(line * LINE_BYTES + offset, values, 0, 3, BURST_INCR, id=self.core, user=self.core)
            self.sent["writes"] += 1
        else:
            txn = Txn(False, line * LINE_BYTES, 1, 5, BURST_INCR, id=self.core, user=self.core)
            txn.sent_total = self.total
            txn.snapshot_total = None
            self.reads.append(txn)
            self.sent["reads"] += 1
        txn.on_done = self._done
        self.in_flight += 1
        self.env.send(self.port, txn)
