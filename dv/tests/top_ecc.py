"""Tag and data RAM errors at the ports."""

import cocotb
from cocotb.triggers import FallingEdge

from llc_agents import TestbenchError
from llc_defs import LINE_BYTES, REGS, RESP_OKAY, RESP_SLVERR
from llc_env import LlcEnv
from llc_errors import (
    IRQ_UNCORRECTABLE,
    IRQ_WRITE_BACK,
    WB_OVERFLOW,
    WB_POISON,
    WB_RESP_ERR,
    WB_VALID,
    WORD_BYTES,
    WORDS_PER_LINE,
    bytes_write,
    check_beats,
    expect,
    memory_word,
    read,
    read_words,
    word_write,
)
from llc_stimulus import scaled
from model_ecc import DATA_CODE, POISON_FLIP, WB_READ_SPAN, tag_code
from top_errors import ErrorBench
from top_maint import ALL, CLEAN, CLEAN_INVALIDATE, IRQ_MAINT, RANGE, Maint, empty_lines

IRQ_TAG = 1 << 3
WB_FLAGS = WB_VALID | WB_OVERFLOW | WB_POISON | WB_RESP_ERR
LOG_VALID = 1 << 0
LOG_OVERFLOW = 1 << 1

# Offsets of the error log, from the register table
LOG_REGS = {
    "irq_status": 0x030,
    "err_corr_count": 0x140,
    "err_uncorr_count": 0x144,
    "err_first_loc": 0x148,
    "err_first_synd": 0x14C,
    "err_status": 0x150,
    "tag_corr_count": 0x160,
    "tag_uncorr_count": 0x164,
    "tag_first_loc": 0x168,
    "tag_first_synd": 0x16C,
    "tag_err_status": 0x170,
}
WB_ADDR_REGS = {"wb_err_addr_lo": 0x154, "wb_err_addr_hi": 0x158}
COUNTS = ("err_corr_count", "err_uncorr_count", "tag_corr_count", "tag_uncorr_count")
OCCUPANCY = 0x1018
PART_STRIDE = 32

# A slice is idle for injection once it has shown no commit for four cycles
IDLE_CYCLES = 4
LOG_DELAY = 8


def data_syndrome(bits):
    """Syndrome of data-word code bits flipped from a clean word."""
    syndrome = 0
    for bit in bits:
        syndrome ^= DATA_CODE.columns[bit] if bit < 64 else 1 << (bit - 64)
    return syndrome


class Injector:
    """Flips bits of the behavioural tag and data RAM rows and tells the scoreboard."""

    def __init__(self, env):
        self.env = env
        self.build = env.build
        self.tag_code = tag_code(env.build.sets.bit_length() - 1)
        self.written = {}

    def _flip(self, key, row, flip):
        # A write through the simulator lands later in the time step, so a second change of the same row
        # in one cycle must start from the value written, not from the value read back.
        cycle, value = self.written.get(key, (None, None))
        if cycle != self.env.cycle:
            value = int(row.value)
        value ^= flip
        row.value = value
        self.written[key] = (self.env.cycle, value)

    def _slice(self, s):
        return self.env.dut.u_llc.g_slice[s].u_slice

    def _lookup(self, s):
        pipe = self._slice(s).u_pipe
        # Copies of older trees, which the undone-fix runs build, hold the RAMs in the pipeline itself
        try:
            return pipe.u_lookup
        except AttributeError:
            return pipe

    def tag_row(self, s, set_index, way):
        return self._lookup(s).u_tags.g_way[way].u_ram.g_array.memory[set_index]

    def data_row(self, s, set_index, way):
        return self._slice(s).u_data.g_way[way].u_ram.g_array.memory[set_index]

    def tag_syndrome(self, bits):
        width = self.tag_code.data_width
        syndrome = 0
        for bit in bits:
            syndrome ^= self.tag_code.columns[bit] if bit < width else 1 << (bit - width)
        return syndrome

    def tag(self, s, set_index, way, bits):
        flip = sum(1 << bit for bit in bits)
        self._flip(("tag", s, set_index, way), self.tag_row(s, set_index, way), flip)
        if self.env.scoreboard is not None:
            self.env.scoreboard.ram_error(self.env.cycle, s, "tag", set_index, way, flip)
        self.env.log.info("cycle %d: tag bits %s flipped in slice %d set %d way %d", self.env.cycle, bits, s,
                          set_index, way)

    def data(self, s, set_index, way, word, bits):
        flip = sum(1 << bit for bit in bits)
        self._flip(("data", s, set_index, way), self.data_row(s, set_index, way), flip << (72 * word))
        if self.env.scoreboard is not None:
            self.env.scoreboard.ram_error(self.env.cycle, s, "data", set_index, way, flip, word=word)
        self.env.log.info("cycle %d: data bits %s of word %d flipped in slice %d set %d way %d", self.env.cycle,
                          bits, word, s, set_index, way)

    def state_row(self, s, set_index):
        return self._lookup(s).u_state.u_ram.g_array.memory[set_index]

    def state(self, s, set_index, way, flip):
        """Flip state bits of one way: bit 8 valid, 7 dirty, 6 pending, 5:4 cost, 3:0 partition."""
        self._flip(("state", s, set_index), self.state_row(s, set_index), flip << (9 * way))
        if self.env.scoreboard is not None:
            self.env.scoreboard.ram_error(self.env.cycle, s, "state", set_index, way, flip)
        self.env.log.info("cycle %d: state bits %#05x of way %d flipped in slice %d set %d", self.env.cycle, flip, way,
                          s, set_index)

    def stored_tag(self, s, set_index, way):
        return int(self.tag_row(s, set_index, way).value)

    def stored_word(self, s, set_index, way, word):
        return (int(self.data_row(s, set_index, way).value) >> (72 * word)) & ((1 << 72) - 1)


class EccBench(ErrorBench):
    def __init__(self, env, seed_salt):
        super().__init__(env, seed_salt)
        self.ram = Injector(env)
        self.expected = dict.fromkeys(COUNTS, 0)
        self.next_set = 1

    def fresh_set(self):
        """Sets in turn, so that directed cases never share a set or evict each other."""
        self.next_set = (self.next_set + 1) % self.env.build.sets
        return self.next_set

    async def idle(self, limit=20000):
        """Wait until every request is answered, every miss filled and no slice has committed lately."""
        env = self.env
        await env.drain()
        start = env.cycle
        while env.pending_fills or (env.commits and env.cycle - env.commits[-1]["cycle"] <= IDLE_CYCLES + 1):
            if env.cycle - start > limit:
                raise TestbenchError(f"slices not idle after {limit} cycles: fills {sorted(env.pending_fills)}")
            await env.cycles(1)

    async def resident(self, s, set_index=None, dirty=False, ident=1):
        """A line brought in by a full-line read (clean) or write (dirty); returns line, way and words."""
        set_index = self.fresh_set() if set_index is None else set_index
        line = self.line(s, set_index)
        if dirty:
            txn = self.stim.full_line_write(line, ident=ident)
            written = txn.written_bytes()
            words = {word: sum(written[line * LINE_BYTES + word * WORD_BYTES + index] << (8 * index)
                               for index in range(WORD_BYTES)) for word in range(WORDS_PER_LINE)}
        else:
            txn = self.stim.full_line_read(line, ident=ident)
            words = {word: memory_word(line, word) for word in range(WORDS_PER_LINE)}
        self.env.send(0, txn)
        fill = await self.watch.wait_fill(line, count=len(self.watch.fills(line)) + 1)
        await self.idle()
        self.check_stored(s, line, fill["way"], words)
        return line, fill["way"], words

    def check_stored(self, s, line, way, words):
        """The stored tag and words hold the code the specification defines."""
        set_index = line % self.env.build.sets
        tag = self.ram.stored_tag(s, set_index, way)
        wanted = self.ram.tag_code.code(line >> (self.env.build.sets.bit_length() - 1))
        expect(tag == wanted, f"tag RAM row of line {line:#x} in slice {s} set {set_index} way {way}",
               f"{wanted:#x}", f"{tag:#x}")
        for word, value in words.items():
            stored = self.ram.stored_word(s, set_index, way, word)
            expect(stored == DATA_CODE.code(value), f"data RAM word {word} of line {line:#x}",
                   f"{DATA_CODE.code(value):#x}", f"{stored:#x}")

    async def log(self):
        values = {}
        for name, addr in list(LOG_REGS.items()) + list(WB_ADDR_REGS.items()):
            values[name] = await self.env.reg_read(addr)
        return values

    async def check_log(self, what, first=None, tag_first=None, data_status=None, tag_status=None):
        """Compare the log with the test's own counts and the reference model's prediction."""
        env = self.env
        await self.idle()
        await env.cycles(LOG_DELAY)
        values = await self.log()
        seen = {name: values[name] for name in COUNTS}
        expect(seen == self.expected, f"{what}: error counts", self.expected, seen)
        if first is not None:
            expect((values["err_first_loc"], values["err_first_synd"]) == first, f"{what}: ERR_FIRST_LOC, SYND",
                   f"{first[0]:#x}, {first[1]:#x}", f"{values['err_first_loc']:#x}, {values['err_first_synd']:#x}")
        if tag_first is not None:
            expect((values["tag_first_loc"], values["tag_first_synd"]) == tag_first, f"{what}: TAG_FIRST_LOC, SYND",
                   f"{tag_first[0]:#x}, {tag_first[1]:#x}",
                   f"{values['tag_first_loc']:#x}, {values['tag_first_synd']:#x}")
        if data_status is not None:
            expect(values["err_status"] & 0x3 == data_status, f"{what}: ERR_STATUS bits 1:0", data_status,
                   values["err_status"] & 0x3)
        if tag_status is not None:
            expect(values["tag_err_status"] & 0x3 == tag_status, f"{what}: TAG_ERR_STATUS", tag_status,
                   values["tag_err_status"])
        if env.scoreboard is not None:
            values["model"] = self.compare_model(what, values)
        return values

    def compare_model(self, what, values):
        model = self.env.scoreboard.expected_error_log(self.env.cycle)
        for name in COUNTS + ("err_status", "tag_err_status"):
            seen = values[name] & 0x3 if name.endswith("status") else values[name]
            expect(seen == model[name], f"{what}: {name.upper()} against the reference model", model[name], seen)
        for name in ("err_first_loc", "err_first_synd", "tag_first_loc", "tag_first_synd"):
            if model[name] is not None:
                expect(values[name] == model[name], f"{what}: {name.upper()} against the reference model",
                       f"{model[name]:#x}", f"{values[name]:#x}")
        causes = IRQ_UNCORRECTABLE | IRQ_TAG
        expect(values["irq_status"] & causes == model["irq_ecc"] & causes,
               f"{what}: IRQ_STATUS bits 1 and 3 against the reference model", f"{model['irq_ecc'] & causes:#x}",
               f"{values['irq_status'] & causes:#x}")

        # Compare the write-back fields where the model can tell
        address = values["wb_err_addr_lo"] | (values["wb_err_addr_hi"] & 0xFFFF) << 32
        for name, seen in (("wb_status", values["err_status"] & WB_FLAGS), ("wb_addr", address),
                           ("irq_write_back", values["irq_status"] & IRQ_WRITE_BACK)):
            if model[name] is not None:
                expect(seen == model[name], f"{what}: {name.upper()} against the reference model",
                       f"{model[name]:#x}", f"{seen:#x}")
        return model

    async def clear(self):
        """Clear the counts, both captures and the interrupt causes."""
        env = self.env
        for name in COUNTS:
            assert not await env.reg_write(LOG_REGS[name], 0)
            self.expected[name] = 0
        assert not await env.reg_write(LOG_REGS["err_status"], LOG_VALID | LOG_OVERFLOW | 0x300)
        assert not await env.reg_write(LOG_REGS["tag_err_status"], LOG_VALID | LOG_OVERFLOW)
        assert not await env.reg_write(LOG_REGS["irq_status"], 0xF)
        self.last_clear = env.cycle

    async def occupancy(self, part=0):
        await self.env.cycles(16)
        return await self.env.reg_read(OCCUPANCY + PART_STRIDE * part)

    def outcomes(self, line, kind="read", replays=True):
        return [record["outcome_name"] for record in self.watch.records[line]
                if record["kind_name"] == kind and (replays or record["outcome_name"] != "replay")]

    def forget_writes(self, line, words=range(WORDS_PER_LINE)):
        """Let the flat memory check expect memory's own bytes for words whose writes were lost."""
        for word in words:
            for index in range(WORD_BYTES):
                self.env.shadow.bytes.pop(line * LINE_BYTES + word * WORD_BYTES + index, None)


