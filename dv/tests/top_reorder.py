"""Reorder entries of a slave port with its R or B channel stalled."""

import random

import cocotb

from llc_agents import TestbenchError, Txn
from llc_defs import BURST_INCR, LINE_BYTES
from llc_env import LlcEnv
from llc_errors import expect
from llc_stimulus import Stimulus

# Requests that a port accepts with R or B stalled: the reorder entries, plus the answer in the output
# register, plus for writes the collected write and the four-entry AW queue
READ_LIMIT = 129
WRITE_LIMIT = 70

# Cycles without a handshake after which the port counts as full
QUIET = 500
PORT = 0
LINES = 64


async def setup(dut, seed_salt):
    env = LlcEnv(dut)
    env.watchdog_cycles = 3 * QUIET
    await env.start()
    rng = random.Random(env.seed + seed_salt)
    stim = Stimulus(env, rng)

    # Make every line resident, so that each request is a hit
    lines = [0x680000 + index for index in range(LINES)]
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 16))
    await env.drain()
    await env.drain_memory()
    env.log.info("%d lines resident", len(lines))
    return env, rng, stim, lines


async def fill_port(env, write, sent, limit):
    """Wait until the port has taken no request for QUIET cycles and return the number it took."""
    name = "writes_accepted" if write else "reads_accepted"
    base = env.counts[name]
    last, changed = 0, env.cycle
    while env.cycle - changed < QUIET:
        await env.cycles(1)
        taken = env.counts[name] - base
        if taken != last:
            last, changed = taken, env.cycle
        if taken >= sent:
            raise TestbenchError(f"port {PORT} took all {sent} requests, more than the {limit} expected")
    return last


def address_pins(env, write):
    prefix = "aw" if write else "ar"
    pins = env.ports[PORT].pins
    return pins.get(f"{prefix}valid"), pins.get(f"{prefix}ready")


@cocotb.test()
async def stalled_r_accepts_129_reads(dut):
    env, rng, _, lines = await setup(dut, 701)
    port = env.ports[PORT]

    # Hold R ready low and offer more reads than the port can hold
    port.rready_fn = lambda cycle: False
    sent = READ_LIMIT + 32
    reads = []
    for _ in range(sent):
        txn = Txn(False, rng.choice(lines) * LINE_BYTES, rng.randrange(2), 5, BURST_INCR, id=rng.randrange(16))
        reads.append(env.send(PORT, txn))
    taken = await fill_port(env, False, sent, READ_LIMIT)
    valid, ready = address_pins(env, False)
    env.log.info("R stalled: port %d took %d reads, then none for %d cycles (ARVALID %d, ARREADY %d)", PORT,
                 taken, QUIET, valid, ready)
    expect(valid == 1 and ready == 0, f"port {PORT} after {QUIET} quiet cycles", "ARVALID 1, ARREADY 0",
           f"ARVALID {valid}, ARREADY {ready}")
    expect(not any(txn.done for txn in reads), f"port {PORT} with RREADY low", "no read answered",
           f"{sum(1 for txn in reads if txn.done)} answered")
    expect(taken == READ_LIMIT, f"{sent} reads on port {PORT} with RREADY low", f"{READ_LIMIT} accepted",
           f"{taken} accepted")

    # Release R and let the scoreboard check every answer
    port.rready_fn = None
    await env.drain()
    env.log.info("R released: all %d reads answered", sent)
    await env.end()


@cocotb.test()
async def stalled_b_accepts_70_writes(dut):
    env, rng, stim, lines = await setup(dut, 703)
    port = env.ports[PORT]

    # Hold B ready low and offer more writes than the port can hold
    port.bready_fn = lambda cycle: False
    sent = WRITE_LIMIT + 16
    writes = [env.send(PORT, stim.burst(rng.choice(lines), True, ident=rng.randrange(16))) for _ in range(sent)]
    taken = await fill_port(env, True, sent, WRITE_LIMIT)
    valid, ready = address_pins(env, True)
    env.log.info("B stalled: port %d took %d writes, then none for %d cycles (AWVALID %d, AWREADY %d)", PORT,
                 taken, QUIET, valid, ready)
    expect(valid == 1 and ready == 0, f"port {PORT} after {QUIET} quiet cycles", "AWVALID 1, AWREADY 0",
           f"AWVALID {valid}, AWREADY {ready}")
    expect(not any(txn.done for txn in writes), f"port {PORT} with BREADY low", "no write answered",
           f"{sum(1 for txn in writes if txn.done)} answered")
    expect(taken == WRITE_LIMIT, f"{sent} writes on port {PORT} with BREADY low", f"{WRITE_LIMIT} accepted",
           f"{taken} accepted")

    # Release B, then read every line back through the scoreboard
    port.bready_fn = None
    await env.drain()
    env.log.info("B released: all %d writes answered", sent)
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_read(line, ident=index % 16))
    await env.drain()
    await env.end()
