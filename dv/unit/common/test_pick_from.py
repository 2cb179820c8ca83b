"""First set bit at or after a start index, against a Python model."""

import itertools
import random

import cocotb
import pytest
from cocotb.triggers import Timer

import common_sim as sim


def pick(request, start, width):
    for offset in range(width):
        index = (start + offset) % width
        if (request >> index) & 1:
            return True, index
    return False, None


@cocotb.test()
async def pick_all(dut):
    width = sim.params()["N"]
    index_bits = max(1, (width - 1).bit_length())
    rng = random.Random(width)
    if width <= 8:
        cases = itertools.product(range(1 << width), range(1 << index_bits))
    else:
        cases = [(rng.getrandbits(width) & rng.getrandbits(width), rng.randrange(1 << index_bits))
                 for _ in range(20000)]
    checked = 0
    for request, start in cases:
        dut.req.value = request
        dut.start.value = start
        await Timer(1, unit="ns")
        found, index = pick(request, start % width if start < width else 0, width)
        assert int(dut.found.value) == int(found), f"req {request:#x} start {start}"
        if found:
            assert int(dut.idx.value) == index, f"req {request:#x} start {start}"
        checked += 1
    dut._log.info("N=%d: %d cases match", width, checked)


@pytest.mark.parametrize("width", [1, 3, 8, 12, 16, 64])
def test_pick_from(width):
    sim.run(f"pick_from_{width}", "bw_pick_from", "test_pick_from", sim.primitive_sources(),
            parameters={"N": width})
