"""Response order per ID and independence of ports."""

import random

import cocotb

from llc_agents import Txn, held_low
from llc_defs import BURST_INCR, LINE_BYTES
from llc_env import LlcEnv
from llc_stimulus import Stimulus, scaled


@cocotb.test()
async def same_id_over_slices_keeps_order(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    rng = random.Random(env.seed + 21)
    stim = Stimulus(env, rng)
    for mem in env.mems:
        mem.read_latency = 10
        mem.read_jitter = 150
        mem.interleave = True

    # One ID per port, lines spread over every slice, hits and misses mixed
    lines = [line for s in range(env.slices) for line in env.lines_in_slice(s, 6, start=0x500000 + s)]
    for round_index in range(scaled(3)):
        rng.shuffle(lines)
        for index, line in enumerate(lines):
            port = index % 4
            env.send(port, stim.burst(line, rng.random() < 0.4, ident=0x42, user=port))
        await env.drain()
        env.log.info("round %d: %d requests with one ID done", round_index, len(lines))

    # Same-ID requests to one line in a row: each read sees the writes accepted before it
    line = lines[0]
    for index in range(24):
        env.send(1, stim.burst(line, index % 3 != 2, ident=0x17, density=0.5))
    await env.drain()
    await env.end()


@cocotb.test()
async def different_ids_complete_out_of_order(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    rng = random.Random(env.seed + 23)
    stim = Stimulus(env, rng)

    # A slow miss followed by hits with other IDs: later IDs may finish first
    line = env.lines_in_slice(0, 1, start=0x610000)[0]
    env.send(0, stim.full_line_write(line + 0, ident=1))
    await env.drain()
    slow = env.send(0, stim.full_line_read(0x620000, ident=2))
    fast = [env.send(0, stim.full_line_read(line, ident=3 + index)) for index in range(4)]
    await env.drain()
    overtaken = sum(1 for txn in fast if txn.done_cycle < slow.done_cycle)
    env.log.info("%d of %d hits with other IDs finished before the miss", overtaken, len(fast))
    await env.end()


@cocotb.test()
async def stalled_port_does_not_block_others(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 6000
    await env.start()
    rng = random.Random(env.seed + 25)
    stim = Stimulus(env, rng)

    # Hold R and B of port 0 low for a long time while ports 1 to 3 run
    start = env.cycle + 10
    stop = start + 3000
    env.ports[0].rready_fn = held_low(start, stop)
    env.ports[0].bready_fn = held_low(start, stop)
    pool = [0x700000 + index * 3 for index in range(64)]
    for index in range(40):
        env.send(0, stim.burst(rng.choice(pool), rng.random() < 0.5, ident=rng.randrange(4)))
    while env.cycle < start + 200:
        await env.cycles(50)
    before = env.counts["reads_done"] + env.counts["writes_done"]
    others = []
    for index in range(300):
        port = 1 + index % 3
        others.append(env.send(port, stim.burst(rng.choice(pool), rng.random() < 0.5, ident=rng.randrange(8))))
    while env.cycle < stop - 10 and not all(txn.done for txn in others):
        await env.cycles(50)
    done_during_stall = sum(1 for txn in others if txn.done and txn.done_cycle < stop)
    env.log.info("during the stall of port 0: %d of %d requests on ports 1 to 3 done (before: %d)",
                 done_during_stall, len(others), before)
    assert done_during_stall == len(others), "ports 1 to 3 stalled behind port 0"
    await env.drain()
    await env.end()


@cocotb.test()
async def reads_on_one_port_accepted_back_to_back(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    stim = Stimulus(env, random.Random(env.seed + 23))

    # Make sixteen lines resident
    lines = [0x640000 + index for index in range(16)]
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index))
    await env.drain()
    await env.drain_memory()

    # Read them from one port with distinct IDs and AR held valid throughout
    reads = [env.send(0, Txn(False, line * LINE_BYTES, 0, 5, BURST_INCR, id=index))
             for index, line in enumerate(lines)]
    await env.drain()
    span = reads[-1].accept_cycle - reads[0].accept_cycle
    gaps = [later.accept_cycle - earlier.accept_cycle for earlier, later in zip(reads, reads[1:])]
    env.log.info("%d single-beat read hits accepted in %d cycles, largest gap %d", len(reads), span + 1,
                 max(gaps))
    await env.end()

    # Each port may hold several reads in flight, so AR must not wait for earlier R beats
    assert span <= 2 * len(reads), f"{len(reads)} reads took {span + 1} cycles to be accepted"
