"""Error log registers after injected tag and data RAM errors."""

import cocotb

from llc_defs import LINE_BYTES, REGS, RESP_SLVERR
from llc_env import LlcEnv
from llc_errors import (
    IRQ_UNCORRECTABLE,
    UNCORR_OVERFLOW,
    UNCORR_VALID,
    CommitWatch,
    check_beats,
    expect,
    read,
    word_write,
)

IRQ_TAG_UNCORRECTABLE = 1 << 3
TAG_VALID = 1 << 0
TAG_OVERFLOW = 1 << 1
TAG_DIRTY = 1 << 28
WORD_CODE_W = 72
OCCUPANCY = REGS["part_cnt_base"] + 0x18


def hsiao_columns(data_w, check_w):
    columns = []
    for weight in range(3, check_w + 1, 2):
        for value in range(1 << check_w):
            if len(columns) < data_w and bin(value).count("1") == weight:
                columns.append(value)
    return columns


def check_width(data_w):
    bits = 1
    while (1 << bits) < data_w + bits + 1:
        bits += 1
    return bits + 1


class RamInjector:
    """Flips bits in the behavioural RAM arrays, at the rows the specification names."""

    def __init__(self, env):
        self.env = env
        self.set_bits = env.build.sets.bit_length() - 1
        self.tag_w = 42 - self.set_bits
        self.tag_check_w = check_width(self.tag_w)
        self.tag_columns = hsiao_columns(self.tag_w, self.tag_check_w)
        self.data_columns = hsiao_columns(64, 8)

    def slice_unit(self, slice_index):
        return self.env.dut.u_llc.g_slice[slice_index].u_slice

    def flip(self, memory, bits):
        value = int(memory.value)
        for bit in bits:
            value ^= 1 << bit
        memory.value = value

    def flip_tag(self, slice_index, set_index, way, bits):
        memory = self.slice_unit(slice_index).u_pipe.u_lookup.u_tags.g_way[way].u_ram.g_array.memory[set_index]
        self.flip(memory, bits)
        syndrome = 0
        for bit in bits:
            syndrome ^= self.tag_columns[bit] if bit < self.tag_w else 1 << (bit - self.tag_w)
        return syndrome

    def flip_data(self, slice_index, set_index, way, flips):
        memory = self.slice_unit(slice_index).u_data.g_way[way].u_ram.g_array.memory[set_index]
        self.flip(memory, [WORD_CODE_W * word + bit for word, bits in flips for bit in bits])


class EccBench:
    def __init__(self, env):
        self.env = env
        self.ram = RamInjector(env)
        self.watch = CommitWatch(env)
        self.next_tag = 0x80

    def line(self, slice_index, set_index):
        self.next_tag += 1
        line = self.env.addr_for(slice_index, set_index, self.next_tag) // LINE_BYTES
        self.watch.follow(line)
        return line

    def way_of(self, line):
        fills = self.watch.fills(line)
        expect(fills, f"line {line:#x}", "a fill", "none")
        return fills[-1]["way"]

    async def read_all(self, lines, resp=None):
        txns = []
        for port, line in enumerate(lines):
            txn = read(line * LINE_BYTES, 1, 5, ident=port + 1)
            if resp is not None:
                txn.expect_resp = resp
            self.env.send(port % 4, txn)
            txns.append(txn)
        await self.env.drain()
        for txn in txns:
            check_beats(txn, "read")

    async def regs(self, *names):
        return {name: await self.env.reg_read(REGS[name], check=False) for name in names}

    async def occupancy(self):
        return await self.env.reg_read(OCCUPANCY, check=False)


async def setup(dut):
    env = LlcEnv(dut, scoreboard=False)
    env.watchdog_cycles = 5000
    await env.start()
    return env, EccBench(env)


def two_places(env):
    """Two (slice, set) places: the first and last slice, or two sets of a single slice."""
    last = env.slices - 1
    return [(0, 7), (last, 7 if last else 8)]


