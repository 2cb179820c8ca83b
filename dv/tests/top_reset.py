"""Reset in mid-traffic and access in the first cycle after reset."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from llc_agents import TestbenchError, ready_pattern
from llc_defs import NUM_PORTS
from llc_env import LlcEnv
from llc_stimulus import Stimulus, scaled


async def check_no_accept_in_reset(env, cycles):
    """Present requests while reset is asserted; no port may take one."""
    dut = env.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        fired = int(dut.tb_s_fire.value) & ((1 << (2 * NUM_PORTS)) - 1)
        if fired:
            raise TestbenchError(f"handshake {fired:#x} on a slave port during reset")


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    await env.start()
    rng = random.Random(env.seed + 31)
    stim = Stimulus(env, rng)
    for mem in env.mems:
        mem.read_latency = 30
        mem.read_jitter = 40
        mem.interleave = True
        mem.aw_ready_prob = 0.5
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.7)

    for round_index in range(scaled(3)):
        # Traffic, then reset while it is in flight
        pool = [0x800000 + index * 5 for index in range(48)]
        for index in range(160):
            env.send(index % 4, stim.burst(rng.choice(pool), rng.random() < 0.5, ident=rng.randrange(8)))
        await env.cycles(150 + 40 * (round_index % 3))
        in_flight = len(env.outstanding) + sum(len(p.ar_queue) + len(p.aw_queue) for p in env.ports)
        env.log.info("round %d: reset with %d requests in flight", round_index, in_flight)
        env.in_reset = True
        dut.rst_n.value = 0
        env._abandon()
        env.shadow.bytes.clear()
        for mem in env.mems:
            mem.lines.clear()

        # Requests held valid during reset must not be taken
        for port in range(4):
            getattr(dut, f"s{port}_axi_arvalid").value = 1
            getattr(dut, f"s{port}_axi_awvalid").value = 1
        await check_no_accept_in_reset(env, 6)

        # Present a read, a write and an APB read in the first cycle after reset
        env.txns.clear()
        line = 0x900000 + round_index
        first_read = stim.full_line_read(line, ident=1)
        first_write = stim.full_line_write(line + 1, ident=1)
        requests = {}

        def present():
            env.send(0, first_read)
            env.send(1, first_write)
            requests["apb"] = env.apb.submit(False, 0x0000)

        await env.reset(cycles=0, wait_init=False, on_release=present)
        apb = requests["apb"]
        await env.drain(limit=env.build.sets * 2 + env.build.hist_entries // 16 + 4000)
        assert apb["event"].is_set() and apb["rdata"] == 0x42574C43, "APB not usable right after reset"
        env.log.info("first read accepted in cycle %d, first write in cycle %d, APB answered in cycle %d",
                     first_read.accept_cycle, first_write.accept_cycle, apb["cycle"])
        status = await env.reg_read(0x0008)
        assert status & 1, "ports accepted requests before initialization was done"
    await env.end()
