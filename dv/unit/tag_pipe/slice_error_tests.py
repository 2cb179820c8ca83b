"""Slice unit tests: tag and data RAM errors injected into the RAM models."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from slice_env import OP_FILL, OP_READ, OP_WRITE, SRC_WBUF, SliceEnv
from slice_tests import commits_for, line_in_set, masks, outcome_names, random_data

LINE_ADDR_W = 42
WORD_W = 64
WORD_CODE_W = 72


def hsiao_columns(data_w, check_w):
    """Column of every data bit: odd weights from 3 up, ascending values within a weight."""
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


class TagCode:
    """Layout of one tag RAM row: tag in the low bits, check bits above."""

    def __init__(self, num_sets):
        self.tag_w = LINE_ADDR_W - (num_sets.bit_length() - 1)
        self.check_w = check_width(self.tag_w)
        self.columns = hsiao_columns(self.tag_w, self.check_w)

    def syndrome(self, bits):
        value = 0
        for bit in bits:
            value ^= self.columns[bit] if bit < self.tag_w else 1 << (bit - self.tag_w)
        return value


DATA_COLUMNS = hsiao_columns(WORD_W, 8)


def data_syndrome(bits):
    value = 0
    for bit in bits:
        value ^= DATA_COLUMNS[bit] if bit < WORD_W else 1 << (bit - WORD_W)
    return value


def tag_row(dut, set_index, way):
    return dut.u_slice.u_pipe.u_lookup.u_tags.g_way[way].u_ram.g_array.memory[set_index]


def flip_tag_bits(dut, set_index, way, bits):
    """Flip bits of one stored tag code in the tag RAM model and return the old row."""
    memory = tag_row(dut, set_index, way)
    old = int(memory.value)
    value = old
    for bit in bits:
        value ^= 1 << bit
    memory.value = value
    return old


def data_row(dut, env, set_index, way):
    return dut.u_slice.u_data.g_way[way].u_ram.g_array.memory[set_index]


def flip_data_bits(dut, env, set_index, way, flips):
    """Flip bits of stored data word codes in the data RAM model, in one write."""
    memory = data_row(dut, env, set_index, way)
    value = int(memory.value)
    for word, bits in flips:
        for bit in bits:
            value ^= 1 << (WORD_CODE_W * word + bit)
    memory.value = value


class PulseCounter:
    """Counts the cycles in which a one-bit signal is high."""

    def __init__(self, clk, signal):
        self.count = 0
        cocotb.start_soon(self._watch(clk, signal))

    async def _watch(self, clk, signal):
        while True:
            await FallingEdge(clk)
            if signal.value:
                self.count += 1


def fix_counter(dut):
    return PulseCounter(dut.clk, dut.u_slice.u_pipe.fix_write)


async def fill_line(env, port, line, part=0):
    env.read(port, line, part=part)
    await env.wait_idle()
    return commits_for(env, line, (OP_FILL,))[-1]["way"]


def reports_since(reports, cycle):
    return [r for r in reports if r["cycle"] > cycle]


@cocotb.test()
async def tag_errors(dut):
    """One-bit tag errors are corrected and rewritten once, two-bit errors drop the way once."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    code = TagCode(env.num_sets)
    fixes = fix_counter(dut)
    cases = [[0], [5], [30], [code.tag_w + 2], [2, 9], [1, code.tag_w]]
    for index, bits in enumerate(cases):
        set_index = 3 + index
        line = line_in_set(env, set_index, 0)
        way = await fill_line(env, 0, line)
        mark = env.cycle
        fixes_before = fixes.count
        drops_before = len(env.occ_drops)
        good = flip_tag_bits(dut, set_index, way, bits)
        env.read(1, line)
        await env.wait_idle()
        env.read(2, line)
        await env.wait_idle()
        names = outcome_names(commits_for(env, line, (OP_READ,)))
        reports = reports_since(env.tag_errs, mark)
        dut._log.info("bits %s flipped in way %d: outcomes %s, reports %s", bits, way, names, reports)
        assert len(reports) == 1, f"{len(reports)} tag error reports"
        report = reports[0]
        assert (report["set"], report["way"]) == (set_index, way), report
        assert report["syndrome"] == code.syndrome(bits), f"syndrome {report['syndrome']:#x}"
        if len(bits) == 1:
            assert names == ["MISS", "REPLAY", "HIT", "HIT"], names
            assert report["corrected"] and not report["uncorrectable"], report
            assert fixes.count - fixes_before == 1, f"{fixes.count - fixes_before} tag rewrites"
            assert int(tag_row(dut, set_index, way).value) == good, "corrected tag not written back"
            assert len(env.occ_drops) == drops_before, "a corrected tag dropped occupancy"
        else:
            assert names == ["MISS", "REPLAY", "MISS", "HIT"], names
            assert report["uncorrectable"] and not report["dirty"], report
            assert fixes.count == fixes_before, "an uncorrectable tag was rewritten"
            assert [part for _, part in env.occ_drops[drops_before:]] == [0], env.occ_drops
    env.check()


