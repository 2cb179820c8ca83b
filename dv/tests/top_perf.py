"""Measurements against the requirements' targets."""

import os
import random

import cocotb

from llc_agents import TestbenchError, Txn
from llc_defs import BURST_INCR, LINE_BYTES
from llc_env import PART_MAP_PER_REG, LlcEnv
from llc_stimulus import Stimulus
from model_registers import REG_PART_MAP_BASE, REG_QDEPTH_WEIGHT, REG_THRESH_SCOPE

SCALE = float(os.environ.get("BW_TB_SCALE", "1"))
LATENCY_TARGET = 12
HIT_THROUGHPUT_TARGET = 0.90
STREAM_TARGET = 0.85
B_RATE_TARGET = 0.90
MEMORY_LATENCY = 100
B_LATENCY = 10
ONE_ID_LINES = 384
WEIGHT = 16


def report(env, rows, header):
    env.log.info(header)
    for row in rows:
        env.log.info("  %s", row)


async def start_env(dut, scope, weight=0):
    """Start the environment; in partition scope the requesters are spread over every partition."""
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    if weight:
        assert not await env.reg_write(REG_QDEPTH_WEIGHT, weight), "QDEPTH_WEIGHT write refused"
        env.log.info("queue depth weight %d", weight)
    if scope:
        parts = env.build.parts
        for register in range(64 // PART_MAP_PER_REG):
            value = sum(((register * PART_MAP_PER_REG + field) % parts) << 4 * field
                        for field in range(PART_MAP_PER_REG))
            assert not await env.reg_write(REG_PART_MAP_BASE + 4 * register, value)
        assert not await env.reg_write(REG_THRESH_SCOPE, scope), "THRESH_SCOPE write refused"
        env.log.info("partition scope, requesters spread over %d partitions", parts)
    return env


def scope_name(scope, weight=0):
    return (", partition scope" if scope else "") + (f", weight {weight}" if weight else "")


def steady_rate(cycles, lanes):
    """Events per lane and cycle between the 10% and 90% points of the events, away from ramp and tail."""
    cycles = sorted(cycles)
    first = cycles[len(cycles) // 10]
    last = cycles[len(cycles) * 9 // 10]
    count = sum(1 for cycle in cycles if first <= cycle < last)
    window = max(1, last - first)
    return count / (lanes * window), count, window


def r_beat_cycles(txns):
    return [cycle for txn in txns for cycle, _, _, _ in txn.read_beats]


def b_cycles(txns):
    return [txn.done_cycle for txn in txns]


async def preload(env, stim, lines):
    """Make lines resident with full-line writes, which need no fetch."""
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 32))
        if index % 512 == 511:
            await env.drain()
    await env.drain()
    await env.drain_memory()


async def read_hit_latency(dut, scope, weight=0):
    env = await start_env(dut, scope, weight)
    stim = Stimulus(env, random.Random(env.seed))

    # One resident line per slice, read alone from every port
    lines = [env.lines_in_slice(s, 1, start=0xA00000 + 16 * s)[0] for s in range(env.slices)]
    await preload(env, stim, lines)
    worst = 0
    rows = []
    for port in range(4):
        figures = []
        for s, line in enumerate(lines):
            txn = env.send(port, stim.full_line_read(line, ident=5, user=port + 4 * s))
            await env.drain()
            await env.cycles(20)
            latency = txn.first_cycle - txn.accept_cycle
            figures.append(latency)
            worst = max(worst, latency)
        rows.append(f"port {port}: " + " ".join(f"s{s}={value}" for s, value in enumerate(figures)))
    report(env, rows, f"idle read-hit latency{scope_name(scope, weight)}, AR handshake to first R beat "
                      f"(target at most {LATENCY_TARGET})")
    env.log.info("idle read-hit latency%s: worst %d cycles, target %d", scope_name(scope, weight), worst,
                 LATENCY_TARGET)
    await env.end()
    assert worst <= LATENCY_TARGET, f"read-hit latency {worst} cycles exceeds {LATENCY_TARGET}"


@cocotb.test()
async def idle_read_hit_latency(dut):
    await read_hit_latency(dut, 0)


@cocotb.test()
async def idle_read_hit_latency_partition_scope(dut):
    await read_hit_latency(dut, 1)


@cocotb.test()
async def idle_read_hit_latency_weighted(dut):
    await read_hit_latency(dut, 0, WEIGHT)


async def hit_throughput(env, beats_per_read):
    rng = random.Random(env.seed + 41)
    stim = Stimulus(env, rng)
    env.check_data = True

    # Resident lines with uniform addresses, far fewer than any slice holds
    count = min(2048, env.slices * env.build.sets * env.build.ways // 4)
    base = 0xB00000
    lines = [base + index for index in range(count)]
    await preload(env, stim, lines)
    env.log.info("%d lines preloaded", count)

    # Keep every port busy with reads of random resident lines
    per_port = max(64, int(1500 * SCALE))
    for index in range(per_port):
        for port in range(4):
            line = rng.choice(lines)
            user = (4 * index + port) % 64
            if beats_per_read == 2:
                txn = Txn(False, line * LINE_BYTES, 1, 5, BURST_INCR, id=rng.randrange(64), user=user)
            else:
                txn = Txn(False, line * LINE_BYTES + 32 * rng.randrange(2), 0, 5, BURST_INCR, id=rng.randrange(64),
                          user=user)
            env.send(port, txn)
    start_cycle = env.cycle
    await env.drain()
    reads = [txn for txn in env.txns if not txn.write and txn.accept_cycle is not None
             and txn.accept_cycle >= start_cycle]
    fraction, beats, window = steady_rate(r_beat_cycles(reads), 4)
    await env.end()
    return fraction, beats, window


async def hit_throughput_64_byte(dut, scope, weight=0):
    env = await start_env(dut, scope, weight)
    fraction, beats, window = await hit_throughput(env, 2)
    env.log.info("read-hit throughput, 64-byte reads%s: %.1f%% of 4 x 256 bits per cycle (%d beats in %d cycles), "
                 "target %.0f%%", scope_name(scope, weight), 100 * fraction, beats, window,
                 100 * HIT_THROUGHPUT_TARGET)
    assert fraction >= HIT_THROUGHPUT_TARGET, f"64-byte read-hit throughput {100 * fraction:.1f}% below target"


@cocotb.test()
async def read_hit_throughput_64_byte(dut):
    await hit_throughput_64_byte(dut, 0)


@cocotb.test()
async def read_hit_throughput_64_byte_partition_scope(dut):
    await hit_throughput_64_byte(dut, 1)


@cocotb.test()
async def read_hit_throughput_64_byte_weighted(dut):
    await hit_throughput_64_byte(dut, 0, WEIGHT)


@cocotb.test()
async def read_hit_throughput_single_beat(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    fraction, beats, window = await hit_throughput(env, 1)
    env.log.info("read-hit throughput, single-beat reads: %.1f%% of 4 x 256 bits per cycle (%d beats in %d cycles), "
                 "target %.0f%%", 100 * fraction, beats, window, 100 * HIT_THROUGHPUT_TARGET)
    assert fraction >= HIT_THROUGHPUT_TARGET, f"single-beat read-hit throughput {100 * fraction:.1f}% below target"


async def start_one_id(dut, salt):
    """Start with a fixed memory latency and the same number of resident lines in every slice."""
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    rng = random.Random(env.seed + salt)
    stim = Stimulus(env, rng)
    for mem in env.mems:
        mem.read_latency = MEMORY_LATENCY
        mem.read_jitter = 0
        mem.interleave = False
        mem.write_latency = B_LATENCY
        mem.write_jitter = 0

    # Make lines of every slice resident with full-line writes
    per_slice = ONE_ID_LINES // env.slices
    lines = [line for s in range(env.slices)
             for line in env.lines_in_slice(s, per_slice, start=0xB80000 + 0x10000 * s)]
    await preload(env, stim, lines)
    env.log.info("%d lines resident, %d in each of the %d slices", len(lines), per_slice, env.slices)
    return env, rng, stim, lines


def expect_hits(txns, what):
    """Fail as a testbench fault when a request did not hit, because the figure then measures something else."""
    for txn in txns:
        records = [record for record in txn.commits if record["outcome_name"] != "replay"]
        outcome = records[-1]["outcome_name"] if records else "no commit"
        if outcome != "hit":
            raise TestbenchError(f"{what}: {txn.describe()} accepted in cycle {txn.accept_cycle} committed as "
                                 f"{outcome}, not as a hit")


def port_rates(env, streams, cycles_of, header):
    """Log the steady rate of each port against one per cycle and return the figures."""
    rates = [steady_rate(cycles_of(stream), 1) for stream in streams]
    report(env, [f"port {port}: {100 * fraction:.1f}% ({count} in {window} cycles)"
                 for port, (fraction, count, window) in enumerate(rates)], header)
    return rates


@cocotb.test()
async def read_hit_throughput_single_beat_one_id(dut):
    env, rng, _, lines = await start_one_id(dut, 45)

    # Keep every port busy with single-beat reads of random resident lines, ID 0 on every read
    per_port = max(64, int(600 * SCALE))
    streams = [[] for _ in range(4)]
    for index in range(per_port):
        for port in range(4):
            addr = rng.choice(lines) * LINE_BYTES + 32 * rng.randrange(2)
            txn = Txn(False, addr, 0, 5, BURST_INCR, id=0, user=(4 * index + port) % 64)
            streams[port].append(env.send(port, txn))
    await env.drain()
    reads = [txn for stream in streams for txn in stream]
    expect_hits(reads, "single-beat reads with one ID")

    # Measure R beats of all four ports against four per cycle
    port_rates(env, streams, r_beat_cycles, "single-beat reads with ID 0, R beats per cycle over the steady part")
    fraction, beats, window = steady_rate(r_beat_cycles(reads), 4)
    env.log.info("read-hit throughput, single-beat reads with one ID per port: %.1f%% of 4 x 256 bits per cycle "
                 "(%d beats in %d cycles), target %.0f%%", 100 * fraction, beats, window,
                 100 * HIT_THROUGHPUT_TARGET)
    await env.end()
    assert fraction >= HIT_THROUGHPUT_TARGET, \
        f"single-beat read-hit throughput with one ID per port {100 * fraction:.1f}% below target"


@cocotb.test()
async def write_hit_responses_one_id(dut):
    env, rng, stim, lines = await start_one_id(dut, 47)

    # Keep every port busy with single-beat writes of random resident lines, every strobe set, ID 0
    per_port = max(64, int(600 * SCALE))
    streams = [[] for _ in range(4)]
    for index in range(per_port):
        for port in range(4):
            shape = (32 * rng.randrange(2), 0, 5, BURST_INCR)
            txn = stim.burst(rng.choice(lines), True, shape, 0, (4 * index + port) % 64)
            streams[port].append(env.send(port, txn))
    await env.drain()
    writes = [txn for stream in streams for txn in stream]
    expect_hits(writes, "single-beat writes with one ID")

    # Measure Bs of each port against one per cycle
    rates = port_rates(env, streams, b_cycles, "single-beat writes with ID 0, Bs per cycle over the steady part")
    worst = min(fraction for fraction, _, _ in rates)
    fraction, count, window = steady_rate(b_cycles(writes), 4)
    env.log.info("write-hit responses, single-beat writes with one ID per port: %.1f%% of one B per port and "
                 "cycle (%d Bs in %d cycles), worst port %.1f%%, target %.0f%% on every port", 100 * fraction,
                 count, window, 100 * worst, 100 * B_RATE_TARGET)
    await env.end()
    assert worst >= B_RATE_TARGET, f"B rate with one ID per port {100 * worst:.1f}% on the worst port, below target"


async def streaming_misses(dut, scope, weight=0):
    env = await start_env(dut, scope, weight)
    rng = random.Random(env.seed + 43)
    stim = Stimulus(env, rng)
    for mem in env.mems:
        mem.read_latency = MEMORY_LATENCY
        mem.read_jitter = 0
        mem.interleave = False

    # Stream distinct lines to one slice at a time; the slave ports could not carry all slices at once
    per_slice = max(96, int(600 * SCALE))
    rows = []
    worst = 1.0
    for s in range(env.slices):
        lines = env.lines_in_slice(s, per_slice, start=0x4000000 + s * 0x100000)
        for index, line in enumerate(lines):
            env.send(index % 4, stim.full_line_read(line, ident=index % 64, user=index % 32))
        mem = env.mems[s]
        before = mem.stats["r_beats"]
        beats = []
        hook = lambda cycle, mem=mem, beats=beats: beats.append(mem.stats["r_beats"])
        env.cycle_hooks.append(hook)
        start = env.cycle
        await env.drain()
        env.cycle_hooks.remove(hook)

        # Memory R beats per cycle in the steady part, after the first fill and before the tail
        total = mem.stats["r_beats"] - before
        lo = next(index for index, value in enumerate(beats) if value - before >= total // 8)
        hi = next(index for index, value in enumerate(beats) if value - before >= total * 7 // 8)
        fraction = (beats[hi] - beats[lo]) / max(1, hi - lo)
        worst = min(worst, fraction)
        rows.append(f"slice {s}: {100 * fraction:.1f}% of one R beat per cycle over {hi - lo} cycles "
                    f"({per_slice} lines, {env.cycle - start} cycles in all)")
    report(env, rows, f"streaming misses{scope_name(scope, weight)}, memory latency {MEMORY_LATENCY} "
                      f"(target {100 * STREAM_TARGET:.0f}%)")
    env.log.info("streaming misses%s: worst slice %.1f%%, target %.0f%%", scope_name(scope, weight), 100 * worst,
                 100 * STREAM_TARGET)
    await env.end()
    assert worst >= STREAM_TARGET, f"streaming misses reach {100 * worst:.1f}%, below {100 * STREAM_TARGET:.0f}%"


@cocotb.test()
async def streaming_misses_every_slice(dut):
    await streaming_misses(dut, 0)


@cocotb.test()
async def streaming_misses_every_slice_partition_scope(dut):
    await streaming_misses(dut, 1)


@cocotb.test()
async def streaming_misses_every_slice_weighted(dut):
    await streaming_misses(dut, 0, WEIGHT)