async def setup(dut, seed_salt, watchdog=6000, scoreboard=True):
    env = LlcEnv(dut, scoreboard=scoreboard)
    env.watchdog_cycles = watchdog
    await env.start()
    bench = EccBench(env, seed_salt)
    values = await bench.log()
    expect(all(values[name] == 0 for name in LOG_REGS), "error log after reset", "every register 0",
           {name: hex(value) for name, value in values.items() if value})
    return env, bench


def slices_to_test(env):
    return sorted({0, env.slices - 1})


def single_bits(rng, width):
    return [rng.randrange(width)]


def double_bits(rng, width):
    return sorted(rng.sample(range(width), 2))


@cocotb.test()
async def tag_errors_are_corrected_or_drop_the_way(dut):
    env, bench = await setup(dut, 301)
    rng = bench.rng
    width = bench.ram.tag_code.width
    assert not await env.reg_write(REGS["irq_enable"], IRQ_TAG)
    for s in slices_to_test(env):
        set_index = bench.fresh_set()
        clean, clean_way, clean_words = await bench.resident(s, set_index)
        dirty, dirty_way, dirty_words = await bench.resident(s, set_index, dirty=True)
        occupancy = await bench.occupancy()

        # Correct a single-bit tag error once
        for bits in ([0], [width - 1], single_bits(rng, width)):
            bench.ram.tag(s, set_index, clean_way, bits)
            first = read(clean * LINE_BYTES, 1, 5, ident=2)
            await bench.send_all([(1, first)])
            await bench.idle()
            again = read(clean * LINE_BYTES, 1, 5, ident=2)
            await bench.send_all([(2, again)])
            outcomes = bench.outcomes(clean)[-3:]
            expect(outcomes == ["replay", "hit", "hit"], f"reads of line {clean:#x} after tag bits {bits}",
                   "replay, hit, then a hit without replay", outcomes)
            expect(read_words(first) == clean_words, "data after a tag correction", clean_words, read_words(first))
            bench.check_stored(s, clean, clean_way, {})
            bench.expected["tag_corr_count"] += 1
            await bench.check_log(f"single-bit tag error {bits} in slice {s}", tag_status=0)
        env.log.info("slice %d: three single-bit tag errors corrected once each", s)

        # Drop a dirty way on a double-bit tag error, found by a hit on the other line of the set
        bits = double_bits(rng, width)
        bench.ram.tag(s, set_index, dirty_way, bits)
        await bench.send_all([(3, read(clean * LINE_BYTES + 8, 0, 3, ident=3))])
        expect(bench.outcomes(clean)[-2:] == ["replay", "hit"], f"read of line {clean:#x} beside a bad tag",
               "replay then hit", bench.outcomes(clean)[-2:])
        bench.expected["tag_uncorr_count"] += 1
        location = set_index | dirty_way << 16 | s << 24 | 1 << 28
        syndrome = bench.ram.tag_syndrome(bits)
        values = await bench.check_log(f"double-bit tag error {bits} on dirty line {dirty:#x}", tag_first=(
            location, syndrome), tag_status=LOG_VALID)
        expect(values["irq_status"] & IRQ_TAG and bench.irq.value, "IRQ_STATUS bit 3 and irq", "set and high",
               f"{values['irq_status']:#x}, irq {bench.irq.value}")
        lost = await bench.occupancy()
        expect(lost == occupancy - 1, "OCCUPANCY of partition 0 after the drop", occupancy - 1, lost)

        # The dirty data is gone: a read misses to memory and no write-back ever leaves
        bench.forget_writes(dirty)
        reload = read(dirty * LINE_BYTES, 1, 5, ident=4)
        await bench.send_all([(0, reload)])
        words = read_words(reload)
        memory = {word: memory_word(dirty, word) for word in range(WORDS_PER_LINE)}
        expect(words == memory, f"read of dropped line {dirty:#x}", "memory's own words", words)
        expect(words != dirty_words, f"read of dropped line {dirty:#x}", "not the lost written words", words)
        expect(not bench.memory.of_line(s, dirty), f"write-back of dropped line {dirty:#x}", "none",
               [write.describe() for write in bench.memory.of_line(s, dirty)])
        expect(bench.outcomes(dirty)[-1:] == ["miss"], f"read of dropped line {dirty:#x}", "a miss",
               bench.outcomes(dirty))
        await bench.check_log("no further report after the drop")

        # A clean drop is logged without the dirty bit and overflows the capture
        bits = double_bits(rng, width)
        bench.ram.tag(s, set_index, clean_way, bits)
        await bench.send_all([(1, read(dirty * LINE_BYTES, 0, 5, ident=5))])
        bench.expected["tag_uncorr_count"] += 1
        await bench.check_log("double-bit tag error on a clean line", tag_first=(location, syndrome),
                              tag_status=LOG_VALID | LOG_OVERFLOW)
        await bench.clear()

        # Two ways in error take one replay each, lowest way first
        third, third_way, _ = await bench.resident(s, set_index, ident=6)
        dirty_way = bench.watch.fills(dirty)[-1]["way"]
        ways = sorted([dirty_way, third_way])
        bench.ram.tag(s, set_index, ways[1], double_bits(rng, width))
        bench.ram.tag(s, set_index, ways[0], single_bits(rng, width))
        probe = bench.line(s, set_index)
        await bench.send_all([(2, read(probe * LINE_BYTES, 0, 5, ident=7))])
        expect(bench.outcomes(probe)[:3] == ["replay", "replay", "miss"], f"miss to set {set_index} with two bad tags",
               "two replays then the miss", bench.outcomes(probe))
        bench.expected["tag_corr_count"] += 1
        bench.expected["tag_uncorr_count"] += 1
        await bench.check_log("two tags in error in one set", tag_status=LOG_VALID)
        await bench.clear()

        # Four ops of the set arrive together: each tag error counts once and drops its way once
        for bits in (single_bits(rng, width), double_bits(rng, width)):
            line, way, _ = await bench.resident(s, ident=8)
            occupancy = await bench.occupancy()
            bench.ram.tag(s, line % env.build.sets, way, bits)
            others = [bench.line(s, line % env.build.sets) for _ in range(3)]
            burst = [(0, read(line * LINE_BYTES, 0, 5, ident=9))]
            burst += [(port, read(other * LINE_BYTES, 0, 5, ident=9)) for port, other in enumerate(others, start=1)]
            await bench.send_all(burst)
            double = len(bits) == 2
            if double:
                bench.forget_writes(line)
            bench.expected["tag_uncorr_count" if double else "tag_corr_count"] += 1
            replays = sum(bench.outcomes(other).count("replay") for other in [line] + others)
            env.log.info("tag bits %s met by four ops in one cycle: %d replays", bits, replays)
            await bench.check_log(f"tag bits {bits} met by four ops at once",
                                  tag_status=LOG_VALID if double else 0)
            after = await bench.occupancy()
            added = sum(1 for other in others if "miss" in bench.outcomes(other)) + (double and "miss" in
                                                                                     bench.outcomes(line))
            expect(after == occupancy + added - double, "OCCUPANCY after four ops meet one bad tag",
                   occupancy + added - double, after)
            await bench.clear()
        env.log.info("slice %d: dirty and clean drops logged, occupancy given back, one replay per bad way", s)
    await env.drain_memory()
    env.finish()