@cocotb.test()
async def tag_error_ops_in_flight(dut):
    """Ops of the set already between T and D when a tag error is found report it no second time."""
    env = SliceEnv(dut, latency=20)
    await env.start(way_mask=masks(p3=0x000F))
    code = TagCode(env.num_sets)
    rng = random.Random(41)
    fixes = fix_counter(dut)
    for case, (double, gap) in enumerate([(d, g) for d in (False, True) for g in (0, 1, 2)]):
        set_index = 2 + case
        lines = [line_in_set(env, set_index, i) for i in range(4)]
        ways = [await fill_line(env, i, line, part=3) for i, line in enumerate(lines)]
        target = rng.randrange(4)
        if double:
            env.write(0, lines[target], random_data(rng))
            await env.wait_idle()
        bits = [3, 11] if double else [rng.randrange(code.tag_w + code.check_w)]
        mark = env.cycle
        fixes_before = fixes.count
        drops_before = len(env.occ_drops)
        flip_tag_bits(dut, set_index, ways[target], bits)

        # Send reads of every line of the set, the line in error last
        order = [i for i in range(4) if i != target] + [target]
        for port, i in enumerate(order):
            env.read(port, lines[i], part=3)
            await env.cycles(gap)
        await env.wait_idle()
        reports = reports_since(env.tag_errs, mark)
        replays = sum(outcome_names(commits_for(env, line, (OP_READ,))).count("REPLAY") for line in lines)
        dut._log.info("case %d, %s error in way %d, gap %d: %d replays, reports %s", case,
                      "two-bit" if double else "one-bit", ways[target], gap, replays, reports)
        assert len(reports) == 1, f"{len(reports)} tag error reports"
        assert reports[0]["way"] == ways[target] and reports[0]["uncorrectable"] == double, reports
        if double:
            assert reports[0]["dirty"], "dirty line dropped without the dirty flag"
            assert len(env.occ_drops) - drops_before == 1, env.occ_drops[drops_before:]
            assert fixes.count == fixes_before, "an uncorrectable tag was rewritten"
        else:
            assert fixes.count - fixes_before == 1, f"{fixes.count - fixes_before} tag rewrites"
            assert len(env.occ_drops) == drops_before, "a corrected tag dropped occupancy"

        # Read the set again: no more reports, and the dropped line comes from memory
        mark = env.cycle
        for port, line in enumerate(lines):
            env.read(port, line, part=3)
        await env.wait_idle()
        assert not reports_since(env.tag_errs, mark), reports_since(env.tag_errs, mark)
    env.check()


