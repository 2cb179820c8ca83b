"""Error-path helpers for the top-level tests."""

from collections import defaultdict

from llc_agents import TestbenchError, Txn, make_write
from llc_defs import BURST_INCR, LINE_BYTES, REGS, RESP_OKAY, RESP_SLVERR, pattern_line

WORD_BYTES = 8
WORDS_PER_LINE = LINE_BYTES // WORD_BYTES
WORDS_PER_BEAT = 4

IRQ_WRITE_BACK = 1 << 0
IRQ_UNCORRECTABLE = 1 << 1

UNCORR_VALID = 1 << 0
UNCORR_OVERFLOW = 1 << 1
WB_VALID = 1 << 8
WB_OVERFLOW = 1 << 9
WB_POISON = 1 << 10
WB_RESP_ERR = 1 << 11

# The slice's report delay after a memory handshake is not specified; this allowance covers it
# and the two register stages that the register section gives for the status bit.
REPORT_ALLOWANCE = 32


class WriteBack:
    def __init__(self, slice_index, ident, addr, cycle):
        self.slice = slice_index
        self.id = ident
        self.addr = addr
        self.aw_cycle = cycle
        self.beats = []
        self.b_cycle = None
        self.resp = None

    @property
    def line(self):
        return self.addr // LINE_BYTES

    @property
    def strobes(self):
        return [strb for _, _, strb, _ in self.beats]

    def word_strobed(self, word):
        beat, index = divmod(word, WORDS_PER_BEAT)
        return (self.strobes[beat] >> (WORD_BYTES * index)) & 0xFF

    def word_data(self, word):
        beat, index = divmod(word, WORDS_PER_BEAT)
        data = self.beats[beat][1]
        return (data >> (64 * index)) & ((1 << 64) - 1)

    def describe(self):
        strobes = " ".join(f"{strb:#010x}" for strb in self.strobes)
        return (f"slice {self.slice} write-back of line {self.line:#x} id {self.id} AW cycle {self.aw_cycle} "
                f"WSTRB {strobes} B cycle {self.b_cycle} resp {self.resp}")


class MemoryMonitor:
    """Rebuilds every write-back on the memory ports from the memory model's handshake events."""

    def __init__(self, env):
        self.env = env
        self.write_backs = defaultdict(list)
        self.pending_beats = defaultdict(list)
        self.reads = defaultdict(list)
        forward = env.event

        def event(name, *args):
            self._note(name, args)
            forward(name, *args)

        env.event = event

    def _note(self, name, args):
        if name == "mem_aw":
            cycle, slice_index, ident, addr = args[:4]
            self.write_backs[slice_index].append(WriteBack(slice_index, ident, addr, cycle))
            self._pair(slice_index)
        elif name == "mem_w":
            cycle, slice_index, data, strb, last = args[:5]
            self.pending_beats[slice_index].append((cycle, data, strb, last))
            self._pair(slice_index)
        elif name == "mem_b":
            cycle, slice_index, ident, resp = args[:4]
            for write in self.write_backs[slice_index]:
                if write.id == ident and write.b_cycle is None:
                    write.b_cycle = cycle
                    write.resp = resp
                    break
            else:
                raise TestbenchError(f"memory {slice_index}: B with ID {ident} and no write-back waiting")
        elif name == "mem_ar":
            cycle, slice_index, ident, addr = args[:4]
            self.reads[slice_index].append((cycle, ident, addr))

    def _pair(self, slice_index):
        """W beats follow the AW order, two beats per write-back."""
        beats = self.pending_beats[slice_index]
        for write in self.write_backs[slice_index]:
            while len(write.beats) < 2 and beats:
                write.beats.append(beats.pop(0))

    def of_line(self, slice_index, line):
        return [write for write in self.write_backs[slice_index] if write.line == line]

    def count(self):
        return sum(len(writes) for writes in self.write_backs.values())


class IrqMonitor:
    """Samples irq in every cycle and keeps its edges."""

    def __init__(self, env):
        self.env = env
        self.value = 0
        self.rises = []
        self.falls = []
        env.cycle_hooks.append(self._sample)

    def _sample(self, cycle):
        value = int(self.env.dut.irq.value)
        if value and not self.value:
            self.rises.append(cycle - 1)
        if self.value and not value:
            self.falls.append(cycle - 1)
        self.value = value

    def rises_after(self, cycle):
        return [rise for rise in self.rises if rise >= cycle]


