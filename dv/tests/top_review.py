"""Design-review cases and corner cases that are visible at the ports."""

import random

import cocotb

from llc_agents import Txn, make_write
from llc_defs import BURST_INCR, LINE_BYTES, RESP_SLVERR, home_slice
from llc_env import LlcEnv, Registers
from llc_stimulus import Stimulus


async def setup(dut, watchdog=4000):
    env = LlcEnv(dut)
    env.watchdog_cycles = watchdog
    await env.start()
    return env, Stimulus(env, random.Random(env.seed + 71))


def partial_write(line, offset, values, ident=0, user=0):
    """Single-beat write of a few bytes, so it covers part of a 64-bit word."""
    addr = line * LINE_BYTES + offset
    data = {addr + index: value for index, value in enumerate(values)}
    return make_write(addr & ~31, data, 0, 5, BURST_INCR, id=ident, user=user)


@cocotb.test()
async def same_line_back_to_back(dut):
    env, stim = await setup(dut)

    # A miss and a read of its line presented in the same cycle on two ports, for every slice
    for s in range(env.slices):
        for line in env.lines_in_slice(s, 4, start=0x2000000 + 64 * s):
            env.send(0, stim.full_line_read(line, ident=1))
            env.send(1, stim.full_line_read(line, ident=1))
            env.send(2, stim.burst(line, True, ident=1))
            env.send(3, stim.full_line_read(line, ident=1))
    await env.drain()
    env.log.info("same-line pairs done on %d slices", env.slices)
    await env.end()