@cocotb.test()
async def corrected_tag_replays_its_op_once(dut):
    env, bench = await setup(dut, 307)
    rng = bench.rng
    width = bench.ram.tag_code.width
    for s in slices_to_test(env):
        set_index = bench.fresh_set()
        line, way, _ = await bench.resident(s, set_index)
        for index in range(4):
            write = index % 2 == 1
            kind = "write" if write else "read"

            # One op meets one correctable tag in an idle slice
            bench.ram.tag(s, set_index, way, single_bits(rng, width))
            before = len(bench.outcomes(line, kind))
            if write:
                txn = word_write(line, rng.randrange(WORDS_PER_LINE), rng.getrandbits(64), ident=3)
            else:
                txn = read(line * LINE_BYTES, 1, 5, ident=3)
            await bench.send_all([(index % 4, txn)])
            await bench.idle()

            # The tag is written once before the op wakes, so it replays once and then hits
            outcomes = bench.outcomes(line, kind)[before:]
            expect(outcomes == ["replay", "hit"], f"{kind} of line {line:#x} meeting a correctable tag",
                   "one replay, then a hit", outcomes)
            bench.check_stored(s, line, way, {})
            bench.expected["tag_corr_count"] += 1
            await bench.check_log(f"correctable tag met by a {kind} in slice {s}", tag_status=0)
        env.log.info("slice %d: every op that met a correctable tag replayed once", s)
    await env.drain_memory()
    env.finish()


@cocotb.test()
async def corrected_tag_replays_once_beside_fills(dut):
    env, bench = await setup(dut, 309)
    rng = bench.rng
    width = bench.ram.tag_code.width
    latency = 20
    for mem in env.mems:
        mem.read_latency = latency
        mem.read_jitter = 0
    s = env.slices - 1
    set_index = bench.fresh_set()
    line, way, _ = await bench.resident(s, set_index)
    others = [index for index in range(env.build.sets) if index != set_index]

    # Sweep the read over the fills of three misses, so that the tag fix meets a fill's tag write
    delays = range(latency - 12, latency + 28)
    for delay in delays:
        bench.ram.tag(s, set_index, way, single_bits(rng, width))
        before = len(bench.outcomes(line))
        misses = [bench.line(s, others[(3 * delay + index) % len(others)]) for index in range(3)]
        for port, miss in enumerate(misses):
            env.send(port, read(miss * LINE_BYTES, 0, 5, ident=4))
        await env.cycles(delay)
        probe = read(line * LINE_BYTES, 1, 5, ident=5)
        await bench.send_all([(3, probe)])
        await bench.idle()
        outcomes = bench.outcomes(line)[before:]
        expect(outcomes == ["replay", "hit"], f"read of line {line:#x} sent {delay} cycles after three misses",
               "one replay, then a hit", outcomes)
        bench.expected["tag_corr_count"] += 1
    bench.check_stored(s, line, way, {})
    await bench.check_log(f"correctable tags met beside fills in slice {s}", tag_status=0)
    env.log.info("slice %d: %d reads met a correctable tag beside fills and replayed once each", s, len(delays))
    await env.drain_memory()
    env.finish()


async def data_case(bench, s, word, bits, path, delay=0):
    """One data error met by one path, with the counts it adds to the expected log."""
    env = bench.env
    rng = bench.rng
    double = len(bits) == 2
    line, way, words = await bench.resident(s)
    set_index = line % env.build.sets
    base = line * LINE_BYTES
    bench.ram.data(s, set_index, way, word, bits)
    other = (word + 4) % WORDS_PER_LINE
    bad = RESP_SLVERR if double else RESP_OKAY
    count = "err_uncorr_count" if double else "err_corr_count"

    if path == "read":
        # Read the whole line, the word alone and a word of the other beat
        reads = [(0, read(base, 1, 5, ident=1, resp=bad)),
                 (1, read(base + word * WORD_BYTES, 0, 3, ident=2, resp=bad)),
                 (2, read(base + other * WORD_BYTES, 0, 3, ident=3))]
        await bench.send_all(reads)
        if not double:
            expect(read_words(reads[0][1]) == words, f"line {line:#x} with word {word} corrected", words,
                   read_words(reads[0][1]))
        bench.expected[count] += 3

    elif path in ("partial_same", "partial_other"):
        # A self-fill writes two bytes of one word and reads the line once
        target = word if path == "partial_same" else other
        data = [rng.randrange(256) for _ in range(2)]
        await bench.send_all([(1, bytes_write(line, target * WORD_BYTES + 3, data, ident=4))])
        expect(bench.outcomes(line, "write", replays=False) == ["self_fill"],
               f"two-byte write to line {line:#x}", "a self-fill", bench.outcomes(line, "write"))
        await bench.idle()
        bench.expected[count] += 1
        value = words[target] & ~(0xFFFF << 24) | (data[0] | data[1] << 8) << 24
        stored = bench.ram.stored_word(s, set_index, way, word)
        if path == "partial_same" and double:
            # The poisoned word's data bits are not specified, only its check pattern
            _, syndrome, _ = DATA_CODE.decode(stored)
            expect(syndrome == POISON_FLIP, f"poisoned word {word} after the self-fill", "syndrome 0x03",
                   f"{syndrome:#04x} in {stored:#x}")
        elif path == "partial_same":
            # The corrected word is written again with the write's bytes
            expect(stored == DATA_CODE.code(value), f"word {word} after the self-fill",
                   f"{DATA_CODE.code(value):#x}", f"{stored:#x}")
        else:
            # The other word keeps its stored code, error included
            flipped = DATA_CODE.code(words[word]) ^ sum(1 << bit for bit in bits)
            expect(stored == flipped, f"untouched word {word} after a self-fill of word {other}",
                   f"{flipped:#x} (not re-encoded)", f"{stored:#x}")
        after = [(2, read(base + word * WORD_BYTES, 0, 3, ident=5, resp=bad)),
                 (3, read(base + target * WORD_BYTES + 3, 0, 1, ident=6, resp=bad if target == word else RESP_OKAY))]
        await bench.send_all(after)
        if not double and target != word:
            expect(read_words(after[0][1]).get(word) == words[word], f"word {word} after the self-fill",
                   f"{words[word]:#x}", read_words(after[0][1]))
        if path == "partial_same":
            # A corrected word was rewritten clean; a poisoned one reads as uncorrectable
            bench.expected["err_uncorr_count"] += 2 if double else 0
        else:
            bench.expected[count] += 2

    elif path == "full_write":
        # A full-line write hit writes every word and reads none
        txn = bench.stim.full_line_write(line, ident=7)
        await bench.send_all([(1, txn)])
        expect(bench.outcomes(line, "write", replays=False) == ["hit"], f"full-line write to line {line:#x}", "a hit",
               bench.outcomes(line, "write"))
        await bench.send_all([(2, read(base, 1, 5, ident=8))])

    elif path == "merge":
        # A read and a write merge into the self-fill's miss entry and see the corrected or poisoned word
        env.send(1, bytes_write(line, other * WORD_BYTES + 1, [rng.randrange(256)], ident=9))
        await env.cycles(delay)
        target = read(base + word * WORD_BYTES, 0, 3, ident=10, resp=bad)
        merged = word_write(line, (other + 1) % WORDS_PER_LINE, rng.randrange(1 << 64), ident=11)
        env.send(2, target)
        env.send(3, merged)
        await env.drain()
        check_beats(target, "read beside a self-fill")
        outcome = bench.outcomes(line, "read", replays=False)[-1]
        env.log.info("read of word %d sent %d cycles after the partial write: %s", word, delay, outcome)
        bench.expected[count] += 1 + (outcome == "hit")
        await bench.idle()
        await bench.send_all([(0, read(base + word * WORD_BYTES, 0, 3, ident=12, resp=bad))])
        bench.expected[count] += 1
        await retire(bench, line)
        return outcome
    else:
        raise TestbenchError(f"unknown path {path}")
    await retire(bench, line)
    return path


async def retire(bench, line):
    """Write the whole line, so that its later eviction finds no error and no poison."""
    await bench.send_all([(3, bench.stim.full_line_write(line, ident=13))])


