"""Round-robin arbiter against a Python model."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import common_sim as sim


@cocotb.test()
async def arbitrate(dut):
    width = sim.params()["N"]
    rng = random.Random(width)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.req.value = 0
    dut.take.value = 0
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    pointer = 0
    grants = [0] * width
    for cycle in range(5000):
        density = rng.choice((0.1, 0.5, 0.9, 1.0))
        request = sum(1 << i for i in range(width) if rng.random() < density)
        take = rng.random() < 0.8
        dut.req.value = request
        dut.take.value = int(take)
        await Timer(1, unit="ns")
        expected = None
        for offset in range(width):
            index = (pointer + offset) % width
            if (request >> index) & 1:
                expected = index
                break
        if expected is None:
            assert int(dut.grant.value) == 0, f"cycle {cycle}: grant without request"
        else:
            assert int(dut.grant.value) == 1 << expected, f"cycle {cycle}: req {request:#x}"
            assert int(dut.grant_idx.value) == expected, f"cycle {cycle}: req {request:#x}"
            if take:
                pointer = (expected + 1) % width
                grants[expected] += 1
        await FallingEdge(dut.clk)
    dut._log.info("N=%d: 5000 cycles match, grants per requester %s", width, grants)


@pytest.mark.parametrize("width", [1, 2, 3, 4, 7, 16])
def test_rr_arb(width):
    sim.run(f"rr_arb_{width}", "bw_rr_arb", "test_rr_arb", sim.primitive_sources(),
            parameters={"N": width})
