"""Memory errors, poison and the write-back error log at the ports."""

import random

import cocotb

from llc_agents import TestbenchError
from llc_defs import BURST_INCR, BURST_WRAP, LINE_BYTES, REGS, RESP_OKAY, RESP_SLVERR, home_slice
from llc_env import LlcEnv, Registers
from llc_errors import (
    IRQ_WRITE_BACK,
    REPORT_ALLOWANCE,
    WB_OVERFLOW,
    WB_POISON,
    WB_RESP_ERR,
    WB_VALID,
    WORD_BYTES,
    WORDS_PER_BEAT,
    WORDS_PER_LINE,
    CommitWatch,
    IrqMonitor,
    MemoryMonitor,
    bytes_write,
    check_beats,
    clear_error_log,
    describe_log,
    error_log,
    expect,
    memory_word,
    read,
    read_words,
    word_write,
)
from llc_stimulus import Stimulus, scaled

SET_INDEX = 5


class ErrorBench:
    def __init__(self, env, seed_salt):
        self.env = env
        self.regs = Registers(env)
        self.rng = random.Random(env.seed + seed_salt)
        self.stim = Stimulus(env, self.rng)
        self.memory = MemoryMonitor(env)
        self.irq = IrqMonitor(env)
        self.watch = CommitWatch(env)
        self.next_tag = 0x40
        self.last_clear = env.cycle

    def line(self, slice_index, set_index=SET_INDEX):
        """A fresh line of the given slice and set."""
        self.next_tag += 1
        line = self.env.addr_for(slice_index, set_index % self.env.build.sets, self.next_tag) // LINE_BYTES
        self.watch.follow(line)
        return line

    async def send_all(self, pairs):
        for port, txn in pairs:
            self.env.send(port, txn)
        await self.env.drain()
        for _, txn in pairs:
            if not txn.write:
                check_beats(txn, "read")

    async def evict(self, slice_index, line, ident=7):
        """Leave only the line's way in partition 0's mask and miss once into its set."""
        env = self.env
        fills = self.watch.fills(line)
        if not fills:
            raise TestbenchError(f"line {line:#x} has no fill to evict")
        way = fills[-1]["way"]
        all_ways = (1 << env.build.ways) - 1
        expect(not await self.regs.set_way_mask(0, 1 << way), f"WAY_MASK[0] = {1 << way:#x}", "accepted",
               "PSLVERR")
        other = self.line(slice_index, line % env.build.sets)
        env.send(3, read(other * LINE_BYTES, 1, 5, ident=ident))
        await env.drain()
        expect(not await self.regs.set_way_mask(0, all_ways), f"WAY_MASK[0] = {all_ways:#x}", "accepted",
               "PSLVERR")
        misses = [record for record in self.watch.records[other] if record["outcome_name"] == "miss"]
        expect(misses and misses[0]["way"] == way and misses[0]["evict"],
               f"miss to line {other:#x} with only way {way} in the mask",
               f"a dirty eviction from way {way}", misses[:1])
        env.log.info("line %#x evicted from way %d of slice %d by line %#x in cycle %d", line, way,
                     slice_index, other, misses[0]["cycle"])
        return misses[0]["cycle"]

    def write_back(self, slice_index, line):
        writes = self.memory.of_line(slice_index, line)
        expect(len(writes) == 1, f"eviction of line {line:#x}", "one write-back on memory port "
               f"{slice_index}", f"{len(writes)}")
        write = writes[0]
        expect(len(write.beats) == 2 and write.b_cycle is not None, f"write-back of line {line:#x}",
               "two W beats and a B", write.describe())
        return write

    def check_strobes(self, write, poisoned, written):
        """WSTRB low for every poisoned word, high with the written data for every other word."""
        for word in range(WORDS_PER_LINE):
            strobe = write.word_strobed(word)
            if word in poisoned:
                expect(strobe == 0, f"write-back of line {write.line:#x}, poisoned word {word}",
                       "WSTRB 0x00", f"{strobe:#04x} ({write.describe()})")
            else:
                expect(strobe == 0xFF, f"write-back of line {write.line:#x}, good word {word}", "WSTRB 0xff",
                       f"{strobe:#04x} ({write.describe()})")
                value = written.get(word, memory_word(write.line, word))
                expect(write.word_data(word) == value, f"write-back of line {write.line:#x}, word {word}",
                       f"{value:#018x}", f"{write.word_data(word):#018x}")

    def check_irq_rise(self, what, earliest, latest):
        rises = self.irq.rises_after(earliest)
        expect(rises and rises[0] <= latest, what, f"irq rising in cycles {earliest} to {latest}",
               f"rises {self.irq.rises[-4:]}, irq now {self.irq.value}")
        early = [rise for rise in self.irq.rises if self.last_clear <= rise < earliest]
        expect(not early, what, f"irq low before cycle {earliest}", f"rose in cycle {early[0] if early else ''}")
        self.env.log.info("%s: irq rose in cycle %d", what, rises[0])

    async def clear_log(self):
        await clear_error_log(self.env)
        self.last_clear = self.env.cycle
        values = await error_log(self.env)
        expect(values["err_status"] & (WB_VALID | WB_OVERFLOW) == 0 and not values["irq_status"] & IRQ_WRITE_BACK,
               "error log cleared", "WB_VALID, WB_OVERFLOW and IRQ_STATUS bit 0 low", describe_log(values))
        return values

    def poison_memory(self, line, beats):
        home = self.env.mems[self.home(line)]
        home.read_error_lines[line] = set(beats)

    def heal_memory(self, line):
        self.env.mems[self.home(line)].read_error_lines.pop(line, None)

    def home(self, line):
        return home_slice(line, self.env.slices)