@cocotb.test()
async def tag_errors_in_four_sets_at_once(dut):
    """Ops that find one-bit tag errors in different sets one cycle apart each report and correct their own."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    code = TagCode(env.num_sets)
    fixes = fix_counter(dut)
    rng = random.Random(43)
    for gap in (0, 1):
        sets = [4 + 4 * gap + index for index in range(4)]
        lines = [line_in_set(env, set_index, 0) for set_index in sets]
        ways = [await fill_line(env, port, line) for port, line in enumerate(lines)]
        mark = env.cycle
        fixes_before = fixes.count
        good = [flip_tag_bits(dut, set_index, way, [rng.randrange(code.tag_w + code.check_w)])
                for set_index, way in zip(sets, ways)]

        # Send one read per set, so that every op in T, C and D finds an error while corrections wait
        for port, line in enumerate(lines):
            env.read(port, line)
            await env.cycles(gap)
        await env.wait_idle()
        reports = reports_since(env.tag_errs, mark)
        names = [outcome_names([c for c in commits_for(env, line, (OP_READ,)) if c["cycle"] > mark])
                 for line in lines]
        dut._log.info("gap %d: outcomes %s, reports %s", gap, names, reports)
        assert sorted((r["set"], r["way"]) for r in reports) == sorted(zip(sets, ways)), reports
        assert all(r["corrected"] for r in reports), reports
        assert all(pair == ["REPLAY", "HIT"] for pair in names), f"more than one replay per op: {names}"
        assert fixes.count - fixes_before == 4, f"{fixes.count - fixes_before} tag rewrites"
        for set_index, way, row in zip(sets, ways, good):
            assert int(tag_row(dut, set_index, way).value) == row, f"corrected tag of set {set_index} not written back"
    env.check()


@cocotb.test()
async def tag_errors_in_two_ways(dut):
    """A set with a one-bit and a two-bit tag error takes one replay and one report for each."""
    env = SliceEnv(dut, latency=20)
    await env.start(way_mask=masks(p2=0x00F0))
    code = TagCode(env.num_sets)
    fixes = fix_counter(dut)
    set_index = 11
    lines = [line_in_set(env, set_index, i) for i in range(3)]
    ways = [await fill_line(env, i, line, part=2) for i, line in enumerate(lines[:2])]
    env.write(0, lines[1], random_data(random.Random(5)), mask=0xFF)
    await env.wait_idle()
    mark = env.cycle
    flip_tag_bits(dut, set_index, ways[0], [7])
    flip_tag_bits(dut, set_index, ways[1], [0, code.tag_w + 1])

    env.read(2, lines[2], part=2)
    await env.wait_idle()
    names = outcome_names(commits_for(env, lines[2], (OP_READ,)))
    reports = reports_since(env.tag_errs, mark)
    dut._log.info("ways %s: outcomes %s, reports %s", ways, names, reports)
    assert names == ["REPLAY", "REPLAY", "MISS"], names
    assert [r["way"] for r in reports] == sorted(ways), reports
    kinds = {r["way"]: (r["corrected"], r["uncorrectable"], r["dirty"]) for r in reports}
    assert kinds[ways[0]] == (1, 0, 0) and kinds[ways[1]] == (0, 1, 1), kinds
    assert fixes.count == 1 and len(env.occ_drops) == 1 and env.occ_drops[0][1] == 2, env.occ_drops

    # The dirty line's writes are lost, and it reads from memory
    await fill_line(env, 3, lines[1], part=2)
    assert not reports_since(env.tag_errs, reports[-1]["cycle"]), "a tag error was reported again"
    env.check()


@cocotb.test()
async def stuck_tag_bit(dut):
    """A tag bit that reads wrong again after its correction drops the way, and the reads go on."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    code = TagCode(env.num_sets)
    fixes = fix_counter(dut)
    set_index = 9
    lines = [line_in_set(env, set_index, index) for index in range(env.num_ways + 2)]
    way = await fill_line(env, 0, lines[0])
    bit = 7
    value = (int(tag_row(dut, set_index, way).value) >> bit & 1) ^ 1
    holding = [True]

    async def hold():
        while holding[0]:
            await FallingEdge(dut.clk)
            row = tag_row(dut, set_index, way)
            if (int(row.value) >> bit & 1) != value:
                row.value = int(row.value) ^ (1 << bit)

    # Read the stuck line alone, then every line of the set from all ports
    task = cocotb.start_soon(hold())
    mark = env.cycle
    env.read(1, lines[0])
    await env.wait_idle()
    names = outcome_names(commits_for(env, lines[0], (OP_READ,)))
    first = reports_since(env.tag_errs, mark)
    dut._log.info("read of the stuck line: %s, reports %s", names, first)
    assert names[-4:] == ["MISS", "REPLAY", "REPLAY", "MISS"], names
    assert [(r["corrected"], r["uncorrectable"], r["way"]) for r in first[:2]] == [(1, 0, way), (0, 1, way)], first
    assert first[1]["syndrome"] == code.syndrome([bit]), f"syndrome {first[1]['syndrome']:#x}"
    for round_index in range(3):
        for index, line in enumerate(lines):
            env.read(index % 4, line)
        await env.wait_idle()
    holding[0] = False
    await task
    reports = reports_since(env.tag_errs, mark)
    corrected = sum(r["corrected"] for r in reports)
    dropped = sum(r["uncorrectable"] for r in reports)
    dut._log.info("bit %d of way %d held: %d corrections, %d drops, %d tag writes", bit, way, corrected, dropped,
                  fixes.count)
    assert corrected == dropped == fixes.count, "a correction was not followed by exactly one drop"
    env.check()


