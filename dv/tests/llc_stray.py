"""Memory responses that no request waits for, sent beside the memory model."""

from collections import defaultdict, deque

from llc_agents import B, R, TestbenchError
from llc_defs import MEM_ID_W, RESP_OKAY, RESP_SLVERR

CHANNEL_R = 0
CHANNEL_B = 1
WRITE_BACK_ENTRIES = 16
ID_LIMIT = 1 << MEM_ID_W

# Kinds of unexpected R beats and Bs
R_FREE = "R for a free entry"
R_BEYOND = "R for an ID beyond the miss entries"
R_EXTRA = "third R beat"
R_AR_PENDING = "R before the AR handshake"
B_FREE = "B for a free entry"
B_BEYOND = "B for an ID beyond the write-back entries"
B_DATA_WAIT = "B before the write data"
B_SECOND = "second B"
R_KINDS = (R_FREE, R_BEYOND, R_EXTRA, R_AR_PENDING)
B_KINDS = (B_FREE, B_BEYOND, B_DATA_WAIT, B_SECOND)
OPPORTUNITIES = (R_EXTRA, R_AR_PENDING, B_DATA_WAIT, B_SECOND)


class Stray:
    def __init__(self, slice_index, channel, ident, kind, data=0, resp=RESP_SLVERR, last=1):
        self.slice = slice_index
        self.channel = channel
        self.id = ident
        self.kind = kind
        self.data = data
        self.resp = resp
        self.last = last
        self.cycle = None

    def first_value(self):
        """STRAY_FIRST value of this response."""
        return self.id | self.channel << 8 | self.slice << 12

    def describe(self):
        channel = "R" if self.channel == CHANNEL_R else "B"
        return f"slice {self.slice} {channel} id {self.id} ({self.kind}) in cycle {self.cycle}"