@cocotb.test()
async def read_of_line_in_write_back_buffer(dut):
    env, stim = await setup(dut, watchdog=8000)
    ways = env.build.ways
    set_index = 9 % env.build.sets

    # Dirty every way of one set, then miss into it while memory refuses writes
    for s in range(env.slices):
        lines = [env.addr_for(s, set_index, tag + 1) // 64 for tag in range(ways)]
        for line in lines:
            env.send(0, stim.full_line_write(line, ident=2))
        await env.drain()
        env.mems[s].stall_writes_until = env.cycle + 600
        newcomers = [env.addr_for(s, set_index, 200 + tag) // 64 for tag in range(3)]
        for index, line in enumerate(newcomers):
            env.send(1, stim.full_line_read(line, ident=3))

        # Read every old line right away: evicted ones must come from the buffer, not from memory
        for round_index in range(3):
            for line in lines:
                env.send(2 + round_index % 2, stim.full_line_read(line, ident=4))
            await env.cycles(40)
        await env.drain()
        evictions = [record for record in env.commits if record["slice"] == s and record["evict"]]
        from_buffer = [record for record in env.commits if record["slice"] == s and record["src_name"] == "wbuf"]
        env.log.info("slice %d: %d dirty evictions, %d misses served from the write-back buffer", s,
                     len(evictions), len(from_buffer))
    await env.drain_memory()
    await env.end()


@cocotb.test()
async def write_merged_just_before_fill(dut):
    env, stim = await setup(dut)
    for mem in env.mems:
        mem.read_latency = 100
    rng = random.Random(env.seed + 73)

    # Sweep the write across the cycles around the fill of a read miss to the same line
    base = env.lines_in_slice(0, 64, start=0x2100000)
    for index, delay in enumerate(range(88, 118)):
        line = base[index]
        read = env.send(0, stim.full_line_read(line, ident=1))
        while read.accept_cycle is None:
            await env.cycles(1)
        target = read.accept_cycle + delay
        while env.cycle < target:
            await env.cycles(1)
        env.send(1, partial_write(line, rng.randrange(60), [rng.randrange(256) for _ in range(3)], ident=2))
        env.send(1, stim.burst(line, True, (8 * rng.randrange(8), 0, 3, BURST_INCR), ident=2))
        await env.drain()
        env.send(2, stim.full_line_read(line, ident=3))
        await env.drain()
    env.log.info("writes merged at 30 offsets around the fill")
    await env.end()


@cocotb.test()
async def four_targets_then_partial_write(dut):
    env, stim = await setup(dut)
    rng = random.Random(env.seed + 75)

    # Four reads merge into one miss, a fifth replays, then a partial write and a read follow
    for s in range(env.slices):
        for line in env.lines_in_slice(s, 3, start=0x2200000 + 32 * s):
            for port in range(4):
                env.send(port, stim.full_line_read(line, ident=5))
            env.send(0, stim.full_line_read(line, ident=6))
            env.send(1, partial_write(line, rng.randrange(62), [rng.randrange(256) for _ in range(2)], ident=7))
            env.send(2, stim.full_line_read(line, ident=7))
    await env.drain()
    merges = sum(1 for record in env.commits if record["outcome_name"] == "merge")
    self_fills = sum(1 for record in env.commits if record["outcome_name"] == "self_fill")
    env.log.info("%d merges and %d self-fills seen", merges, self_fills)
    await env.end()


@cocotb.test()
async def one_way_mask_with_every_mshr_busy(dut):
    env, stim = await setup(dut, watchdog=8000)
    regs = Registers(env)
    rng = random.Random(env.seed + 77)
    for mem in env.mems:
        mem.read_latency = 150

    # One way for partition 0, more misses than MSHRs, several per set
    assert not await regs.set_way_mask(0, 0x1)
    for user in range(64):
        await regs.set_part(user, 0)
    count = 2 * env.build.mshrs
    sets = [rng.randrange(env.build.sets) for _ in range(count // 4)]
    lines = [env.addr_for(0, rng.choice(sets), 300 + index) // 64 for index in range(count)]
    for index, line in enumerate(lines):
        env.send(index % 4, stim.burst(line, rng.random() < 0.3, ident=index % 8))
    await env.drain()
    replays = sum(1 for record in env.commits if record["outcome_name"] == "replay")
    env.log.info("%d requests through one way of slice 0, %d replays", count, replays)
    await env.end()


@cocotb.test()
async def all_ways_at_cost_three_while_hit_raises_one(dut):
    env, stim = await setup(dut)
    ways = env.build.ways
    set_index = 11 % env.build.sets
    resident = {}
    victims = []

    # Note the line that each miss into the set brings into its way
    def track(record):
        if record["slice"] == 0 and record["outcome_name"] == "miss" and record["line"] % env.build.sets == set_index:
            resident[record["way"]] = record["line"]
            victims.append(record["way"])

    env.commit_hooks.append(track)

    async def hit(lines, times):
        for _ in range(times):
            for line in lines:
                env.send(1, stim.full_line_read(line, ident=2))
            await env.drain()

    # Fill every way of one set of slice 0
    for tag in range(ways):
        env.send(0, stim.full_line_read(env.addr_for(0, set_index, tag + 1) // LINE_BYTES, ident=1))
    await env.drain()

    # Raise every way to cost 3 but one, then hit that one from 2 to 3 with a miss into the set one cycle
    # behind. The first round does not know that way's cost, so it hits it three times as well.
    rounds = 4
    behind = 0
    for round_index in range(rounds):
        lines = [resident[way] for way in sorted(resident)]
        raised = next(resident[way] for way in sorted(resident) if way != victims[-1])
        await hit([line for line in lines if line != raised], 3)
        await hit([raised], 3 if round_index == 0 else 2)
        first = env.send(3, stim.full_line_read(raised, ident=3))
        await env.cycles(1)
        newcomer = env.addr_for(0, set_index, 500 + round_index) // LINE_BYTES
        second = env.send(2, stim.full_line_read(newcomer, ident=4))
        await env.drain()

        # Count the rounds in which the miss committed right behind the hit
        hit_record, miss_record = first.commits[-1], second.commits[-1]
        if (hit_record["outcome_name"], miss_record["outcome_name"]) == ("hit", "miss") and \
                miss_record["cycle"] == hit_record["cycle"] + 1:
            behind += 1
    env.log.info("%d of %d misses committed one cycle behind a hit in their set", behind, rounds)
    assert behind, "no miss committed in the cycle after a hit in its set"
    await env.end()


@cocotb.test()
async def memory_read_error_poisons_words(dut):
    env, stim = await setup(dut)
    line = env.lines_in_slice(0, 1, start=0x2300000)[0]
    mem = env.mems[0]

    # The first beat of the fill comes back with an error: every read of those words answers SLVERR
    mem.read_error_lines[line] = {0}
    first = stim.full_line_read(line, ident=1)
    first.expect_resp = RESP_SLVERR
    env.send(0, first)
    await env.drain()
    del mem.read_error_lines[line]
    clean_half = Txn(False, line * LINE_BYTES + 32, 0, 5, BURST_INCR, id=1)
    env.send(0, clean_half)
    await env.drain()

    # A partial write to a clean word keeps the poison of the others
    env.send(1, partial_write(line, 40, [0x5A, 0xA5], ident=2))
    await env.drain()
    again = stim.full_line_read(line, ident=1)
    again.expect_resp = RESP_SLVERR
    env.send(0, again)
    await env.drain()
    env.log.info("poisoned words answered SLVERR before and after a partial write")
    await env.end()


async def evict_through_one_way(env, regs, stim, line, way, tag_base):
    """Evict a line by a miss into its set while its way is the only one partition 0 may take."""
    assert not await regs.set_way_mask(0, 1 << way)
    set_index = line % env.build.sets
    s = home_slice(line, env.slices)
    env.send(0, stim.full_line_read(env.addr_for(s, set_index, tag_base) // LINE_BYTES, ident=9))
    await env.drain()
    await env.drain_memory()
    assert not await regs.set_way_mask(0, (1 << env.build.ways) - 1)


@cocotb.test()
async def write_back_errors_are_logged(dut):
    env, stim = await setup(dut, watchdog=6000)
    regs = Registers(env)
    rng = random.Random(env.seed + 79)
    for user in range(64):
        await regs.set_part(user, 0)
    assert not await regs.write("irq_enable", 0x1)
    ways_of = {}
    env.commit_hooks.append(lambda record: ways_of.__setitem__(record["line"], record["way"])
                            if record["outcome_name"] == "miss" else None)

    # A dirty line whose write-back memory answers with an error
    line = env.lines_in_slice(0, 1, start=0x2400000)[0]
    env.send(0, stim.full_line_write(line, ident=1))
    await env.drain()
    env.mems[0].write_error_lines.add(line)
    await evict_through_one_way(env, regs, stim, line, ways_of[line], 600)
    env.mems[0].write_error_lines.discard(line)
    await env.cycles(8)
    status = await regs.read("err_status")
    address = await regs.read("wb_err_addr_lo") | (await regs.read("wb_err_addr_hi") & 0xFFFF) << 32
    irq_status = await regs.read("irq_status")
    env.log.info("write-back error: ERR_STATUS %#x, address %#x, IRQ_STATUS %#x, irq %d", status, address,
                 irq_status, int(dut.irq.value))
    assert status >> 8 & 1 and status >> 11 & 1, f"ERR_STATUS {status:#x} lacks WB_VALID and WB_RESP_ERR"
    assert address == line * LINE_BYTES, f"logged address {address:#x}, expected {line * LINE_BYTES:#x}"
    assert irq_status & 1 and int(dut.irq.value) == 1, "interrupt not raised"

    # Clearing the status drops the interrupt
    assert not await regs.write("irq_status", 0x1)
    assert not await regs.write("err_status", 0x300)
    assert int(dut.irq.value) == 0, "irq still high after IRQ_STATUS was cleared"

    # A line with poisoned words: the write-back leaves their strobes low and is logged
    poisoned = env.lines_in_slice(0, 1, start=0x2500000)[0]
    env.mems[0].read_error_lines[poisoned] = {0}
    first = stim.full_line_read(poisoned, ident=2)
    first.expect_resp = RESP_SLVERR
    env.send(0, first)
    await env.drain()
    del env.mems[0].read_error_lines[poisoned]
    env.send(0, partial_write(poisoned, 44, [rng.randrange(256) for _ in range(3)], ident=2))
    await env.drain()
    mark = len(env.events)
    await evict_through_one_way(env, regs, stim, poisoned, ways_of[poisoned], 700)
    strobes = [event[4] for event in env.events[mark:] if event[0] == "mem_w" and event[2] == 0]
    env.log.info("poisoned write-back strobes %s", [hex(value) for value in strobes])
    assert strobes and strobes[0] == 0, "poisoned words were written to memory"
    status = await regs.read("err_status")
    assert status >> 8 & 1 and status >> 10 & 1, f"ERR_STATUS {status:#x} lacks WB_VALID and WB_POISON"

    # Memory kept its own data for the poisoned words, so the line reads back clean
    env.send(1, stim.full_line_read(poisoned, ident=3))
    await env.drain()
    await env.end()