@cocotb.test()
async def tag_errors_counted_once(dut):
    """One-bit tag errors in two places count two, two-bit errors drop two dirty ways with exact flags."""
    env, bench = await setup(dut)
    places = two_places(env)
    lines = [bench.line(s, set_index) for s, set_index in places]
    await bench.read_all(lines)
    for port, line in enumerate(lines):
        env.send(port, word_write(line, 0, 0x1234_5678_0000_0000 + port, ident=9))
    await env.drain()
    ways = [bench.way_of(line) for line in lines]

    # Correctable errors, read back together
    for (s, set_index), way in zip(places, ways):
        bench.ram.flip_tag(s, set_index, way, [3])
    await bench.read_all(lines)
    await env.cycles(8)
    values = await bench.regs("tag_corr_count", "tag_uncorr_count", "tag_err_status", "irq_status")
    env.log.info("after two one-bit tag errors: %s", values)
    expect(values["tag_corr_count"] == 2 and values["tag_uncorr_count"] == 0, "two one-bit tag errors",
           "TAG_CORR_COUNT 2, TAG_UNCORR_COUNT 0", values)
    expect(values["tag_err_status"] == 0 and not values["irq_status"] & IRQ_TAG_UNCORRECTABLE,
           "two one-bit tag errors", "TAG_ERR_STATUS 0, IRQ_STATUS bit 3 low", values)

    # Uncorrectable errors on the dirty lines, found by misses to other lines of the sets
    occupancy_before = await bench.occupancy()
    syndromes = [bench.ram.flip_tag(s, set_index, way, [1, bench.ram.tag_w + 2])
                 for (s, set_index), way in zip(places, ways)]
    others = [bench.line(s, set_index) for s, set_index in places]
    await bench.read_all(others)
    await env.cycles(8)
    values = await bench.regs("tag_corr_count", "tag_uncorr_count", "tag_err_status", "tag_first_loc",
                              "tag_first_synd", "irq_status")
    occupancy = await bench.occupancy()
    env.log.info("after two two-bit tag errors: %s, occupancy %d then %d", values, occupancy_before, occupancy)
    expect(values["tag_uncorr_count"] == 2 and values["tag_corr_count"] == 2, "two two-bit tag errors",
           "TAG_UNCORR_COUNT 2, TAG_CORR_COUNT still 2", values)
    expect(values["tag_err_status"] == TAG_VALID | TAG_OVERFLOW, "two two-bit tag errors",
           "TAG_ERR_STATUS valid and overflow", f"{values['tag_err_status']:#x}")
    loc = values["tag_first_loc"]
    logged = (loc >> 24 & 0x7, loc & 0xFFFF, loc >> 16 & 0xF)
    candidates = [(s, set_index, way) for (s, set_index), way in zip(places, ways)]
    expect(logged in candidates and loc & TAG_DIRTY, "TAG_FIRST_LOC", f"one of {candidates} with the dirty bit",
           f"{loc:#x}")
    expect(values["tag_first_synd"] == syndromes[candidates.index(logged)], "TAG_FIRST_SYND",
           f"{syndromes[candidates.index(logged)]:#x}", f"{values['tag_first_synd']:#x}")
    expect(values["irq_status"] & IRQ_TAG_UNCORRECTABLE, "two two-bit tag errors", "IRQ_STATUS bit 3 set",
           f"{values['irq_status']:#x}")
    expect(occupancy == occupancy_before, "two dropped ways and two new lines", f"occupancy {occupancy_before}",
           occupancy)

    # Clear the log and read the sets again: nothing is reported twice
    await env.reg_write(REGS["tag_err_status"], TAG_VALID | TAG_OVERFLOW)
    await env.reg_write(REGS["tag_uncorr_count"], 0)
    await env.reg_write(REGS["irq_status"], IRQ_TAG_UNCORRECTABLE)
    await bench.read_all(others)
    await env.cycles(8)
    values = await bench.regs("tag_uncorr_count", "tag_err_status", "irq_status")
    expect(values["tag_uncorr_count"] == 0 and values["tag_err_status"] == 0
           and not values["irq_status"] & IRQ_TAG_UNCORRECTABLE, "reads after the clear", "no new tag error",
           values)
    env.log.info("tag errors counted once, dropped ways left their partition")
    await env.end()


@cocotb.test()
async def data_words_counted_apart(dut):
    """Each word with an error counts once per read, and two bad words in one read overflow the capture."""
    env, bench = await setup(dut)
    s, set_index = two_places(env)[-1]
    line = bench.line(s, set_index)
    await bench.read_all([line])
    way = bench.way_of(line)

    # Correctable words 1 and 6, uncorrectable words 3 and 5
    bench.ram.flip_data(s, set_index, way, [(1, [0]), (6, [70]), (3, [4, 9]), (5, [60, 64])])
    for count in (1, 2):
        await bench.read_all([line], resp=RESP_SLVERR)
        await env.cycles(8)
        values = await bench.regs("err_corr_count", "err_uncorr_count", "err_status", "err_first_loc",
                                  "tag_corr_count", "tag_uncorr_count", "irq_status")
        env.log.info("after read %d: %s", count, values)
        expect(values["err_corr_count"] == 2 * count and values["err_uncorr_count"] == 2 * count,
               f"read {count} of a line with two correctable and two uncorrectable words",
               f"ERR_CORR_COUNT and ERR_UNCORR_COUNT {2 * count}", values)
        expect(values["tag_corr_count"] == 0 and values["tag_uncorr_count"] == 0, "data errors only",
               "no tag error counted", values)
    loc = values["err_first_loc"]
    expect((loc >> 24 & 0x7, loc & 0xFFFF, loc >> 16 & 0xF, loc >> 20 & 0x7) == (s, set_index, way, 3),
           "ERR_FIRST_LOC", f"slice {s} set {set_index} way {way} word 3", f"{loc:#x}")
    expect(values["err_status"] & (UNCORR_VALID | UNCORR_OVERFLOW) == UNCORR_VALID | UNCORR_OVERFLOW,
           "ERR_STATUS", "valid and overflow", f"{values['err_status']:#x}")
    expect(values["irq_status"] & IRQ_UNCORRECTABLE and not values["irq_status"] & IRQ_TAG_UNCORRECTABLE,
           "IRQ_STATUS", "bit 1 set, bit 3 low", f"{values['irq_status']:#x}")
    env.log.info("data words counted per read and apart from tag errors")
    await env.end()