class CommitWatch:
    """Keeps the commit records of the lines a test follows."""

    def __init__(self, env):
        self.env = env
        self.lines = set()
        self.records = defaultdict(list)
        env.commit_hooks.append(self._seen)

    def follow(self, line):
        self.lines.add(line)

    def _seen(self, record):
        if record["line"] in self.lines:
            self.records[record["line"]].append(record)

    def fills(self, line):
        return [record for record in self.records[line] if record["kind_name"] == "fill"]

    def outcomes(self, line, kind):
        """Outcomes of the line's requests of one kind, replays left out."""
        return [record["outcome_name"] for record in self.records[line]
                if record["kind_name"] == kind and record["outcome_name"] != "replay"]

    async def wait_fill(self, line, count=1, limit=3000):
        start = self.env.cycle
        while len(self.fills(line)) < count:
            if self.env.cycle - start > limit:
                raise TestbenchError(f"no fill of line {line:#x} committed within {limit} cycles")
            await self.env.cycles(1)
        return self.fills(line)[count - 1]


async def error_log(env):
    """Error-log and interrupt registers as one dictionary."""
    names = ("irq_status", "irq_enable", "err_status", "wb_err_addr_lo", "wb_err_addr_hi", "err_corr_count",
             "err_uncorr_count", "err_first_loc", "err_first_synd")
    values = {}
    for name in names:
        values[name] = await env.reg_read(REGS[name])
    values["wb_addr"] = values["wb_err_addr_lo"] | (values["wb_err_addr_hi"] & 0xFFFF) << 32
    return values


def describe_log(values):
    return (f"IRQ_STATUS {values['irq_status']:#x} ERR_STATUS {values['err_status']:#x} "
            f"WB address {values['wb_addr']:#x} corrected {values['err_corr_count']} "
            f"uncorrectable {values['err_uncorr_count']}")


async def clear_error_log(env):
    await env.reg_write(REGS["err_status"], WB_VALID | WB_OVERFLOW | UNCORR_VALID | UNCORR_OVERFLOW)
    await env.reg_write(REGS["irq_status"], IRQ_WRITE_BACK | IRQ_UNCORRECTABLE)


def expect(condition, stimulus, expected, seen):
    """Raise a failure written as a case: stimulus, expected, seen."""
    if not condition:
        raise TestbenchError(f"{stimulus}: expected {expected}, seen {seen}")


def read(addr, length=0, size=5, burst=BURST_INCR, ident=0, user=0, resp=RESP_OKAY):
    txn = Txn(False, addr, length, size, burst, id=ident, user=user)
    txn.expect_resp = resp
    return txn


def word_write(line, word, value, ident=0, user=0):
    """One 64-bit word written whole by a single 8-byte beat."""
    addr = line * LINE_BYTES + word * WORD_BYTES
    values = {addr + index: (value >> (8 * index)) & 0xFF for index in range(WORD_BYTES)}
    return make_write(addr, values, 0, 3, BURST_INCR, id=ident, user=user)


def bytes_write(line, offset, data, ident=0, user=0):
    """A few bytes inside one 32-byte beat, so it may cover part of a 64-bit word."""
    addr = line * LINE_BYTES + offset
    values = {addr + index: value for index, value in enumerate(data)}
    return make_write(addr & ~31, values, 0, 5, BURST_INCR, id=ident, user=user)


def covered_words(txn):
    words = set()
    for lanes in txn.lanes:
        for byte in lanes:
            words.add((byte % LINE_BYTES) // WORD_BYTES)
    return words


def check_beats(txn, what):
    """Every beat of a finished read carries the response the test expects."""
    expected = txn.expect_resp
    seen = [beat[2] for beat in txn.read_beats]
    expect(len(seen) == txn.length + 1 and all(resp == expected for resp in seen),
           f"{what}: {txn.describe()}", f"{txn.length + 1} beats of {resp_name(expected)}",
           " ".join(resp_name(resp) for resp in seen))


def resp_name(resp):
    return {RESP_OKAY: "OKAY", RESP_SLVERR: "SLVERR"}.get(resp, str(resp))


def memory_word(line, word):
    data = pattern_line(line)
    return int.from_bytes(data[word * WORD_BYTES:(word + 1) * WORD_BYTES], "little")


def read_words(txn):
    """64-bit words returned by a finished read, for the words it covers whole."""
    values = txn.read_bytes()
    words = {}
    for word in covered_words(txn):
        base = (txn.addr // LINE_BYTES) * LINE_BYTES + word * WORD_BYTES
        if all(base + index in values for index in range(WORD_BYTES)):
            words[word] = sum(values[base + index] << (8 * index) for index in range(WORD_BYTES))
    return words