async def setup(dut, seed_salt, watchdog=5000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    bench = ErrorBench(env, seed_salt)
    values = await error_log(env)
    expect(values["irq_status"] == 0 and values["err_status"] == 0 and not bench.irq.value,
           "error log after reset", "IRQ_STATUS 0, ERR_STATUS 0, irq low", describe_log(values))
    return env, bench


@cocotb.test()
async def read_error_answers_by_covered_words(dut):
    env, bench = await setup(dut, 201)
    last = env.slices - 1

    # Poison beat 0 and merge four targets, a fifth replays
    line_a = bench.line(0)
    bench.poison_memory(line_a, {0})
    base = line_a * LINE_BYTES
    shapes_a = [
        (0, read(base, 1, 5, ident=1, resp=RESP_SLVERR)),
        (1, read(base + 32, 0, 5, ident=1)),
        (2, read(base + 3, 0, 0, ident=1, resp=RESP_SLVERR)),
        (3, read(base + 24, 3, 3, ident=1, resp=RESP_SLVERR)),
        (1, read(base + 56, 0, 3, ident=2)),
    ]
    env.log.info("line %#x: memory answers SLVERR on beat 0, %d reads", line_a, len(shapes_a))
    await bench.send_all(shapes_a)

    # Poison beat 1 in the last slice
    # The WRAP burst wraps inside beat 0, so it is answered OKAY.
    line_b = bench.line(last)
    bench.poison_memory(line_b, {1})
    base = line_b * LINE_BYTES
    shapes_b = [
        (0, read(base, 0, 5, ident=3)),
        (1, read(base + 40, 0, 2, ident=3, resp=RESP_SLVERR)),
        (2, read(base + 16, 1, 4, BURST_WRAP, ident=3)),
        (3, read(base + 16, 1, 4, BURST_INCR, ident=3, resp=RESP_SLVERR)),
        (0, read(base, 1, 5, ident=4, resp=RESP_SLVERR)),
    ]
    env.log.info("line %#x in slice %d: memory answers SLVERR on beat 1, %d reads", line_b, last, len(shapes_b))
    await bench.send_all(shapes_b)

    # Check one miss and one fill per line
    for line, shapes in ((line_a, shapes_a), (line_b, shapes_b)):
        outcomes = bench.watch.outcomes(line, "read")
        expect(outcomes.count("miss") == 1 and len(bench.watch.fills(line)) == 1,
               f"first reads of line {line:#x}", "one miss and one fill", f"outcomes {outcomes}")
        env.log.info("line %#x: read outcomes %s", line, " ".join(outcomes))

    # Read the resident lines again
    bench.heal_memory(line_a)
    bench.heal_memory(line_b)
    for line, shapes in ((line_a, shapes_a), (line_b, shapes_b)):
        again = []
        for port, txn in shapes:
            again.append((port, read(txn.addr, txn.length, txn.size, txn.burst, ident=5, resp=txn.expect_resp)))
        await bench.send_all(again)
        outcomes = bench.watch.outcomes(line, "read")[len(shapes):]
        expect(all(outcome == "hit" for outcome in outcomes), f"repeated reads of line {line:#x}", "hits",
               " ".join(outcomes))
    env.log.info("reads answered by covered words on miss, merge, replay and hit")
    env.finish()


@cocotb.test()
async def poisoned_write_back_keeps_memory_words(dut):
    env, bench = await setup(dut, 203)
    s = 0
    word = 5
    value = bench.rng.randrange(1 << 64)
    assert not await env.reg_write(REGS["irq_enable"], IRQ_WRITE_BACK)

    # Miss with an 8-byte write, both fill beats in error
    line = bench.line(s)
    bench.poison_memory(line, {0, 1})
    env.send(0, word_write(line, word, value, ident=1))
    await env.drain()
    fill = await bench.watch.wait_fill(line)
    bench.heal_memory(line)
    outcomes = bench.watch.outcomes(line, "write")
    expect(outcomes == ["miss"], f"8-byte write to line {line:#x}", "one miss", outcomes)
    env.log.info("line %#x: write missed, fill with both beats in error committed to way %d in cycle %d",
                 line, fill["way"], fill["cycle"])

    # Read the written word and a poisoned one
    good = read(line * LINE_BYTES + word * WORD_BYTES, 0, 3, ident=2)
    bad = read(line * LINE_BYTES + (word + 1) * WORD_BYTES, 0, 3, ident=2, resp=RESP_SLVERR)
    await bench.send_all([(1, good), (2, bad)])
    expect(read_words(good).get(word) == value, "read of the written word", f"{value:#x}", read_words(good))
    values = await error_log(env)
    expect(not values["irq_status"] & IRQ_WRITE_BACK and not bench.irq.value, "before the eviction",
           "IRQ_STATUS bit 0 and irq low", describe_log(values))

    # Evict the dirty line
    evict_cycle = await bench.evict(s, line)
    await env.drain_memory()
    write = bench.write_back(s, line)
    env.log.info("%s", write.describe())
    poisoned = set(range(WORDS_PER_LINE)) - {word}
    bench.check_strobes(write, poisoned, {word: value})
    expect(write.resp == RESP_OKAY, "write-back B", "OKAY", write.resp)

    # Check the log and irq
    bench.check_irq_rise("poisoned write-back", evict_cycle, write.b_cycle + REPORT_ALLOWANCE)
    values = await error_log(env)
    env.log.info("error log: %s", describe_log(values))
    flags = values["err_status"] & (WB_VALID | WB_OVERFLOW | WB_POISON | WB_RESP_ERR)
    expect(flags == WB_VALID | WB_POISON, "ERR_STATUS after a poisoned write-back",
           f"{WB_VALID | WB_POISON:#x}", f"{flags:#x}")
    expect(values["wb_addr"] == line * LINE_BYTES, "WB_ERR_ADDR", f"{line * LINE_BYTES:#x}",
           f"{values['wb_addr']:#x}")
    expect(values["irq_status"] & IRQ_WRITE_BACK and bench.irq.value, "IRQ_STATUS bit 0 and irq", "high",
           f"{values['irq_status']:#x}, irq {bench.irq.value}")
    await bench.clear_log()
    await env.cycles(4)
    expect(not bench.irq.value, "irq after clearing IRQ_STATUS bit 0", "low", bench.irq.value)

    # Reload from memory after the B
    reload = read(line * LINE_BYTES, 1, 5, ident=3)
    await bench.send_all([(0, reload)])
    words = read_words(reload)
    for index in range(WORDS_PER_LINE):
        wanted = value if index == word else memory_word(line, index)
        expect(words.get(index) == wanted, f"reload of line {line:#x}, word {index}", f"{wanted:#018x}",
               f"{words.get(index, 0):#018x}")
    sources = [record["src_name"] for record in bench.watch.records[line]
               if record["kind_name"] == "read" and record["outcome_name"] == "miss"]
    expect(sources == ["mem"], f"reload of line {line:#x}", "a miss fetched from memory", sources)
    env.log.info("reload of line %#x returned the memory words and the written word with OKAY", line)
    await env.drain_memory()
    env.finish()


@cocotb.test()
async def merged_writes_clear_poison(dut):
    env, bench = await setup(dut, 205, watchdog=6000)
    s = 0
    env.mems[s].read_latency = 300
    rng = bench.rng

    # Miss with a read, both fill beats in error
    line = bench.line(s)
    base = line * LINE_BYTES
    bench.poison_memory(line, {0, 1})
    first = env.send(0, read(base, 1, 5, ident=1, resp=RESP_SLVERR))
    while "miss" not in bench.watch.outcomes(line, "read"):
        await env.cycles(1)

    # Merge writes into the miss
    # Word 2 is written whole, word 5 in two halves and word 7 in part.
    word2 = rng.randrange(1 << 64)
    low5 = [rng.randrange(256) for _ in range(4)]
    high5 = [rng.randrange(256) for _ in range(4)]
    merged = [
        (1, word_write(line, 2, word2, ident=2)),
        (2, bytes_write(line, 40, low5, ident=2)),
        (3, bytes_write(line, 44, high5, ident=2)),
        (1, bytes_write(line, 56, [rng.randrange(256) for _ in range(3)], ident=3)),
    ]
    await bench.send_all(merged)
    outcomes = bench.watch.outcomes(line, "write")
    expect(outcomes == ["merge"] * len(merged), f"writes to line {line:#x} during its miss", "four merges",
           outcomes)
    await env.drain()
    check_beats(first, "read that allocated the miss")
    bench.heal_memory(line)
    await bench.watch.wait_fill(line)
    env.log.info("line %#x: four writes merged into a miss whose fill returned SLVERR on both beats", line)

    # Read merged and poisoned words
    word5 = int.from_bytes(bytes(low5 + high5), "little")
    checks = [
        (0, read(base + 2 * WORD_BYTES, 0, 3, ident=4)),
        (1, read(base + 5 * WORD_BYTES, 0, 3, ident=4)),
        (2, read(base + 7 * WORD_BYTES, 0, 3, ident=4, resp=RESP_SLVERR)),
        (3, read(base, 0, 3, ident=4, resp=RESP_SLVERR)),
        (0, read(base + 16, 0, 5, ident=5, resp=RESP_SLVERR)),
    ]
    await bench.send_all(checks)
    expect(read_words(checks[0][1]).get(2) == word2, "word 2 after merge", f"{word2:#x}", read_words(checks[0][1]))
    expect(read_words(checks[1][1]).get(5) == word5, "word 5 after two merges", f"{word5:#x}",
           read_words(checks[1][1]))

    # Overwrite whole words by write hits
    word0 = rng.randrange(1 << 64)
    word6 = rng.randrange(1 << 64)
    word7 = rng.randrange(1 << 64)
    pair = (word6 | word7 << 64).to_bytes(16, "little")
    await bench.send_all([(1, word_write(line, 0, word0, ident=6)),
                          (2, bytes_write(line, 48, list(pair), ident=6))])
    hits = bench.watch.outcomes(line, "write")[len(merged):]
    expect(hits == ["hit", "hit"], "whole-word writes to the resident line", "two hits", hits)
    after = [(0, read(base, 0, 3, ident=7)), (1, read(base + 48, 0, 4, ident=7)),
             (2, read(base + 8, 0, 3, ident=7, resp=RESP_SLVERR))]
    await bench.send_all(after)
    expect(read_words(after[0][1]).get(0) == word0, "word 0 after a write hit", f"{word0:#x}",
           read_words(after[0][1]))
    expect(read_words(after[1][1]) == {6: word6, 7: word7}, "words 6 and 7 after a write hit",
           f"{word6:#x} {word7:#x}", read_words(after[1][1]))

    # Evict with words 1, 3 and 4 poisoned
    assert not await env.reg_write(REGS["irq_enable"], IRQ_WRITE_BACK)
    evict_cycle = await bench.evict(s, line)
    await env.drain_memory()
    write = bench.write_back(s, line)
    env.log.info("%s", write.describe())
    written = {0: word0, 2: word2, 5: word5, 6: word6, 7: word7}
    bench.check_strobes(write, {1, 3, 4}, written)
    bench.check_irq_rise("write-back with three poisoned words", evict_cycle, write.b_cycle + REPORT_ALLOWANCE)
    values = await error_log(env)
    expect(values["err_status"] & (WB_VALID | WB_POISON) == WB_VALID | WB_POISON, "ERR_STATUS",
           "WB_VALID and WB_POISON", describe_log(values))

    # Reload from memory
    reload = read(base, 1, 5, ident=8)
    await bench.send_all([(0, reload)])
    words = read_words(reload)
    for index in range(WORDS_PER_LINE):
        wanted = written.get(index, memory_word(line, index))
        expect(words.get(index) == wanted, f"reload of line {line:#x}, word {index}", f"{wanted:#018x}",
               f"{words.get(index, 0):#018x}")
    env.log.info("merged and whole-word writes cleared the poison of words %s", sorted(written))
    env.finish()


@cocotb.test()
async def partial_write_keeps_poison(dut):
    env, bench = await setup(dut, 207)
    s = env.slices - 1
    rng = bench.rng

    # Fill a line with beat 0 in error
    line = bench.line(s)
    base = line * LINE_BYTES
    bench.poison_memory(line, {0})
    await bench.send_all([(0, read(base, 1, 5, ident=1, resp=RESP_SLVERR))])
    await bench.watch.wait_fill(line)
    bench.heal_memory(line)

    # Write two bytes into poisoned word 1
    data = [rng.randrange(256) for _ in range(2)]
    await bench.send_all([(1, bytes_write(line, 10, data, ident=2))])
    outcomes = bench.watch.outcomes(line, "write")
    expect(outcomes == ["self_fill"], "two-byte write to a poisoned resident word", "a self-fill", outcomes)
    await bench.watch.wait_fill(line, count=2)
    await bench.send_all([(2, read(base + 8, 0, 3, ident=3, resp=RESP_SLVERR)),
                          (3, read(base + 10, 0, 1, ident=3, resp=RESP_SLVERR)),
                          (0, read(base + 32, 0, 5, ident=3))])
    env.log.info("line %#x: word 1 still answers SLVERR after a partial write", line)

    # Evict the line
    # WSTRB stays low on words 0 to 3, so the two written bytes never reach memory.
    evict_cycle = await bench.evict(s, line)
    await env.drain_memory()
    write = bench.write_back(s, line)
    env.log.info("%s", write.describe())
    bench.check_strobes(write, set(range(WORDS_PER_BEAT)), {})
    values = await error_log(env)
    expect(values["err_status"] & (WB_VALID | WB_POISON) == WB_VALID | WB_POISON
           and values["wb_addr"] == base, "error log after the write-back",
           f"WB_VALID, WB_POISON, address {base:#x}", describe_log(values))
    expect(not bench.irq.value, "irq with IRQ_ENABLE 0", "low", bench.irq.value)
    env.log.info("write-back evicted in cycle %d logged, irq stays low while disabled", evict_cycle)

    # Reload from memory
    # The write-back dropped the two written bytes, so the flat memory check must expect the memory's own word.
    for index in range(2):
        env.shadow.bytes.pop(base + 10 + index, None)
    reload = read(base, 1, 5, ident=4)
    await bench.send_all([(1, reload)])
    words = read_words(reload)
    expect(words.get(1) == memory_word(line, 1), "reload of word 1", f"{memory_word(line, 1):#018x}",
           f"{words.get(1, 0):#018x}")
    env.finish()


@cocotb.test()
async def write_back_error_response_logged(dut):
    env, bench = await setup(dut, 209)
    stim = bench.stim
    other = env.slices - 1

    async def dirty_line(slice_index):
        line = bench.line(slice_index)
        write = stim.full_line_write(line, ident=1)
        await bench.send_all([(0, write)])
        await bench.watch.wait_fill(line)
        env.mems[slice_index].write_error_lines.add(line)
        values = {}
        for word in range(WORDS_PER_LINE):
            values[word] = int.from_bytes(bytes(write.written_bytes()[line * LINE_BYTES + word * WORD_BYTES + index]
                                                for index in range(WORD_BYTES)), "little")
        return line, values

    async def evict_with_error(slice_index):
        line, written = await dirty_line(slice_index)
        evict_cycle = await bench.evict(slice_index, line)
        await env.drain_memory()
        write = bench.write_back(slice_index, line)
        env.log.info("%s", write.describe())
        bench.check_strobes(write, set(), written)
        expect(write.resp == RESP_SLVERR, "memory B of the write-back", "SLVERR", write.resp)
        return line, write, evict_cycle

    # Log a first error with irq disabled
    line1, write1, _ = await evict_with_error(0)
    await env.cycles(REPORT_ALLOWANCE)
    values = await error_log(env)
    env.log.info("after the first error: %s", describe_log(values))
    flags = values["err_status"] & (WB_VALID | WB_OVERFLOW | WB_POISON | WB_RESP_ERR)
    expect(flags == WB_VALID | WB_RESP_ERR, "ERR_STATUS after a write-back error response",
           f"{WB_VALID | WB_RESP_ERR:#x}", f"{flags:#x}")
    expect(values["wb_addr"] == line1 * LINE_BYTES, "WB_ERR_ADDR", f"{line1 * LINE_BYTES:#x}",
           f"{values['wb_addr']:#x}")
    expect(values["irq_status"] & IRQ_WRITE_BACK, "IRQ_STATUS bit 0", "set", f"{values['irq_status']:#x}")
    expect(not bench.irq.rises, "irq with IRQ_ENABLE 0", "never high", f"rose in cycles {bench.irq.rises}")

    # Enable and clear the interrupt
    assert not await env.reg_write(REGS["irq_enable"], IRQ_WRITE_BACK)
    expect(bench.irq.value, "irq after IRQ_ENABLE bit 0 is set", "high", bench.irq.value)
    assert not await env.reg_write(REGS["irq_status"], IRQ_WRITE_BACK)
    expect(not bench.irq.value, "irq after IRQ_STATUS bit 0 is cleared", "low", bench.irq.value)
    bench.last_clear = env.cycle

    # Overflow on a second error
    line2, write2, _ = await evict_with_error(other)
    bench.check_irq_rise("second write-back error", write2.b_cycle, write2.b_cycle + REPORT_ALLOWANCE)
    values = await error_log(env)
    env.log.info("after the second error: %s", describe_log(values))
    flags = values["err_status"] & (WB_VALID | WB_OVERFLOW)
    expect(flags == WB_VALID | WB_OVERFLOW, "ERR_STATUS after an error while WB_VALID is set",
           f"{WB_VALID | WB_OVERFLOW:#x}", f"{flags:#x}")
    expect(values["wb_addr"] == line1 * LINE_BYTES, "WB_ERR_ADDR after the overflow",
           f"{line1 * LINE_BYTES:#x} (first error kept)", f"{values['wb_addr']:#x}")

    # Log a new error after clearing
    await bench.clear_log()
    await env.cycles(4)
    expect(not bench.irq.value, "irq after the log is cleared", "low", bench.irq.value)
    line3, write3, _ = await evict_with_error(0)
    bench.check_irq_rise("third write-back error", write3.b_cycle, write3.b_cycle + REPORT_ALLOWANCE)
    values = await error_log(env)
    env.log.info("after the third error: %s", describe_log(values))
    flags = values["err_status"] & (WB_VALID | WB_OVERFLOW | WB_POISON | WB_RESP_ERR)
    expect(flags == WB_VALID | WB_RESP_ERR, "ERR_STATUS after clearing and a new error",
           f"{WB_VALID | WB_RESP_ERR:#x}", f"{flags:#x}")
    expect(values["wb_addr"] == line3 * LINE_BYTES, "WB_ERR_ADDR of the third error", f"{line3 * LINE_BYTES:#x}",
           f"{values['wb_addr']:#x}")
    env.log.info("write-back errors on lines %#x, %#x and %#x logged, overflow and interrupt checked",
                 line1, line2, line3)
    env.finish()


@cocotb.test()
async def write_back_errors_reported_together(dut):
    env, bench = await setup(dut, 211)
    assert not await env.reg_write(REGS["irq_enable"], IRQ_WRITE_BACK)

    async def held_error(slice_index):
        """A dirty line whose write-back will get SLVERR, evicted while memory holds its B."""
        line = bench.line(slice_index)
        await bench.send_all([(0, bench.stim.full_line_write(line, ident=1))])
        await bench.watch.wait_fill(line)
        env.mems[slice_index].write_error_lines.add(line)
        await bench.evict(slice_index, line)
        return line

    async def release_together(pairs):
        """Hold the B of every write-back until all are written, then answer them in one cycle."""
        start = env.cycle
        while not all(any(write.addr // LINE_BYTES == line for write in env.mems[s].bs) for s, line in pairs):
            if env.cycle - start > 2000:
                raise TestbenchError(f"write-backs of {pairs} not written within 2000 cycles")
            await env.cycles(1)
        release = env.cycle + 8
        for s, line in pairs:
            for write in env.mems[s].bs:
                if write.addr // LINE_BYTES == line:
                    write.accept_cycle = release
            env.mems[s].write_latency = 4
        await env.drain_memory()
        writes = [bench.write_back(s, line) for s, line in pairs]
        return writes

    def hold_b(slices):
        for s in slices:
            env.mems[s].write_latency = 100000

    # Two errors of one slice back to back
    s = 0
    hold_b([s])
    first = await held_error(s)
    second_line = await held_error(s)
    writes = await release_together([(s, first), (s, second_line)])
    expect(abs(writes[0].b_cycle - writes[1].b_cycle) == 1, "memory B of two held write-backs of one slice",
           "in consecutive cycles", [write.describe() for write in writes])
    logged = writes[0] if writes[0].b_cycle <= writes[1].b_cycle else writes[1]
    await env.cycles(REPORT_ALLOWANCE)
    values = await error_log(env)
    env.log.info("two errors in slice %d: %s", s, describe_log(values))
    expect(values["err_status"] & (WB_VALID | WB_OVERFLOW | WB_RESP_ERR) == WB_VALID | WB_OVERFLOW | WB_RESP_ERR,
           "ERR_STATUS after two write-back errors", "WB_VALID, WB_OVERFLOW and WB_RESP_ERR", describe_log(values))
    expect(values["wb_addr"] == logged.addr, "WB_ERR_ADDR after two write-back errors",
           f"{logged.addr:#x} (first B)", f"{values['wb_addr']:#x}")
    expect(bench.irq.value, "irq", "high", bench.irq.value)
    await bench.clear_log()

    # Errors of two slices in one cycle
    if env.slices < 2:
        env.log.info("build has one slice: the two-slice case does not apply")
        env.finish()
        return
    low, high = env.slices - 2, env.slices - 1
    hold_b([low, high])
    high_line = await held_error(high)
    low_line = await held_error(low)
    writes = await release_together([(high, high_line), (low, low_line)])
    expect(writes[0].b_cycle == writes[1].b_cycle, "memory B of write-backs in two slices", "one cycle",
           [write.describe() for write in writes])
    await env.cycles(REPORT_ALLOWANCE)
    values = await error_log(env)
    env.log.info("errors in slices %d and %d in cycle %d: %s", low, high, writes[0].b_cycle, describe_log(values))
    expect(values["err_status"] & (WB_VALID | WB_OVERFLOW) == WB_VALID | WB_OVERFLOW,
           "ERR_STATUS after errors of two slices in one cycle", "WB_VALID and WB_OVERFLOW", describe_log(values))
    expect(values["wb_addr"] == low_line * LINE_BYTES, "WB_ERR_ADDR after errors of two slices in one cycle",
           f"{low_line * LINE_BYTES:#x} (slice {low})", f"{values['wb_addr']:#x}")
    env.finish()


@cocotb.test()
async def random_traffic_with_memory_errors(dut):
    env, bench = await setup(dut, 213, watchdog=6000)
    env.progress_every = 2000
    rng = bench.rng
    stim = bench.stim
    if env.scoreboard is None:
        raise TestbenchError("this test needs the scoreboard: read data after poison cannot be checked without it")

    # Leave the data to the scoreboard, because the flat memory check cannot follow bytes that a poisoned
    # write-back drops.
    env.check_data = False
    assert not await env.reg_write(REGS["irq_enable"], IRQ_WRITE_BACK)

    # Set up memory errors, latency and stalls
    pool = []
    for s in range(env.slices):
        for set_index in (2, 9):
            for tag in range(env.build.ways + 3):
                pool.append(env.addr_for(s, set_index % env.build.sets, 0x300 + tag) // LINE_BYTES)
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.7
        mem.aw_ready_prob = 0.6
        mem.w_ready_prob = 0.7
        mem.read_error_prob = 0.15
    error_lines = set(rng.sample(pool, max(1, len(pool) // 8)))
    for line in error_lines:
        env.mems[bench.home(line)].write_error_lines.add(line)
    for port in env.ports:
        port.rready_fn = lambda cycle, rng=port.rng: rng.random() < 0.8
        port.bready_fn = lambda cycle, rng=port.rng: rng.random() < 0.7
        port.ar_gap = 0.3
        port.aw_gap = 0.3

    # Send random reads and writes
    # Any read may be answered SLVERR, and the scoreboard decides which must be.
    total = scaled(800)
    for index in range(total):
        txn = stim.burst(rng.choice(pool), rng.random() < 0.45, ident=rng.randrange(8), user=rng.randrange(32),
                         density=rng.choice([1.0, 0.5, 0.1]))
        txn.error_allowed = not txn.write
        env.send(rng.randrange(4), txn)
        if index % 100 == 99:
            await env.drain()
            env.log.info("random traffic with errors: %d of %d done", index + 1, total)
    await env.drain()
    await env.drain_memory()

    # Count the errors seen at the ports
    slverr_reads = sum(1 for txn in env.txns if not txn.write and txn.resp == RESP_SLVERR)
    reported = []
    for s in range(env.slices):
        for write in bench.memory.write_backs[s]:
            poisoned = any(write.word_strobed(word) != 0xFF for word in range(WORDS_PER_LINE))
            if poisoned or write.resp != RESP_OKAY:
                reported.append((write.b_cycle, s, write, poisoned))
    poisoned_count = sum(1 for entry in reported if entry[3])
    response_count = sum(1 for entry in reported if entry[2].resp != RESP_OKAY)
    env.log.info("%d reads answered SLVERR, %d write-backs with poison, %d with an error response, %d in all",
                 slverr_reads, poisoned_count, response_count, bench.memory.count())
    expect(slverr_reads and poisoned_count and response_count, "random traffic with memory errors",
           "SLVERR reads, poisoned write-backs and write-back error responses", (slverr_reads, poisoned_count,
                                                                               response_count))

    # Check the log
    # The report point of a write-back is not specified, so reports a few cycles apart may be logged in
    # either order.
    reported.sort(key=lambda entry: (entry[0], entry[1]))
    first_cycle = reported[0][0]
    candidates = {entry[2].addr for entry in reported if entry[0] - first_cycle <= 4}
    values = await error_log(env)
    env.log.info("error log: %s", describe_log(values))
    expect(values["err_status"] & WB_VALID and values["wb_addr"] in candidates, "WB_ERR_ADDR after random errors",
           f"one of {sorted(hex(addr) for addr in candidates)}", f"{values['wb_addr']:#x}")
    expect(bool(values["err_status"] & WB_OVERFLOW) == (len(reported) > 1), "WB_OVERFLOW after random errors",
           len(reported) > 1, describe_log(values))
    expect(bench.irq.value and values["irq_status"] & IRQ_WRITE_BACK, "irq after random errors", "high",
           describe_log(values))
    env.finish()


@cocotb.test()
async def poison_travels_through_write_back_buffer(dut):
    env, bench = await setup(dut, 215)
    s = env.slices - 1
    word = 2
    value = bench.rng.randrange(1 << 64)

    # Miss with an 8-byte write, both fill beats in error
    line = bench.line(s)
    base = line * LINE_BYTES
    bench.poison_memory(line, {0, 1})
    await bench.send_all([(0, word_write(line, word, value, ident=1))])
    await bench.watch.wait_fill(line)
    bench.heal_memory(line)

    # Evict while memory refuses writes, then miss on the line again
    env.mems[s].stall_writes_until = env.cycle + 800
    await bench.evict(s, line)
    reads = [(1, read(base + word * WORD_BYTES, 0, 3, ident=2)),
             (2, read(base, 0, 3, ident=2, resp=RESP_SLVERR)),
             (3, read(base, 1, 5, ident=2, resp=RESP_SLVERR))]
    await bench.send_all(reads)
    expect(read_words(reads[0][1]).get(word) == value, "read of the written word from the buffer", f"{value:#x}",
           read_words(reads[0][1]))
    sources = [record["src_name"] for record in bench.watch.records[line]
               if record["kind_name"] == "read" and record["outcome_name"] == "miss"]
    expect(sources == ["wbuf"], f"miss on line {line:#x} while its write-back waits", "fetched from the buffer",
           sources)
    expect(not bench.memory.of_line(s, line), f"write-back of line {line:#x} while memory refuses writes",
           "not yet issued", [write.describe() for write in bench.memory.of_line(s, line)])
    env.log.info("line %#x refilled from the write-back buffer with its poison", line)

    # Let the write-back go and read the resident line again
    while env.cycle < env.mems[s].stall_writes_until:
        await env.cycles(1)
    await env.drain_memory()
    write = bench.write_back(s, line)
    bench.check_strobes(write, set(range(WORDS_PER_LINE)) - {word}, {word: value})
    again = [(0, read(base + word * WORD_BYTES, 0, 3, ident=3)), (1, read(base + 56, 0, 3, ident=3,
                                                                            resp=RESP_SLVERR))]
    await bench.send_all(again)
    env.log.info("%s", write.describe())
    env.finish()


@cocotb.test()
async def status_clear_meets_new_error(dut):
    env, bench = await setup(dut, 217)
    s = 0
    mem = env.mems[s]
    assert not await env.reg_write(REGS["irq_enable"], IRQ_WRITE_BACK)

    async def held_error():
        line = bench.line(s)
        await bench.send_all([(0, bench.stim.full_line_write(line, ident=1))])
        await bench.watch.wait_fill(line)
        mem.write_error_lines.add(line)
        mem.write_latency = 100000
        await bench.evict(s, line)
        start = env.cycle
        while not any(write.addr // LINE_BYTES == line for write in mem.bs):
            if env.cycle - start > 2000:
                raise TestbenchError(f"write-back of line {line:#x} not written within 2000 cycles")
            await env.cycles(1)
        return line

    def release(line, cycle):
        for write in mem.bs:
            if write.addr // LINE_BYTES == line:
                write.accept_cycle = cycle
        mem.write_latency = 4

    async def status_clear():
        """Clear IRQ_STATUS bit 0 and return the cycle of the access phase."""
        request = env.apb.submit(True, REGS["irq_status"], IRQ_WRITE_BACK)
        while not request["event"].is_set():
            await env.cycles(1)
        return request["cycle"]

    # Measure the delay from B to irq and from the clear to irq
    line = await held_error()
    release(line, env.cycle + 4)
    await env.drain_memory()
    write = bench.write_back(s, line)
    rise = bench.irq.rises_after(write.b_cycle)
    expect(rise, "write-back error response", "irq rising", bench.irq.rises[-3:])
    event_delay = rise[0] - write.b_cycle
    access = await status_clear()
    await env.cycles(8)
    fall = [cycle for cycle in bench.irq.falls if cycle >= access]
    expect(fall and not bench.irq.value, "W1C of IRQ_STATUS bit 0", "irq falling", bench.irq.falls[-3:])
    clear_delay = fall[0] - access
    submitted = env.cycle
    access = await status_clear()
    submit_to_access = access - submitted
    env.log.info("irq rises %d cycles after the B and falls %d cycles after the clear", event_delay, clear_delay)

    # Sweep the B around the cycle in which the clear takes effect
    for offset in range(-2, 3):
        await clear_error_log(env)
        line = await held_error()
        start = env.cycle + 16
        b_cycle = start + submit_to_access + clear_delay - event_delay + offset
        release(line, b_cycle)
        while env.cycle < start:
            await env.cycles(1)
        access = await status_clear()
        await env.drain_memory()
        write = bench.write_back(s, line)
        expect(access == start + submit_to_access and write.b_cycle == b_cycle, "alignment of B and clear",
               f"access {start + submit_to_access}, B {b_cycle}", f"access {access}, B {write.b_cycle}")
        status = await env.reg_read(REGS["irq_status"]) & IRQ_WRITE_BACK
        wanted = IRQ_WRITE_BACK if offset >= 0 else 0
        env.log.info("B %+d cycles from the clear: IRQ_STATUS bit 0 is %d", offset, status)
        expect(status == wanted, f"error reported {offset:+d} cycles from the W1C of IRQ_STATUS bit 0",
               f"bit 0 = {wanted}", f"bit 0 = {status}")
    env.finish()