@cocotb.test()
async def data_errors_on_every_word_and_path(dut):
    env, bench = await setup(dut, 303)
    rng = bench.rng
    assert not await env.reg_write(REGS["irq_enable"], IRQ_UNCORRECTABLE)
    paths = ["read", "partial_same", "partial_other", "full_write", "merge"]
    merges = dict.fromkeys(paths, 0)
    merge_delay = 0
    for s in slices_to_test(env):
        for word in range(WORDS_PER_LINE):
            for bits in (single_bits(rng, 72), double_bits(rng, 72)):
                for path in paths:
                    # Sweep the read behind the partial write until it merges into the self-fill
                    for attempt in range(16):
                        delay = (merge_delay + attempt) % 16
                        outcome = await data_case(bench, s, word, bits, path, delay)
                        await bench.check_log(f"slice {s} word {word} bits {bits} {path}")
                        merges[path] += outcome == "merge"
                        if path != "merge" or outcome == "merge":
                            merge_delay = delay
                            break
        values = await bench.log()
        expect(values["err_status"] & LOG_VALID and values["irq_status"] & IRQ_UNCORRECTABLE and bench.irq.value,
               f"slice {s}: uncorrectable words", "ERR_STATUS valid, IRQ_STATUS bit 1, irq high", values)
        await bench.clear()
        env.log.info("slice %d: single and double errors in every word by %s", s, ", ".join(paths))
    expect(merges["merge"], "reads sent behind a self-fill", "at least one merge", "none merged")
    env.finish()


@cocotb.test()
async def data_errors_on_write_back_and_buffer_reads(dut):
    env, bench = await setup(dut, 305)
    rng = bench.rng
    assert not await env.reg_write(REGS["irq_enable"], IRQ_UNCORRECTABLE | IRQ_WRITE_BACK)
    for s in slices_to_test(env):
        for word in range(WORDS_PER_LINE):
            for bits in (single_bits(rng, 72), double_bits(rng, 72)):
                for buffered in (False, True):
                    double = len(bits) == 2
                    line, way, words = await bench.resident(s, dirty=True)
                    base = line * LINE_BYTES
                    bench.ram.data(s, line % env.build.sets, way, word, bits)
                    if buffered:
                        env.mems[s].stall_writes_until = env.cycle + 600
                    evict_cycle = await bench.evict(s, line, ident=word + 1)
                    bench.expected["err_uncorr_count" if double else "err_corr_count"] += 1

                    # Read the line from the write-back buffer while memory refuses the write
                    if buffered:
                        bad = RESP_SLVERR if double else RESP_OKAY
                        reads = [(1, read(base + word * WORD_BYTES, 0, 3, ident=2, resp=bad)),
                                 (2, read(base, 1, 5, ident=2, resp=bad)),
                                 (3, read(base + ((word + 4) % 8) * WORD_BYTES, 0, 3, ident=3))]
                        await bench.send_all(reads)
                        sources = [record["src_name"] for record in bench.watch.records[line]
                                   if record["outcome_name"] == "miss"]
                        expect(sources[-1:] == ["wbuf"], f"miss on line {line:#x} in the buffer", "src wbuf", sources)
                        if not double:
                            expect(read_words(reads[1][1]) == words, "buffer read of a corrected line", words,
                                   read_words(reads[1][1]))

                        # A read that hits after the refill finds the word stored poisoned
                        hits = [record for record in bench.watch.records[line] if record["cycle"] > evict_cycle
                                and record["kind_name"] == "read" and record["outcome_name"] == "hit"]
                        if double:
                            bench.expected["err_uncorr_count"] += len(hits)
                        while env.cycle < env.mems[s].stall_writes_until:
                            await env.cycles(1)

                    # The write-back carries the corrected word, or leaves a poisoned one to memory
                    await env.drain_memory()
                    write = bench.write_back(s, line)
                    poisoned = {word} if double else set()
                    bench.check_strobes(write, poisoned, words)
                    if double:
                        bench.forget_writes(line, [word])
                        values = await bench.log()
                        expect(values["err_status"] & (WB_VALID | WB_POISON) == WB_VALID | WB_POISON
                               and values["irq_status"] & IRQ_WRITE_BACK, "log after a poisoned write-back",
                               "WB_VALID, WB_POISON and IRQ_STATUS bit 0", values)
                    await bench.check_log(f"slice {s} word {word} bits {bits} write-back"
                                          + (" through the buffer" if buffered else ""))
                    await bench.clear()
        env.log.info("slice %d: write-backs and buffer reads of every word with single and double errors", s)
    env.finish()


def first_commit(bench, line, after):
    records = [record for record in bench.watch.records[line]
               if record["cycle"] > after and record["kind_name"] in ("read", "write")]
    if not records:
        raise TestbenchError(f"no commit of line {line:#x} after cycle {after}")
    return records[0]["cycle"]


@cocotb.test()
async def tag_and_data_errors_in_one_cycle(dut):
    env, bench = await setup(dut, 307)
    rng = bench.rng
    width = bench.ram.tag_code.width
    pairs = [(0, 0)] + ([(0, env.slices - 1), (env.slices - 1, 0)] if env.slices > 1 else [])
    for data_slice, tag_slice in pairs:
        together = 0
        for offset in range(7):
            data_line, data_way, _ = await bench.resident(data_slice)
            tag_line, tag_way, _ = await bench.resident(tag_slice)
            word = rng.randrange(WORDS_PER_LINE)
            data_bits, tag_bits = double_bits(rng, 72), double_bits(rng, width)
            bench.ram.data(data_slice, data_line % env.build.sets, data_way, word, data_bits)
            bench.ram.tag(tag_slice, tag_line % env.build.sets, tag_way, tag_bits)

            # Send the data read, then the op that finds the tag a few cycles later
            start = env.cycle
            env.send(0, read(data_line * LINE_BYTES, 0, 5, ident=1, resp=RESP_SLVERR if word < 4 else RESP_OKAY))
            await env.cycles(offset)
            env.send(1, read(tag_line * LINE_BYTES + 32, 0, 5, ident=2))
            await env.drain()
            data_report = first_commit(bench, data_line, start) + 3
            tag_report = first_commit(bench, tag_line, start) + 1
            together += data_report == tag_report
            env.log.info("slices %d and %d, offset %d: data reported in cycle %d, tag in cycle %d", data_slice,
                         tag_slice, offset, data_report, tag_report)

            # Each kind fills its own capture, and neither overflows
            bench.forget_writes(tag_line)
            bench.expected["err_uncorr_count"] += 1
            bench.expected["tag_uncorr_count"] += 1
            data_location = data_line % env.build.sets | data_way << 16 | word << 20 | data_slice << 24
            tag_location = tag_line % env.build.sets | tag_way << 16 | tag_slice << 24
            await bench.check_log(f"tag and data errors {offset} cycles apart",
                                  first=(data_location, data_syndrome(data_bits)),
                                  tag_first=(tag_location, bench.ram.tag_syndrome(tag_bits)),
                                  data_status=LOG_VALID, tag_status=LOG_VALID)
            await bench.clear()
        expect(together, f"data error in slice {data_slice} and tag error in slice {tag_slice}",
               "at least one sweep step with both reported in one cycle", "none")
    env.finish()


@cocotb.test()
async def errors_in_two_slices_in_one_cycle(dut):
    env, bench = await setup(dut, 309)
    rng = bench.rng
    width = bench.ram.tag_code.width
    if env.slices < 2:
        # One slice: two uncorrectable words of one read stand in for two reports in one cycle
        line, way, _ = await bench.resident(0)
        for word in (5, 2):
            bench.ram.data(0, line % env.build.sets, way, word, double_bits(rng, 72))
        await bench.send_all([(0, read(line * LINE_BYTES, 1, 5, ident=1, resp=RESP_SLVERR))])
        bench.expected["err_uncorr_count"] += 2
        values = await bench.check_log("two uncorrectable words in one read", data_status=LOG_VALID | LOG_OVERFLOW)
        expect(values["err_first_loc"] >> 20 & 0x7 == 2, "ERR_FIRST_LOC word", 2, values["err_first_loc"] >> 20 & 7)
        env.log.info("build has one slice: two words of one read stand in for two slices")
        env.finish()
        return

    low, high = 0, env.slices - 1
    for kind in ("data", "tag"):
        together = 0
        for attempt in range(4):
            lines = {}
            for s in (high, low):
                line, way, _ = await bench.resident(s)
                set_index = line % env.build.sets
                if kind == "data":
                    word = rng.randrange(WORDS_PER_LINE)
                    bits = double_bits(rng, 72)
                    bench.ram.data(s, set_index, way, word, bits)
                    location = set_index | way << 16 | word << 20 | s << 24
                    syndrome = data_syndrome(bits)
                else:
                    bits = double_bits(rng, width)
                    bench.ram.tag(s, set_index, way, bits)
                    location = set_index | way << 16 | s << 24
                    syndrome = bench.ram.tag_syndrome(bits)
                    bench.forget_writes(line)
                lines[s] = (line, location, syndrome)

            # Send both reads in one cycle, the higher slice's first in port order
            start = env.cycle
            env.send(0, read(lines[high][0] * LINE_BYTES, 1, 5, ident=1,
                             resp=RESP_SLVERR if kind == "data" else RESP_OKAY))
            env.send(1, read(lines[low][0] * LINE_BYTES, 1, 5, ident=1,
                             resp=RESP_SLVERR if kind == "data" else RESP_OKAY))
            await env.drain()
            delay = 3 if kind == "data" else 1
            reports = {s: first_commit(bench, lines[s][0], start) + delay for s in (low, high)}
            together += reports[low] == reports[high]
            captured = min((low, high), key=lambda s: (reports[s], s))
            env.log.info("%s errors in slices %d and %d reported in cycles %d and %d", kind, low, high,
                         reports[low], reports[high])

            # Both are counted; the earlier or lower slice is captured and the other overflows
            counts = "err_uncorr_count" if kind == "data" else "tag_uncorr_count"
            bench.expected[counts] += 2
            first = lines[captured][1:]
            await bench.check_log(f"{kind} errors in slices {low} and {high}",
                                  first=first if kind == "data" else None,
                                  tag_first=first if kind == "tag" else None,
                                  data_status=LOG_VALID | LOG_OVERFLOW if kind == "data" else 0,
                                  tag_status=LOG_VALID | LOG_OVERFLOW if kind == "tag" else 0)
            await bench.clear()
        expect(together, f"{kind} errors in two slices", "reports in one cycle at least once", "never together")
    env.finish()


