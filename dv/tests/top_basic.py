"""Basic traffic through every port and slice."""

import os
import random

import cocotb

from llc_agents import ready_pattern
from llc_env import LlcEnv
from llc_stimulus import Stimulus

SCALE = float(os.environ.get("BW_TB_SCALE", "1"))


def scaled(count):
    return max(1, int(count * SCALE))


@cocotb.test()
async def smoke_every_port_and_slice(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 2000
    await env.start()
    stim = Stimulus(env, random.Random(env.seed))

    # Write one line per slice and port, then read every line back
    lines = []
    for port in range(4):
        for s in range(env.slices):
            line = env.lines_in_slice(s, 1, start=0x40000 + port * 0x1000 + s * 0x100)[0]
            lines.append((port, line))
            env.send(port, stim.full_line_write(line, ident=s, user=port))
    await env.drain()
    env.log.info("%d writes answered", len(lines))
    for port, line in lines:
        env.send((port + 1) % 4, stim.full_line_read(line, ident=port, user=port))
    await env.drain()
    env.log.info("%d reads checked", len(lines))

    # Read lines that were never written
    for s in range(env.slices):
        line = env.lines_in_slice(s, 1, start=0x90000 + s * 0x40)[0]
        env.send(s % 4, stim.full_line_read(line, ident=7))
    await env.drain()
    await env.end()


@cocotb.test()
async def random_mix_with_backpressure(dut):
    await random_mix(dut, scaled(1200))


async def random_mix(dut, total, seed=None):
    env = LlcEnv(dut, seed=seed)
    env.watchdog_cycles = 4000
    env.progress_every = 2000
    await env.start()
    rng = random.Random(env.seed + 11)
    stim = Stimulus(env, rng)

    # Memory with random latency, stalls and gaps, random R and B ready
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.7
        mem.aw_ready_prob = 0.6
        mem.w_ready_prob = 0.7
        mem.r_gap = 0.2
        mem.b_gap = 0.2
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.8)
        port.bready_fn = ready_pattern(port.rng, 0.7)
        port.ar_gap = 0.3
        port.aw_gap = 0.3
        port.w_gap = 0.2

    # Few sets, more lines than ways, so lines get evicted
    pool = []
    sets = [3, 17 % env.build.sets]
    for s in range(env.slices):
        for set_index in sets:
            for tag in range(env.build.ways + 3):
                pool.append(env.addr_for(s, set_index, tag + 1) // 64)
    for index in range(total):
        port = rng.randrange(4)
        write = rng.random() < 0.45
        txn = stim.burst(rng.choice(pool), write, ident=rng.randrange(8), user=rng.randrange(32),
                         density=rng.choice([1.0, 0.5]))
        env.send(port, txn)
        if index % 64 == 63:
            await env.drain()
            env.log.info("random mix: %d of %d done", index + 1, total)
    await env.drain()
    await env.drain_memory()
    await env.end()


@cocotb.test()
async def cocotbext_masters_on_every_port(dut):
    from cocotbext.axi import AxiBus, AxiMaster

    env = LlcEnv(dut, external_ports=range(4))
    env.watchdog_cycles = 4000
    masters = [AxiMaster(AxiBus.from_prefix(dut, f"s{port}_axi"), dut.clk, dut.rst_n, reset_active_level=False)
               for port in range(4)]
    await env.start()
    rng = random.Random(env.seed + 13)

    # Writes and reads inside one line from independent masters, checked by the monitors and by the masters
    async def worker(port):
        master = masters[port]
        for index in range(scaled(40)):
            line = 0x60000 + rng.randrange(256)
            offset = rng.randrange(64)
            length = rng.randrange(1, 65 - offset)
            data = bytes(rng.randrange(256) for _ in range(length))
            addr = line * 64 + offset
            await master.write(addr, data, user=port)
            result = await master.read(addr, length, user=port)
            if result.resp != 0:
                raise AssertionError(f"port {port}: read of {addr:#x} answered {result.resp}")

    tasks = [cocotb.start_soon(worker(port)) for port in range(4)]
    for task in tasks:
        await task
    await env.drain()
    env.log.info("cocotbext-axi masters: %d reads and %d writes checked", env.counts["reads_done"],
                 env.counts["writes_done"])
    await env.end()