@cocotb.test()
async def data_errors(dut):
    """An uncorrectable data word gives err on reads that cover it, survives a self-fill and is not written back."""
    env = SliceEnv(dut, latency=20)
    await env.start(way_mask=masks(p1=0x0001))
    rng = random.Random(12)
    set_index = 9
    line = line_in_set(env, set_index, 0)
    way = await fill_line(env, 0, line, part=1)

    dut._log.info("two-bit error in word 2, one-bit error in word 6")
    mark = env.cycle
    flip_data_bits(dut, env, set_index, way, [(2, [3, 40]), (6, [17])])
    env.poisoned[line] = 1 << 2
    env.read(0, line, mask=0xFF << 16)
    env.read(1, line, mask=0xFF << 48)
    env.read(2, line)
    await env.wait_idle()
    reports = reports_since(env.data_errs, mark)
    assert len(reports) == 3, reports
    for report in reports:
        assert (report["corrected"], report["uncorrectable"]) == (1 << 6, 1 << 2), report
        assert (report["set"], report["way"], report["word"]) == (set_index, way, 2), report
        assert report["syndrome"] == data_syndrome([3, 40]), report

    dut._log.info("partial write to word 5: self-fill keeps word 2 bad")
    env.write(0, line, random_data(rng), mask=0x0F << 40, part=1)
    await env.wait_idle()
    env.read(1, line, mask=0xFF << 16)
    env.read(1, line, mask=0xFF << 40)
    await env.wait_idle()
    assert outcome_names(commits_for(env, line, (OP_WRITE,))) == ["SELF_FILL"]

    dut._log.info("evict the dirty line: word 2 goes out with its strobes low")
    env.read(0, line_in_set(env, set_index, 1), part=1)
    await env.wait_idle()
    assert env.mem.writes and env.mem.writes[-1][1] == line, "dirty line not written back"

    dut._log.info("memory read error: every target and later hit gets err")
    bad_line = line_in_set(env, 10, 0)
    env.mem.error_lines.add(bad_line)
    env.poisoned[bad_line] = 0xFF
    env.read(0, bad_line, mask=0xFF)
    env.read(1, bad_line, mask=0xFF << 56)
    await env.wait_idle()
    env.read(2, bad_line, mask=0xFF << 8)
    await env.wait_idle()
    assert outcome_names(commits_for(env, bad_line, (OP_READ,))) == ["MISS", "MERGE", "HIT"]
    env.check()


@cocotb.test()
async def data_corrected_on_every_path(dut):
    """One-bit data errors are corrected on a hit, a self-fill, a merge into it, a write-back and a buffer hit."""
    env = SliceEnv(dut, latency=20)
    await env.start(way_mask=masks(p1=0x0001, p2=0x0002))
    rng = random.Random(23)
    set_index = 5
    line = line_in_set(env, set_index, 0)
    other = line_in_set(env, set_index, 1)
    way = await fill_line(env, 0, line, part=1)
    assert way == 0, way

    dut._log.info("hit: word 2 bit 9 and word 7 check bit 3, reported on every read")
    mark = env.cycle
    flip_data_bits(dut, env, set_index, way, [(2, [9]), (7, [WORD_W + 3])])
    env.read(0, line)
    await env.wait_idle()
    env.read(1, line, mask=0xFF)
    await env.wait_idle()
    reports = reports_since(env.data_errs, mark)
    assert [(r["corrected"], r["uncorrectable"]) for r in reports] == [(0x84, 0)] * 2, reports

    dut._log.info("self-fill: two bytes of word 2, with a read merging into it")
    mark = env.cycle
    env.write(2, line, random_data(rng), mask=0x3 << 16, part=1)
    env.read(3, line)
    await env.wait_idle()
    assert outcome_names(commits_for(env, line, (OP_WRITE,))) == ["SELF_FILL"]
    assert outcome_names(commits_for(env, line, (OP_READ,)))[-1] == "MERGE"
    reports = reports_since(env.data_errs, mark)
    assert [r["corrected"] for r in reports] == [0x84], reports
    mark = env.cycle
    env.read(0, line)
    await env.wait_idle()
    reports = reports_since(env.data_errs, mark)
    assert [r["corrected"] for r in reports] == [0x80], f"word 2 not rewritten by the self-fill: {reports}"

    dut._log.info("write-back and buffer hit: word 4 bit 63 in the dirty line")
    flip_data_bits(dut, env, set_index, way, [(4, [63])])
    mark = env.cycle
    env.read(0, other, part=1)
    await env.cycles(1)
    env.read(1, line, part=2)
    await env.wait_idle()
    reports = reports_since(env.data_errs, mark)
    assert [(r["corrected"], r["way"]) for r in reports] == [(0x90, 0)], reports
    assert env.mem.writes and env.mem.writes[-1][1] == line, "dirty line not written back"
    again = commits_for(env, line, (OP_READ,))[-1]
    assert outcome_names([again]) == ["MISS"] and again["src"] == SRC_WBUF, again
    env.check()