@cocotb.test()
async def overflow_is_exact(dut):
    env, bench = await setup(dut, 311)
    rng = bench.rng
    width = bench.ram.tag_code.width
    s = env.slices - 1

    async def bad_read(words, single=()):
        """Read a line with uncorrectable and corrected words; returns the capture of its lowest bad word."""
        line, way, _ = await bench.resident(s)
        set_index = line % env.build.sets
        syndromes = {}
        for word in words:
            bits = double_bits(rng, 72)
            bench.ram.data(s, set_index, way, word, bits)
            syndromes[word] = data_syndrome(bits)
        for word in single:
            bench.ram.data(s, set_index, way, word, single_bits(rng, 72))
        resp = RESP_SLVERR if words else RESP_OKAY
        await bench.send_all([(2, read(line * LINE_BYTES, 1, 5, ident=3, resp=resp))])
        bench.expected["err_uncorr_count"] += len(words)
        bench.expected["err_corr_count"] += len(single)
        if not words:
            return None
        return set_index | way << 16 | min(words) << 20 | s << 24, syndromes[min(words)]

    # Data: one error, corrected ones, one while valid, valid cleared alone, two in one read
    first = await bad_read([4])
    await bench.check_log("one uncorrectable word", first=first, data_status=LOG_VALID)
    await bad_read([], single=[0, 7])
    await bench.check_log("corrected words after a capture", first=first, data_status=LOG_VALID)
    await bad_read([1])
    await bench.check_log("uncorrectable word while valid", first=first, data_status=LOG_VALID | LOG_OVERFLOW)
    assert not await env.reg_write(LOG_REGS["err_status"], LOG_VALID)
    first = await bad_read([6])
    await bench.check_log("capture after clearing valid alone", first=first, data_status=LOG_VALID | LOG_OVERFLOW)
    assert not await env.reg_write(LOG_REGS["err_status"], LOG_VALID | LOG_OVERFLOW)
    await bench.check_log("log cleared", data_status=0)
    first = await bad_read([7, 3])
    await bench.check_log("two uncorrectable words in one read", first=first, data_status=LOG_VALID | LOG_OVERFLOW)
    assert not await env.reg_write(LOG_REGS["err_status"], LOG_VALID | LOG_OVERFLOW)
    first = await bad_read([2])
    await bench.check_log("one word after clearing both bits", first=first, data_status=LOG_VALID)

    # Tags: a drop, a correction, a second drop while valid
    async def bad_tag(bits):
        line, way, _ = await bench.resident(s)
        bench.ram.tag(s, line % env.build.sets, way, bits)
        bench.forget_writes(line)
        await bench.send_all([(3, read(line * LINE_BYTES, 0, 3, ident=4))])
        bench.expected["tag_uncorr_count" if len(bits) == 2 else "tag_corr_count"] += 1

    await bad_tag(double_bits(rng, width))
    await bench.check_log("one uncorrectable tag", tag_status=LOG_VALID)
    await bad_tag(single_bits(rng, width))
    await bench.check_log("a corrected tag after a capture", tag_status=LOG_VALID)
    await bad_tag(double_bits(rng, width))
    await bench.check_log("uncorrectable tag while valid", tag_status=LOG_VALID | LOG_OVERFLOW)
    assert not await env.reg_write(LOG_REGS["tag_err_status"], LOG_VALID | LOG_OVERFLOW)
    await bad_tag(double_bits(rng, width))
    await bench.check_log("one tag after clearing", tag_status=LOG_VALID)
    env.finish()


class StuckTagBit:
    """Holds one bit of a tag row at a value by writing it back after every write of the row."""

    def __init__(self, bench, s, set_index, way, bit, value):
        self.bench = bench
        self.row = bench.ram.tag_row(s, set_index, way)
        self.bit = bit
        self.value = value
        self.restores = 0
        self.running = True
        self.task = cocotb.start_soon(self._hold())

    async def _hold(self):
        clk = self.bench.env.dut.clk
        while self.running:
            # Write at the falling edge, so the next tag read already sees the bit
            await FallingEdge(clk)
            row = int(self.row.value)
            if (row >> self.bit & 1) != self.value:
                self.row.value = row ^ (1 << self.bit)
                self.restores += 1

    async def release(self):
        self.running = False
        await self.task


@cocotb.test()
async def stuck_tag_bit_does_not_hold_its_set(dut):
    # The reference model follows flips made while a slice is idle. A stuck bit is written back in the
    # middle of traffic, so the scoreboard is left out and the test checks the data and the log itself.
    env, bench = await setup(dut, 315, watchdog=6000, scoreboard=False)
    rng = bench.rng
    width = bench.ram.tag_code.width
    ways = env.build.ways
    assert not await env.reg_write(REGS["irq_enable"], IRQ_TAG)
    for s in slices_to_test(env):
        set_index = bench.fresh_set()
        line, way, _ = await bench.resident(s, set_index)
        lines = [line] + [bench.line(s, set_index) for _ in range(ways + 4)]

        # Hold one tag bit of the line's way at the wrong value
        bit = rng.randrange(width)
        value = (bench.ram.stored_tag(s, set_index, way) >> bit & 1) ^ 1
        stuck = StuckTagBit(bench, s, set_index, way, bit, value)
        env.log.info("slice %d set %d way %d: tag bit %d held at %d", s, set_index, way, bit, value)

        # Read the stuck line and more lines of the set than it has ways, from every port
        reads = []
        for round_index in range(4):
            batch = [(rng.randrange(4), read(rng.choice(lines[:2] if round_index == 0 else lines) * LINE_BYTES, 1, 5,
                                              ident=rng.randrange(8))) for _ in range(3 * ways)]
            await bench.send_all(batch)
            reads += [txn for _, txn in batch]
            env.log.info("slice %d: round %d of reads done in cycle %d, bit written back %d times", s,
                         round_index + 1, env.cycle, stuck.restores)
        await bench.idle()
        await stuck.release()

        # Each correction that did not hold was followed by one drop of the way
        replays = [sum(1 for record in txn.commits if record["outcome_name"] == "replay") for txn in reads]
        await env.cycles(LOG_DELAY)
        values = await bench.log()
        corrected, dropped = values["tag_corr_count"], values["tag_uncorr_count"]
        env.log.info("slice %d: %d reads, %d replays, at most %d for one read; %d corrections, %d drops", s,
                     len(reads), sum(replays), max(replays), corrected, dropped)
        expect(corrected >= 1 and dropped == corrected, f"tag counts with bit {bit} of way {way} stuck",
               "one drop for each correction, at least one", f"{corrected} corrected, {dropped} dropped")
        location = set_index | way << 16 | s << 24
        expect((values["tag_first_loc"], values["tag_first_synd"]) == (location, bench.ram.tag_syndrome([bit])),
               "TAG_FIRST_LOC and TAG_FIRST_SYND of the first drop",
               f"{location:#x}, {bench.ram.tag_syndrome([bit]):#x}",
               f"{values['tag_first_loc']:#x}, {values['tag_first_synd']:#x}")
        expect(values["tag_err_status"] & LOG_VALID and values["irq_status"] & IRQ_TAG and bench.irq.value,
               "TAG_ERR_STATUS valid, IRQ_STATUS bit 3 and irq", "set and high",
               f"{values['tag_err_status']:#x}, {values['irq_status']:#x}, irq {bench.irq.value}")
        await bench.clear()
    env.finish()


