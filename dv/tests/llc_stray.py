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
        self.planned = None
        self.cycle = None

    def first_value(self):
        """STRAY_FIRST value of this response."""
        return self.id | self.channel << 8 | self.slice << 12

    def describe(self):
        channel = "R" if self.channel == CHANNEL_R else "B"
        return f"slice {self.slice} {channel} id {self.id} ({self.kind}) in cycle {self.cycle}"


class StrayResponder:
    """Sends R beats and Bs on the memory ports that no request of the port waits for.

    It is the memory model's guest. At a falling edge it hands a response to an R or B source that
    the latency stage left empty, so the response takes the next cycle, and it sends an ID only if
    no request waits for a response with it in that cycle: no read whose AR handshake came before
    and whose last beat is still to come, no write whose AW and last W handshakes came before and
    whose B is still to come. It follows those requests from the pins. Such a response must be
    dropped by the cache, so every response sent here is one that the log must count. ``rready``
    and ``bready`` are high outside reset and ``r_gap`` and ``b_gap`` must stay 0, so a response
    that is not taken in its cycle is an error.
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
        self.open_reads = [[] for _ in range(self.slices)]
        self.open_writes = [[] for _ in range(self.slices)]
        self.data_done = [0] * self.slices
        self.finished_reads = [set() for _ in range(self.slices)]
        self.finished_writes = [set() for _ in range(self.slices)]
        self.ar_pending = [None] * self.slices
        if env.scoreboard is not None:
            env.scoreboard.expect_strays = True
        for mem in env.mems:
            mem.guest = self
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

    def writes_without_data(self, s):
        """IDs of writes whose AW memory took and whose last W beat it has not."""
        return [write["id"] for write in self.open_writes[s] if not write["data"]]

    @property
    def idle(self):
        return not any(self.queue) and not self.presented

    # Requests of the port, followed from the pins

    def _reads_waiting(self, s):
        return set(self.open_reads[s])

    def _writes_waiting(self, s):
        return {write["id"] for write in self.open_writes[s] if write["data"]}

    def _unexpected(self, s, stray):
        if stray.channel == CHANNEL_R:
            return stray.id not in self._reads_waiting(s)
        return stray.id not in self._writes_waiting(s)

    def _follow(self, s, mem, cycle):
        """Take in the handshakes of this cycle, read from the pins at its falling edge."""
        pins = mem.pins
        reads = self.open_reads[s]
        writes = self.open_writes[s]
        self.finished_reads[s] = set()
        self.finished_writes[s] = set()

        # Follow the reads, except for a beat of this agent
        self.ar_pending[s] = None
        if pins.get("arvalid"):
            if pins.get("arready"):
                reads.append(pins.get("arid"))
            else:
                self.ar_pending[s] = pins.get("arid")
        ours = self.presented.get((s, CHANNEL_R))
        if pins.get("rvalid") and pins.get("rready") and pins.get("rlast") and not (ours and ours.planned == cycle):
            ident = pins.get("rid")
            if ident not in reads:
                raise TestbenchError(f"memory port {s}: last R beat with ID {ident:#x} and no read open")
            reads.remove(ident)
            self.finished_reads[s].add(ident)

        # Follow the writes and match their data in order, except for a B of this agent
        if pins.get("awvalid") and pins.get("awready"):
            writes.append({"id": pins.get("awid"), "data": False})
        if pins.get("wvalid") and pins.get("wready") and pins.get("wlast"):
            self.data_done[s] += 1
        for write in writes:
            if self.data_done[s] == 0:
                break
            if not write["data"]:
                write["data"] = True
                self.data_done[s] -= 1
        ours = self.presented.get((s, CHANNEL_B))
        if pins.get("bvalid") and pins.get("bready") and not (ours and ours.planned == cycle):
            ident = pins.get("bid")
            match = next((write for write in writes if write["id"] == ident and write["data"]), None)
            if match is None:
                raise TestbenchError(f"memory port {s}: B with ID {ident:#x} and no write waiting")
            writes.remove(match)
            self.finished_writes[s].add(ident)

    # Memory model's guest

    def offer(self, mem, upcoming):
        s = mem.index
        self._follow(s, mem, upcoming - 1)
        if mem.r_source.empty() and (s, CHANNEL_R) not in self.presented:
            self._present(upcoming, s, mem, CHANNEL_R)
        if mem.b_source.empty() and (s, CHANNEL_B) not in self.presented:
            self._present(upcoming, s, mem, CHANNEL_B)

    def claim(self, mem, cycle, fired):
        """Record the handshakes of this agent's responses and hide them from the memory's monitor."""
        s = mem.index
        fired = list(fired)
        for channel, bus in ((CHANNEL_R, R), (CHANNEL_B, B)):
            stray = self.presented.get((s, channel))
            if stray is None or stray.planned != cycle - 1:
                continue
            del self.presented[(s, channel)]
            if not fired[bus]:
                name = "rready" if channel == CHANNEL_R else "bready"
                raise TestbenchError(f"memory port {s}: {name} low or a source gap, {stray.describe()} "
                                     f"not taken in cycle {stray.planned}")
            fired[bus] = 0
            stray.cycle = cycle - 1
            self.sent.append(stray)
            self.by_kind[stray.kind] += 1
            if channel == CHANNEL_R:
                self.env.event("mem_r", stray.cycle, s, stray.id, stray.data, stray.resp, stray.last)
            else:
                self.env.event("mem_b", stray.cycle, s, stray.id, stray.resp)
        return fired

    def _present(self, upcoming, s, mem, channel):
        queue = self.queue[s]
        stray = None
        for index, queued in enumerate(queue):
            if queued.channel == channel and self._unexpected(s, queued):
                stray = queued
                del queue[index]
                break
        if stray is None and self.rates[channel]:
            stray = self._random(s, channel)
        if stray is None:
            return
        if channel == CHANNEL_R:
            response = mem.r_source._transaction_obj()
            response.rid = stray.id
            response.rdata = stray.data
            response.rresp = stray.resp
            response.rlast = stray.last
            mem.r_source.send_nowait(response)
        else:
            response = mem.b_source._transaction_obj()
            response.bid = stray.id
            response.bresp = stray.resp
            mem.b_source.send_nowait(response)
        stray.planned = upcoming
        self.presented[(s, channel)] = stray

    def _random(self, s, channel):
        rng = self.rng
        rate = self.rates[channel]
        choices = {kind: self._choices(s, kind) for kind in self.kinds[channel]}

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

    def _choices(self, s, kind):
        """IDs of one kind that no request waits for in the next cycle."""
        if kind in R_KINDS:
            waiting = self._reads_waiting(s)
            if kind == R_BEYOND:
                return list(range(self.mshrs, ID_LIMIT))
            if kind == R_EXTRA:
                return sorted(self.finished_reads[s] - waiting)
            if kind == R_AR_PENDING:
                # An AR that met arready low in this cycle is still offered in the next
                pending = self.ar_pending[s]
                return [pending] if pending is not None and pending not in waiting else []
            return [ident for ident in range(self.mshrs) if ident not in waiting]
        waiting = self._writes_waiting(s)
        if kind == B_BEYOND:
            return list(range(WRITE_BACK_ENTRIES, ID_LIMIT))
        if kind == B_DATA_WAIT:
            return sorted(set(self.writes_without_data(s)) - waiting)
        if kind == B_SECOND:
            return sorted(self.finished_writes[s] - waiting)
        return [ident for ident in range(WRITE_BACK_ENTRIES) if ident not in waiting]

    def summary(self):
        kinds = ", ".join(f"{count} x {kind}" for kind, count in sorted(self.by_kind.items()))
        return f"{len(self.sent)} unexpected responses: {kinds}"
