"""Burst shapes: every supported shape class, unsupported bursts and exclusive accesses."""

import random

import cocotb

from llc_agents import Txn, make_write
from llc_defs import BURST_FIXED, BURST_INCR, BURST_WRAP, LINE_BYTES, RESP_SLVERR
from llc_env import LlcEnv
from llc_stimulus import Stimulus, supported_shapes, unsupported_shapes


def shape_classes(rng):
    """One random offset for every (length, size, burst) that a line allows."""
    classes = {}
    for shape in supported_shapes():
        classes.setdefault(shape[1:], []).append(shape)
    return [rng.choice(options) for _, options in sorted(classes.items())]


@cocotb.test()
async def supported_shapes_read_and_write(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    rng = random.Random(env.seed + 3)
    stim = Stimulus(env, rng)
    shapes = shape_classes(rng)
    env.log.info("%d shape classes", len(shapes))

    # Write each shape to its own line, then read it with the same shape and as a full line
    lines = [0x200000 + index * 7 for index in range(len(shapes))]
    for index, (shape, line) in enumerate(zip(shapes, lines)):
        env.send(index % 4, stim.burst(line, True, shape, ident=index % 16, user=index % 32))
    await env.drain()
    env.log.info("writes of every shape answered")
    for index, (shape, line) in enumerate(zip(shapes, lines)):
        env.send((index + 1) % 4, stim.burst(line, False, shape, ident=index % 16))
        env.send((index + 2) % 4, stim.full_line_read(line, ident=index % 16))
    await env.drain()
    env.log.info("reads of every shape checked")

    # Writes with all strobes low change nothing
    for index in range(8):
        env.send(index % 4, make_write(lines[index] * LINE_BYTES, {}, 1, 5, BURST_INCR, id=3))
    await env.drain()
    for index in range(8):
        env.send(index % 4, stim.full_line_read(lines[index], ident=4))
    await env.drain()
    await env.end()


@cocotb.test()
async def every_offset_of_every_shape(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    rng = random.Random(env.seed + 4)
    stim = Stimulus(env, rng)
    shapes = supported_shapes()

    # Every supported shape at every offset, as a write and as a read, on resident lines
    lines = [0x240000 + index * 3 for index in range(32)]
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()
    for index, shape in enumerate(shapes):
        line = lines[index % len(lines)]
        env.send(index % 4, stim.burst(line, index % 2 == 0, shape, ident=(index // 4) % 16))
        if index % 256 == 255:
            await env.drain()
            env.log.info("%d of %d shapes done", index + 1, len(shapes))
    await env.drain()
    await env.end()


@cocotb.test()
async def unsupported_bursts_answer_slverr(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3000
    await env.start()
    rng = random.Random(env.seed + 5)
    stim = Stimulus(env, rng)
    line = 0x310000

    # Each unsupported shape as read and write, between supported requests of the same ID
    shapes = unsupported_shapes(rng, 60)
    env.log.info("%d unsupported shapes drawn from %d", len(shapes), len(unsupported_shapes()))
    for index, (offset, length, size, burst) in enumerate(shapes):
        port = index % 4
        addr = line * LINE_BYTES + offset
        env.send(port, stim.full_line_write(line + index, ident=9))
        read = env.send(port, Txn(False, addr, length, size, burst, id=9))
        write = Txn(True, addr, length, size, burst, id=9)
        write.beats = [(rng.getrandbits(256), (1 << 32) - 1) for _ in range(length + 1)]
        env.send(port, write)
        env.send(port, stim.full_line_read(line + index, ident=9))
        assert not read.supported and not write.supported
    await env.drain()

    # Check zero data and beat counts
    for txn in env.txns:
        if txn.supported:
            continue
        assert txn.resp == RESP_SLVERR, txn.describe()
        if not txn.write:
            assert len(txn.read_beats) == txn.length + 1, txn.describe()
            for _, data, resp, _ in txn.read_beats:
                assert resp == RESP_SLVERR and not any(data), f"{txn.describe()}: nonzero data"
        else:
            assert txn.w_sent == txn.length + 1, f"{txn.describe()}: W beats not all taken"
    env.log.info("%d unsupported bursts answered", sum(1 for txn in env.txns if not txn.supported))
    await env.end()


@cocotb.test()
async def exclusive_access_answered_okay(dut):
    env = LlcEnv(dut)
    await env.start()
    stim = Stimulus(env, random.Random(env.seed))
    for port in range(4):
        write = stim.full_line_write(0x320000 + port, ident=1)
        write.lock = 1
        read = stim.full_line_read(0x320000 + port, ident=1)
        read.lock = 1
        env.send(port, write)
        env.send(port, read)
        env.send(port, Txn(False, (0x320000 + port) * LINE_BYTES + 8, 0, 3, BURST_FIXED, id=2, lock=1))
        env.send(port, Txn(False, (0x320000 + port) * LINE_BYTES + 16, 3, 2, BURST_WRAP, id=2, lock=1))
    await env.drain()
    await env.end()