@cocotb.test()
async def stuck_tag_bit_under_the_model(dut):
    env, bench = await setup(dut, 337, watchdog=6000)
    rng = bench.rng
    width = bench.ram.tag_code.width
    ways = env.build.ways
    for s in slices_to_test(env):
        set_index = bench.fresh_set()
        line, way, _ = await bench.resident(s, set_index)
        lines = [line] + [bench.line(s, set_index) for _ in range(ways + 4)]

        # Hold one tag bit of the line's way at the wrong value, and tell the model
        bit = rng.randrange(width)
        value = (bench.ram.stored_tag(s, set_index, way) >> bit & 1) ^ 1
        stuck = StuckTagBit(bench, s, set_index, way, bit, value)
        env.scoreboard.stuck_tag_bit(env.cycle, s, set_index, way, bit, value)
        env.log.info("slice %d set %d way %d: tag bit %d held at %d", s, set_index, way, bit, value)

        # Read the first lines, then more lines of the set than it has ways, from every port
        for round_index in range(3):
            batch = [(rng.randrange(4), read(rng.choice(lines[:2] if round_index == 0 else lines) * LINE_BYTES, 1, 5,
                                              ident=rng.randrange(8))) for _ in range(2 * ways)]
            await bench.send_all(batch)
            env.log.info("slice %d: round %d of reads done in cycle %d, bit written back %d times", s,
                         round_index + 1, env.cycle, stuck.restores)
        await bench.idle()
        await stuck.release()
        env.scoreboard.stuck_tag_bit(env.cycle, s, set_index, way, bit)

        # Compare the log with the model, and each correction with one drop
        await env.cycles(LOG_DELAY)
        values = await bench.log()
        bench.expected = {name: values[name] for name in COUNTS}
        bench.compare_model(f"slice {s}: tag bit {bit} of way {way} held", values)
        corrected, dropped = values["tag_corr_count"], values["tag_uncorr_count"]
        env.log.info("slice %d: %d corrections and %d drops, model stats %s", s, corrected, dropped,
                     env.scoreboard.model.ecc.stats)
        expect(corrected >= 1 and dropped == corrected, f"tag counts with bit {bit} of way {way} held",
               "one drop for each correction, at least one", f"{corrected} corrected, {dropped} dropped")
        await bench.clear()
    env.finish()


