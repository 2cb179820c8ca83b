"""Replacement LFSR against the polynomial x^16 + x^14 + x^13 + x^11 + 1."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import common_sim as sim


def lfsr_next(value):
    feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) | feedback) & 0xFFFF


@cocotb.test()
async def lfsr_sequence(dut):
    rng = random.Random(3)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for seed in (0xACE1, 0xACE1 + 7, 0x0001, 0xFFFF):
        dut.seed.value = seed
        dut.advance.value = 0
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        expected = seed
        for step in range(3000):
            assert int(dut.value.value) == expected, f"seed {seed:#06x} step {step}"
            advance = rng.random() < 0.6
            dut.advance.value = int(advance)
            await FallingEdge(dut.clk)
            if advance:
                expected = lfsr_next(expected)
        dut._log.info("seed %#06x: 3000 cycles match", seed)


def test_period():
    value = 0xACE1
    for step in range(1, 1 << 16):
        value = lfsr_next(value)
        if value == 0xACE1:
            break
    assert step == 0xFFFF, "the polynomial must give a maximal-length sequence"


def test_lfsr():
    sim.run("lfsr", "bw_lfsr", "test_lfsr", sim.primitive_sources())
