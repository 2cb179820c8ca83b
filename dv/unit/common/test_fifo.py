"""FIFO with random traffic and backpressure, checker bound."""

import collections
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import common_sim as sim


async def reset(dut):
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def random_traffic(dut):
    depth = sim.params()["DEPTH"]
    fall_through = sim.params()["FALL_THROUGH"]
    rng = random.Random(depth * 2 + fall_through)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    model = collections.deque()
    pending = None
    pushed = popped = 0
    for cycle in range(6000):
        # Change the traffic mix every 500 cycles
        if cycle % 500 == 0:
            push_rate = rng.choice((0.2, 0.5, 0.9, 1.0))
            pop_rate = rng.choice((0.2, 0.5, 0.9, 1.0))
        if cycle == 3000:
            await reset(dut)
            model.clear()
            pending = None
            dut._log.info("reset in mid-traffic")
        if pending is None and rng.random() < push_rate:
            pending = rng.getrandbits(8)
        dut.in_valid.value = int(pending is not None)
        dut.in_data.value = pending if pending is not None else rng.getrandbits(8)
        ready = rng.random() < pop_rate
        dut.out_ready.value = int(ready)
        await Timer(1, unit="ns")

        # Compare against the model
        assert int(dut.count.value) == len(model), f"cycle {cycle}"
        assert int(dut.in_ready.value) == int(len(model) < depth), f"cycle {cycle}"
        head = model[0] if model else (pending if fall_through else None)
        assert int(dut.out_valid.value) == int(head is not None), f"cycle {cycle}"
        if head is not None:
            assert int(dut.out_data.value) == head, f"cycle {cycle}"

        # Update the model
        pushing = pending is not None and len(model) < depth
        if pushing:
            model.append(pending)
            pending = None
            pushed += 1
        if head is not None and ready:
            model.popleft()
            popped += 1
        await FallingEdge(dut.clk)
    dut._log.info("depth %d fall-through %d: %d pushed, %d popped", depth, fall_through,
                  pushed, popped)


@pytest.mark.parametrize("depth", [1, 2, 3, 5, 8])
@pytest.mark.parametrize("fall_through", [0, 1])
def test_fifo(depth, fall_through):
    sources = sim.primitive_sources() + [sim.ROOT / "dv" / "checkers" / "bw_fifo_chk.sv"]
    sim.run(f"fifo_{depth}_{fall_through}", "bw_fifo", "test_fifo", sources,
            parameters={"WIDTH": 8, "DEPTH": depth, "FALL_THROUGH": fall_through})