@cocotb.test()
async def random_traffic_with_ram_errors(dut):
    env, bench = await setup(dut, 313, watchdog=8000)
    env.progress_every = 4000
    rng = bench.rng
    if env.scoreboard is None:
        raise TestbenchError("this test needs the scoreboard, which predicts every outcome of the injected errors")

    # Leave the data to the scoreboard, because dropped dirty lines change what memory returns
    env.check_data = False
    assert not await env.reg_write(REGS["irq_enable"], IRQ_UNCORRECTABLE | IRQ_TAG)
    model = env.scoreboard.model
    sets = sorted({3 % env.build.sets, 8 % env.build.sets, 13 % env.build.sets})
    pool = []
    for s in range(env.slices):
        for set_index in sets:
            for tag in range(env.build.ways + 2):
                pool.append(env.addr_for(s, set_index, 0x500 + tag) // LINE_BYTES)
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 40
        mem.interleave = True
        mem.ar_ready_prob = 0.8
        mem.aw_ready_prob = 0.7
        mem.w_ready_prob = 0.8
        mem.read_error_prob = 0.03
    for port in env.ports:
        port.rready_fn = lambda cycle, rng=port.rng: rng.random() < 0.85
        port.bready_fn = lambda cycle, rng=port.rng: rng.random() < 0.8
        port.ar_gap = 0.3
        port.aw_gap = 0.3

    def targets():
        """Resident ways whose tag and words hold no error yet."""
        found = []
        ecc = model.ecc
        for slice_model in model.slices:
            for set_index, ways in slice_model.sets.items():
                for number, way in enumerate(ways):
                    if way.valid and not way.pending and (slice_model.index, set_index, number) not in ecc.tag_flips:
                        found.append((slice_model, set_index, number, way))
        return found

    injected = {"tag single": 0, "tag double": 0, "data single": 0, "data double": 0}
    rounds, per_round = scaled(12), 80
    for round_index in range(rounds):
        for _ in range(per_round):
            txn = bench.stim.burst(rng.choice(pool), rng.random() < 0.45, ident=rng.randrange(8),
                                   user=rng.randrange(32), density=rng.choice([1.0, 0.5, 0.1]))
            txn.error_allowed = not txn.write
            env.send(rng.randrange(4), txn)
        await bench.idle()
        env.scoreboard.expected_error_log(env.cycle)

        # Inject into resident lines while every slice is idle
        choices = targets()
        for slice_model, set_index, number, way in rng.sample(choices, min(len(choices), 4)):
            s = slice_model.index
            double = rng.random() < 0.4
            if rng.random() < 0.35:
                width = bench.ram.tag_code.width
                bits = double_bits(rng, width) if double else single_bits(rng, width)
                bench.ram.tag(s, set_index, number, bits)
                injected["tag double" if double else "tag single"] += 1
                continue
            poison = slice_model.data[way.line][1]
            flipped = model.ecc.data_flips.get((s, set_index, number), {})
            words = [word for word in range(WORDS_PER_LINE) if not poison >> word & 1 and word not in flipped]
            if not words:
                continue
            bits = double_bits(rng, 72) if double else single_bits(rng, 72)
            bench.ram.data(s, set_index, number, rng.choice(words), bits)
            injected["data double" if double else "data single"] += 1
        env.log.info("round %d of %d: injected %s", round_index + 1, rounds, injected)

        # Compare the log with the model once the round's reports have arrived
        await env.cycles(LOG_DELAY)
        bench.compare_model(f"round {round_index + 1} of random traffic", await bench.log())

    # Compare the whole log with the model
    await bench.idle()
    await env.drain_memory()
    await env.cycles(LOG_DELAY)
    values = await bench.log()
    bench.compare_model("random traffic with RAM errors", values)
    stats = env.scoreboard.model.ecc.stats
    env.log.info("injected %s; model: %s; log %s", injected, stats,
                 {name: values[name] for name in COUNTS})
    expect(all(injected.values()) and stats["tag_corrected"] and stats["tag_dropped"]
           and stats["data_corrected"] and stats["data_uncorrectable"],
           "random traffic with RAM errors", "every kind of error injected and met", (injected, stats))
    if values["irq_status"] & (IRQ_UNCORRECTABLE | IRQ_TAG):
        expect(bench.irq.value, "irq with uncorrectable errors enabled", "high", bench.irq.value)
    env.finish()


@cocotb.test()
async def read_after_clean_invalidate_of_a_poisoned_word(dut):
    env, bench = await setup(dut, 315, watchdog=8000)
    maint = Maint(env)
    rng = bench.rng
    assert not await env.reg_write(REGS["irq_enable"], IRQ_MAINT)
    for s in slices_to_test(env):
        for source in ("ram", "memory"):
            for buffered in (True, False):
                # Make a dirty line with poisoned words: a two-bit error in one stored word, or a fill whose
                # first beat memory answered with an error followed by a write to the good half
                if source == "ram":
                    line, way, _ = await bench.resident(s, dirty=True)
                    poisoned = [rng.randrange(WORDS_PER_LINE)]
                    bench.ram.data(s, line % env.build.sets, way, poisoned[0], double_bits(rng, 72))
                    bench.expected["err_uncorr_count"] += 1
                else:
                    line = bench.line(s, bench.fresh_set())
                    env.mems[s].read_error_lines[line] = {0}
                    await bench.send_all([(0, read(line * LINE_BYTES, 1, 5, ident=1, resp=RESP_SLVERR))])
                    del env.mems[s].read_error_lines[line]
                    await bench.send_all([(1, bytes_write(line, 40 + rng.randrange(8), [rng.randrange(256)],
                                                          ident=2))])
                    await bench.idle()
                    poisoned = list(range(WORDS_PER_LINE // 2))
                    bench.expected["err_uncorr_count"] += 2 * len(poisoned)
                good = next(word for word in range(WORDS_PER_LINE) if word not in poisoned)

                # Clean-invalidate the line, with memory refusing the write-back while the buffer is read
                stall_end = env.cycle + 600
                if buffered:
                    env.mems[s].stall_writes_until = stall_end
                mark = len(maint.records)
                await maint.start(CLEAN_INVALIDATE, RANGE, lines=(line, line))
                while not any(record["outcome_name"] == "maint" for record in maint.records[mark:]):
                    await env.cycles(1)
                if not buffered:
                    await maint.wait_done(maint.walk_limit())
                    bench.forget_writes(line, poisoned)
                resp = RESP_SLVERR if buffered else RESP_OKAY
                reads = [(2, read(line * LINE_BYTES + poisoned[0] * WORD_BYTES, 0, 3, ident=3, resp=resp)),
                         (3, read(line * LINE_BYTES + good * WORD_BYTES, 0, 3, ident=4))]
                await bench.send_all(reads)
                sources = [record["src_name"] for record in bench.watch.records[line]
                           if record["outcome_name"] == "miss"][-1:]
                expected_source = "wbuf" if buffered else "mem"
                expect(sources == [expected_source], f"read of line {line:#x} after its clean-invalidate",
                       f"a miss from {expected_source}", sources)
                if not buffered:
                    word = read_words(reads[0][1]).get(poisoned[0])
                    expect(word == memory_word(line, poisoned[0]), f"poisoned word {poisoned[0]} read from memory",
                           f"memory's own {memory_word(line, poisoned[0]):#x}", word)
                else:
                    done = await maint.wait_done(maint.walk_limit() + 700)
                    expect(done > stall_end, "done of the clean-invalidate", f"after cycle {stall_end}", done)
                    bench.forget_writes(line, poisoned)

                # The write-back is logged as poisoned, and the data array read as uncorrectable
                values = await bench.check_log(f"slice {s}: clean-invalidate of a line poisoned by {source}")
                expect(values["err_status"] & (WB_VALID | WB_POISON) == WB_VALID | WB_POISON
                       and values["irq_status"] & IRQ_WRITE_BACK, "log after a poisoned write-back",
                       "WB_VALID, WB_POISON and IRQ_STATUS bit 0", values)
                await bench.clear()
                await retire(bench, line)
                env.log.info("slice %d: line poisoned by %s read back %s after its clean-invalidate", s, source,
                             "from the buffer" if buffered else "from memory")
    await env.drain_memory()
    env.finish()


@cocotb.test()
async def tag_errors_met_by_every_op_kind(dut):
    env, bench = await setup(dut, 317, watchdog=8000)
    rng = bench.rng
    width = bench.ram.tag_code.width
    all_ways = (1 << env.build.ways) - 1
    kinds = ("partial_write", "full_write", "merge", "write_back", "buffer_read")
    for s in slices_to_test(env):
        for double in (False, True):
            bits = double_bits(rng, width) if double else single_bits(rng, width)
            for kind in kinds:
                set_index = bench.fresh_set()
                dirty = kind in ("write_back", "buffer_read")
                line, way, _ = await bench.resident(s, set_index, dirty=dirty)
                other = bench.line(s, set_index)
                bad_line, bad_way = line, way

                if kind == "buffer_read":
                    # Keep the dirty line in the write-back buffer and put the bad tag on another line of the set
                    bad_line, bad_way, _ = await bench.resident(s, set_index, ident=2)
                    env.mems[s].stall_writes_until = env.cycle + 800
                    await bench.evict(s, line, ident=3)
                    await bench.idle()
                elif kind == "write_back":
                    # Only the bad way is eligible, so the miss that handles its tag then evicts it
                    expect(not await bench.regs.set_way_mask(0, 1 << way), f"WAY_MASK[0] = {1 << way:#x}",
                           "accepted", "PSLVERR")
                bench.ram.tag(s, set_index, bad_way, bits)
                bench.expected["tag_uncorr_count" if double else "tag_corr_count"] += 1
                if double:
                    bench.forget_writes(bad_line)

                if kind == "partial_write":
                    await bench.send_all([(1, bytes_write(line, 8 * rng.randrange(8) + 2, [rng.randrange(256)],
                                                          ident=4))])
                    seen, wanted = bench.outcomes(line, "write"), ["replay", "miss" if double else "self_fill"]
                elif kind == "full_write":
                    await bench.send_all([(1, bench.stim.full_line_write(line, ident=4))])
                    seen, wanted = bench.outcomes(line, "write"), ["replay", "miss" if double else "hit"]
                elif kind == "merge":
                    # A read miss on another line of the set handles the tag, and a write merges into its miss
                    await bench.send_all([(1, read(other * LINE_BYTES, 1, 5, ident=4)),
                                          (2, word_write(other, rng.randrange(8), rng.randrange(1 << 64), ident=5))])
                    seen = bench.outcomes(other, "read")[:1] + bench.outcomes(other, "write", replays=False)
                    wanted = ["replay", "merge"]
                elif kind == "write_back":
                    await bench.send_all([(1, read(other * LINE_BYTES, 1, 5, ident=4))])
                    expect(not await bench.regs.set_way_mask(0, all_ways), f"WAY_MASK[0] = {all_ways:#x}",
                           "accepted", "PSLVERR")
                    await env.drain_memory()
                    seen = bench.outcomes(other, "read")
                    wanted = ["replay", "miss"]
                    writes = [write.describe() for write in bench.memory.of_line(s, line)]
                    expect(len(writes) == (0 if double else 1), f"write-back of line {line:#x} after its tag bits {bits}",
                           "none (the way was dropped)" if double else "one, to the line's own address", writes)
                else:
                    await bench.send_all([(1, read(line * LINE_BYTES, 1, 5, ident=4))])
                    seen = bench.outcomes(line, "read")
                    wanted = ["replay", "miss"]
                    sources = [record["src_name"] for record in bench.watch.records[line]
                               if record["outcome_name"] == "miss"]
                    expect(sources[-1:] == ["wbuf"], f"read of line {line:#x} from the write-back buffer",
                           "a miss from the buffer", sources)

                    # Let the write-back finish, so that no memory traffic overlaps the log writes below
                    env.mems[s].stall_writes_until = None
                    await env.drain_memory()
                expect(seen[:2] == wanted, f"{kind} meeting tag bits {bits} in slice {s} set {set_index}", wanted,
                       seen)
                await bench.check_log(f"slice {s}: tag bits {bits} met by a {kind.replace('_', ' ')}",
                                      tag_status=LOG_VALID if double else 0)
                await bench.clear()
            env.log.info("slice %d: %s tag errors met by %s", s, "two-bit" if double else "one-bit", ", ".join(kinds))
    await env.drain_memory()
    env.finish()


@cocotb.test()
async def error_log_read_under_traffic(dut):
    env, bench = await setup(dut, 319, watchdog=8000)
    rng = bench.rng
    width = bench.ram.tag_code.width
    fields = {"irq_status": "irq_ecc"}
    masks = {"irq_status": IRQ_UNCORRECTABLE | IRQ_TAG, "err_status": 0x3, "tag_err_status": 0x3}
    compared = dict.fromkeys(LOG_REGS, 0)
    open_reads = 0
    for round_index in range(scaled(8)):
        # Put one error in a resident line of each slice, each in a set of its own, while the slices are idle
        lines = []
        for s in range(env.slices):
            line, way, _ = await bench.resident(s)
            set_index = line % env.build.sets
            double = rng.random() < 0.5
            if round_index % 2:
                bench.ram.tag(s, set_index, way, double_bits(rng, width) if double else single_bits(rng, width))
                resp = RESP_OKAY
            else:
                bench.ram.data(s, set_index, way, rng.randrange(WORDS_PER_LINE),
                               double_bits(rng, 72) if double else single_bits(rng, 72))
                resp = RESP_SLVERR if double else RESP_OKAY
            lines.append((line, resp))

        # Read the lines several times on every port, and read the log registers while that runs
        for _ in range(6):
            for line, resp in lines:
                env.send(rng.randrange(4), read(line * LINE_BYTES, 1, 5, ident=rng.randrange(8), resp=resp))
        done = False

        def check(request):
            # Ask the model in the cycle the read completes, before the scoreboard moves on
            nonlocal open_reads
            name = request["name"]
            value = request["rdata"] & masks.get(name, 0xFFFFFFFF)
            model = env.scoreboard.expected_error_log_at(request["cycle"])[fields.get(name, name)]
            if model is None:
                open_reads += 1
                return
            model &= masks.get(name, 0xFFFFFFFF)
            expect(value == model, f"{name.upper()} read in cycle {request['cycle']} under traffic", f"{model:#x}",
                   f"{value:#x}")
            compared[name] += 1

        async def poll():
            while not done:
                name = rng.choice(list(LOG_REGS))
                request = env.apb.submit(False, LOG_REGS[name])
                request["name"] = name
                request["on_done"] = check
                await env._apb_wait(request)

        poller = cocotb.start_soon(poll())
        await env.drain()
        done = True
        await poller
        await bench.idle()
        await env.cycles(LOG_DELAY)
        bench.compare_model(f"round {round_index + 1} once idle", await bench.log())
        env.log.info("round %d: %d log reads compared under traffic so far, %d not predicted", round_index + 1,
                     sum(compared.values()), open_reads)
    expect(compared["err_corr_count"] + compared["err_uncorr_count"] and
           compared["tag_corr_count"] + compared["tag_uncorr_count"],
           "log reads under traffic", "data and tag counts compared", compared)
    env.finish()


@cocotb.test()
async def write_back_log_follows_the_model(dut):
    env, bench = await setup(dut, 331, watchdog=8000)
    rng = bench.rng
    sets = env.build.sets

    async def poisoned(s):
        line, way, _ = await bench.resident(s, dirty=True)
        word = rng.randrange(WORDS_PER_LINE)
        bench.ram.data(s, line % sets, way, word, double_bits(rng, 72))
        bench.expected["err_uncorr_count"] += 1
        bench.forget_writes(line, [word])
        return line

    async def refused(s):
        line, _, _ = await bench.resident(s, dirty=True)
        env.mems[s].write_error_lines.add(line)
        return line

    async def written_back(s, line, what, wanted_status, wanted_line):
        await bench.evict(s, line)
        await env.drain_memory()
        env.mems[s].write_error_lines.discard(line)
        await env.cycles(WB_READ_SPAN)
        values = await bench.check_log(f"slice {s}: {what}")
        model = values["model"]
        status = values["err_status"] & WB_FLAGS
        address = values["wb_err_addr_lo"] | (values["wb_err_addr_hi"] & 0xFFFF) << 32
        env.log.info("slice %d, %s: ERR_STATUS %#x, WB address %#x, IRQ_STATUS %#x; model %s", s, what,
                     values["err_status"], address, values["irq_status"],
                     {name: model[name] for name in ("wb_status", "wb_addr", "irq_write_back")})
        expect(model["irq_write_back"] == 1, f"slice {s}, {what}: model IRQ_STATUS bit 0", "predicted set",
               model["irq_write_back"])
        expect(model["wb_status"] == wanted_status and model["wb_addr"] == wanted_line * LINE_BYTES,
               f"slice {s}, {what}: model write-back log", f"{wanted_status:#x} at {wanted_line * LINE_BYTES:#x}",
               f"{model['wb_status']} at {model['wb_addr']}")
        expect(status == wanted_status and address == wanted_line * LINE_BYTES, f"slice {s}, {what}",
               f"ERR_STATUS bits {wanted_status:#x}, address {wanted_line * LINE_BYTES:#x}",
               f"{status:#x}, {address:#x}")
        await bench.clear()

    for s in slices_to_test(env):
        line = await poisoned(s)
        await written_back(s, line, "poisoned write-back", WB_VALID | WB_POISON, line)

        line = await refused(s)
        await written_back(s, line, "write-back answered SLVERR", WB_VALID | WB_RESP_ERR, line)

        # A poisoned write-back, then an error response well after its B
        first = await poisoned(s)
        await bench.evict(s, first)
        await env.drain_memory()
        await env.cycles(WB_READ_SPAN)
        line = await refused(s)
        await written_back(s, line, "error response after a poisoned write-back",
                           WB_VALID | WB_OVERFLOW | WB_POISON, first)

        line = await poisoned(s)
        env.mems[s].write_error_lines.add(line)
        await written_back(s, line, "poisoned write-back answered SLVERR", WB_VALID | WB_POISON | WB_RESP_ERR, line)
        env.log.info("slice %d: write-back log and IRQ_STATUS bit 0 checked against the model", s)
    await env.drain_memory()
    env.finish()


@cocotb.test()
async def tag_errors_met_by_maintenance_ops(dut):
    env, bench = await setup(dut, 333, watchdog=8000)
    maint = Maint(env)
    rng = bench.rng
    width = bench.ram.tag_code.width
    assert not await env.reg_write(REGS["irq_enable"], IRQ_MAINT)
    for s in slices_to_test(env):
        for double in (False, True):
            # Take the set walks in the first slice only, because a walk of every set is long on large builds
            scopes = (RANGE, ALL) if s == 0 else (RANGE,)
            for scope, where in ((scope, where) for scope in scopes for where in ("own way", "other way")):
                # A dirty line to clean, and a clean line beside it in the same set
                set_index = bench.fresh_set()
                line, way, _ = await bench.resident(s, set_index, dirty=True)
                other, other_way, _ = await bench.resident(s, set_index, ident=2)
                bad_line, bad_way = (line, way) if where == "own way" else (other, other_way)
                bits = double_bits(rng, width) if double else single_bits(rng, width)
                bench.ram.tag(s, set_index, bad_way, bits)
                bench.expected["tag_uncorr_count" if double else "tag_corr_count"] += 1
                dropped = double and bad_line == line
                if dropped:
                    bench.forget_writes(line)

                # Clean the line alone or the whole cache
                mark = len(maint.records)
                await maint.start(CLEAN, scope, lines=(line, line) if scope == RANGE else None)
                await maint.wait_done(maint.walk_limit())
                await env.drain_memory()
                what = (f"slice {s} set {set_index}: tag bits {bits} in the {where} met by a "
                        f"{'line' if scope == RANGE else 'set'} op")
                replays = [record for record in maint.records[mark:] if record["outcome_name"] == "replay"
                           and record["line"] & (env.build.sets - 1) == set_index]
                writes = bench.memory.of_line(s, line)
                env.log.info("%s: %d replays of the op, write-backs %s", what, len(replays),
                             [write.describe() for write in writes])
                expect(len(replays) == 1, what, "one replay of the op of the set", len(replays))
                expect(len(writes) == (0 if dropped else 1), what,
                       "no write-back (the way was dropped)" if dropped else "one write-back of the dirty line",
                       [write.describe() for write in writes])
                await bench.check_log(what, tag_status=LOG_VALID if double else 0)
                await bench.clear()

                # Read both lines back, then drop them for the next case
                await bench.send_all([(1, read(line * LINE_BYTES, 1, 5, ident=3)),
                                      (2, read(other * LINE_BYTES, 1, 5, ident=4))])
                await empty_lines(env, maint, [line, other], gap=0)
    env.finish()


STATE_VALID = 1 << 8
STATE_DIRTY = 1 << 7
STATE_PENDING = 1 << 6
STATE_COST = 0x3 << 4


@cocotb.test()
async def state_row_changes_follow_the_model(dut):
    env, bench = await setup(dut, 335, watchdog=8000)
    rng = bench.rng
    sets = env.build.sets
    all_ways = (1 << env.build.ways) - 1

    async def miss_into(s, set_index, mask, ident=5):
        """A read miss in the set with only the given ways in partition 0's mask; returns its record."""
        expect(not await bench.regs.set_way_mask(0, mask), f"WAY_MASK[0] = {mask:#x}", "accepted", "PSLVERR")
        other = bench.line(s, set_index)
        await bench.send_all([(3, read(other * LINE_BYTES, 1, 5, ident=ident))])
        expect(not await bench.regs.set_way_mask(0, all_ways), f"WAY_MASK[0] = {all_ways:#x}", "accepted", "PSLVERR")
        return [record for record in bench.watch.records[other] if record["outcome_name"] == "miss"][0]

    async def occupancy_checked(what, part=0):
        seen = await bench.occupancy(part)
        wanted = env.scoreboard.expected_counters()["occupancy"][part]
        expect(seen == wanted, f"{what}: OCCUPANCY of partition {part} against the model", wanted, seen)
        return seen

    for s in slices_to_test(env):
        # Valid cleared on a dirty line: a miss from memory, and the occupancy is not given back
        line, way, _ = await bench.resident(s, dirty=True)
        before = await occupancy_checked(f"slice {s} before the valid bit is cleared")
        bench.ram.state(s, line % sets, way, STATE_VALID)
        bench.forget_writes(line)
        await bench.send_all([(1, read(line * LINE_BYTES, 1, 5, ident=2))])
        await bench.idle()
        expect(bench.outcomes(line, replays=False)[-1:] == ["miss"], f"slice {s}: read after valid cleared",
               "a miss", bench.outcomes(line))
        after = await occupancy_checked(f"slice {s} after valid cleared and a refill")
        expect(after == before + 1, f"slice {s}: occupancy after valid cleared and a refill", before + 1, after)

        # Dirty cleared: the eviction writes nothing back
        line, way, _ = await bench.resident(s, dirty=True)
        bench.ram.state(s, line % sets, way, STATE_DIRTY)
        bench.forget_writes(line)
        record = await miss_into(s, line % sets, 1 << way)
        await env.drain_memory()
        expect(record["way"] == way and not record["evict"] and not bench.memory.of_line(s, line),
               f"slice {s}: eviction after dirty cleared", f"way {way} taken with no write-back",
               f"way {record['way']} evict {record['evict']}, write-backs {len(bench.memory.of_line(s, line))}")

        # Dirty set on a clean line: the eviction writes it back
        line, way, _ = await bench.resident(s)
        bench.ram.state(s, line % sets, way, STATE_DIRTY)
        record = await miss_into(s, line % sets, 1 << way)
        await env.drain_memory()
        expect(record["way"] == way and record["evict"] and len(bench.memory.of_line(s, line)) == 1,
               f"slice {s}: eviction after dirty set", f"way {way} written back once",
               f"way {record['way']} evict {record['evict']}, write-backs {len(bench.memory.of_line(s, line))}")

        # Cost changed in a full set: the victim choice follows the new cost
        set_index = bench.fresh_set()
        resident = [await bench.resident(s, set_index, ident=1 + way % 4) for way in range(env.build.ways)]
        chosen = rng.randrange(env.build.ways)
        bench.ram.state(s, set_index, resident[chosen][1], STATE_COST)
        record = await miss_into(s, set_index, all_ways)
        env.log.info("slice %d set %d: cost of way %d changed, the miss took way %d", s, set_index,
                     resident[chosen][1], record["way"])

        # Partition changed from 0 to 1: the eviction takes the line from partition 1
        if env.build.parts > 1:
            set_index = bench.fresh_set()
            assert not await bench.regs.set_part(1, 1)
            kept = bench.line(s, set_index)
            env.send(0, bench.stim.full_line_read(kept, ident=1, user=1))
            await bench.watch.wait_fill(kept)
            line, way, _ = await bench.resident(s, set_index)
            before = [await occupancy_checked(f"slice {s} before the partition change", part) for part in (0, 1)]
            bench.ram.state(s, set_index, way, 0x1)
            record = await miss_into(s, set_index, 1 << way)
            after = [await occupancy_checked(f"slice {s} after the partition change and an eviction", part)
                     for part in (0, 1)]
            expect(record["way"] == way and after == [before[0] + 1, before[1] - 1],
                   f"slice {s}: eviction of a line whose partition changed from 0 to 1",
                   f"way {way} taken, occupancy {before[0] + 1} and {before[1] - 1}",
                   f"way {record['way']}, occupancy {after[0]} and {after[1]}")
            assert not await bench.regs.set_part(1, 0)

        # Pending set on a valid line: it still hits, and no miss takes the way
        line, way, _ = await bench.resident(s)
        bench.ram.state(s, line % sets, way, STATE_PENDING)
        await bench.send_all([(1, read(line * LINE_BYTES, 1, 5, ident=2))])
        expect(bench.outcomes(line, replays=False)[-1:] == ["hit"], f"slice {s}: read after pending set", "a hit",
               bench.outcomes(line))
        for _ in range(env.build.ways):
            record = await miss_into(s, line % sets, all_ways)
            expect(record["way"] != way, f"slice {s}: miss beside a pending way {way}", "another way",
                   f"way {record['way']}")
        await occupancy_checked(f"slice {s} after the state changes")
        env.log.info("slice %d: valid, dirty, cost, partition and pending changes followed the model", s)
    await env.drain_memory()
    env.finish()