class StrayResponder:
    """Drives R beats and Bs on the memory ports that no request of the port waits for.

    It uses a memory port's R or B channel only in a cycle that the memory model leaves free, and
    sends an ID only while the memory model holds no request that waits for a response with it:
    no read whose AR was accepted and whose last beat is still to come, no write whose AW and data
    were accepted and whose B is still to come. Such a response must be dropped by the cache, so
    every response sent here is one that the log must count. ``rready`` and ``bready`` are high
    outside reset, so a response that is not taken in its cycle is an error.
    """

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.slices = env.slices
        self.mshrs = env.build.mshrs
        self.queue = [deque() for _ in range(self.slices)]
        self.rates = {CHANNEL_R: 0.0, CHANNEL_B: 0.0}
        self.kinds = {CHANNEL_R: R_KINDS, CHANNEL_B: B_KINDS}
        self.presented = {}
        self.sent = []
        self.by_kind = defaultdict(int)
        self.last_reads = [set() for _ in range(self.slices)]
        self.last_writes = [set() for _ in range(self.slices)]
        self.finished_reads = [set() for _ in range(self.slices)]
        self.finished_writes = [set() for _ in range(self.slices)]
        if env.scoreboard is not None:
            env.scoreboard.expect_strays = True
        env.drive_hooks.append(self._on_cycle)
        env.work_checks.append(lambda: any(self.queue) or bool(self.presented))

    # Test interface

    def random(self, r_rate, b_rate, r_kinds=R_KINDS, b_kinds=B_KINDS):
        """Send unexpected responses on every slice, each channel with its chance per free cycle."""
        self.rates = {CHANNEL_R: r_rate, CHANNEL_B: b_rate}
        self.kinds = {CHANNEL_R: r_kinds, CHANNEL_B: b_kinds}

    def stop(self):
        self.rates = {CHANNEL_R: 0.0, CHANNEL_B: 0.0}

    def send(self, stray):
        """Queue one response; it leaves in the first free cycle in which its ID is unexpected."""
        self.queue[stray.slice].append(stray)
        return stray

    def count(self, slice_index=None, channel=None):
        return sum(1 for stray in self.sent if (slice_index is None or stray.slice == slice_index)
                   and (channel is None or stray.channel == channel))

    def expected_first(self, since=None):
        """The response that the capture takes: the earliest report, the lowest slice, R before B."""
        candidates = [stray for stray in self.sent if since is None or stray.cycle >= since]
        if not candidates:
            return None
        return min(candidates, key=lambda stray: (stray.cycle, stray.slice, stray.channel))

    @property
    def idle(self):
        return not any(self.queue) and not self.presented

    # Memory model's view

    def _reads_waiting(self, mem):
        return {read.id for read in mem.reads}

    def _writes_waiting(self, mem):
        return {write.id for write in mem.bs}

    def _unexpected(self, mem, stray):
        if stray.channel == CHANNEL_R:
            return stray.id not in self._reads_waiting(mem)
        return stray.id not in self._writes_waiting(mem)

    # Clock loop

    def _on_cycle(self, cycle, m_fire):
        for s, mem in enumerate(self.env.mems):
            self._handshakes(cycle, s, mem, m_fire)
            self._follow(s, mem)
            if mem.r_cur is None and (s, CHANNEL_R) not in self.presented:
                self._present(cycle, s, mem, CHANNEL_R)
            if mem.b_cur is None and (s, CHANNEL_B) not in self.presented:
                self._present(cycle, s, mem, CHANNEL_B)

    def _handshakes(self, cycle, s, mem, m_fire):
        for channel, bus in ((CHANNEL_R, R), (CHANNEL_B, B)):
            stray = self.presented.pop((s, channel), None)
            if stray is None:
                continue
            if not (m_fire >> (bus * self.slices + s)) & 1:
                name = "rready" if channel == CHANNEL_R else "bready"
                raise TestbenchError(f"memory port {s}: {name} low outside reset, {stray.describe()} not taken")
            stray.cycle = cycle - 1
            self.sent.append(stray)
            self.by_kind[stray.kind] += 1
            if channel == CHANNEL_R:
                self.env.event("mem_r", stray.cycle, s, stray.id, stray.data, stray.resp, stray.last)
            else:
                self.env.event("mem_b", stray.cycle, s, stray.id, stray.resp)

    def _follow(self, s, mem):
        """Note the reads and writes that the memory model finished at this edge."""
        reads = self._reads_waiting(mem)
        writes = self._writes_waiting(mem)
        self.finished_reads[s] = self.last_reads[s] - reads
        self.finished_writes[s] = self.last_writes[s] - writes
        self.last_reads[s] = reads
        self.last_writes[s] = writes

    def _present(self, cycle, s, mem, channel):
        queue = self.queue[s]
        stray = None
        for index, queued in enumerate(queue):
            if queued.channel == channel and self._unexpected(mem, queued):
                stray = queued
                del queue[index]
                break
        if stray is None and self.rates[channel]:
            stray = self._random(s, mem, channel)
        if stray is None:
            return
        pins = mem.pins
        if channel == CHANNEL_R:
            pins.set("rid", stray.id)
            pins.set("rdata", stray.data)
            pins.set("rresp", stray.resp)
            pins.set("rlast", stray.last)
            pins.set("rvalid", 1)
        else:
            pins.set("bid", stray.id)
            pins.set("bresp", stray.resp)
            pins.set("bvalid", 1)
        self.presented[(s, channel)] = stray

    def _random(self, s, mem, channel):
        rng = self.rng
        rate = self.rates[channel]
        choices = {kind: self._choices(s, mem, kind) for kind in self.kinds[channel]}

        # Take a short-lived chance, such as the cycle right after a last beat, at least every other time
        chances = [kind for kind in OPPORTUNITIES if choices.get(kind)]
        if chances and rng.random() < max(rate, 0.5):
            kind = rng.choice(chances)
        elif rng.random() < rate:
            kind = rng.choice(self.kinds[channel])
        else:
            return None
        if not choices[kind]:
            return None
        ident = rng.choice(choices[kind])
        if channel == CHANNEL_R:
            return Stray(s, CHANNEL_R, ident, kind, rng.getrandbits(256), rng.choice((RESP_OKAY, RESP_SLVERR)),
                         rng.randrange(2))
        return Stray(s, CHANNEL_B, ident, kind, resp=rng.choice((RESP_OKAY, RESP_SLVERR)))

    def _choices(self, s, mem, kind):
        """IDs of one kind that no request waits for in this cycle."""
        if kind in R_KINDS:
            waiting = self._reads_waiting(mem)
            if kind == R_BEYOND:
                return list(range(self.mshrs, ID_LIMIT))
            if kind == R_EXTRA:
                return sorted(self.finished_reads[s] - waiting)
            if kind == R_AR_PENDING:
                # An AR still offered in this cycle: valid was high and no handshake at the last edge
                pins = mem.pins
                pending = pins.get("arvalid") and not (self.env._m_bits >> s) & 1
                return [pins.get("arid")] if pending and pins.get("arid") not in waiting else []
            return [ident for ident in range(self.mshrs) if ident not in waiting]
        waiting = self._writes_waiting(mem)
        if kind == B_BEYOND:
            return list(range(WRITE_BACK_ENTRIES, ID_LIMIT))
        if kind == B_DATA_WAIT:
            return sorted({write.id for write in mem.aws} - waiting)
        if kind == B_SECOND:
            return sorted(self.finished_writes[s] - waiting)
        return [ident for ident in range(WRITE_BACK_ENTRIES) if ident not in waiting]

    def summary(self):
        kinds = ", ".join(f"{count} x {kind}" for kind, count in sorted(self.by_kind.items()))
        return f"{len(self.sent)} unexpected responses: {kinds}"
