"""RAM wrappers with random traffic, behavioural and macro-mapped builds."""

import hashlib
import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import common_sim as sim

CYCLES = 4000


class Model:
    """Word store that knows which groups were ever written."""

    def __init__(self, width, groups):
        self.group_width = width // groups
        self.groups = groups
        self.words = {}

    def write(self, address, mask, data):
        word = self.words.setdefault(address, [None] * self.groups)
        for group in range(self.groups):
            if (mask >> group) & 1:
                word[group] = (data >> (group * self.group_width)) & ((1 << self.group_width) - 1)

    def read(self, address):
        return list(self.words.get(address, [None] * self.groups))

    def compare(self, expected, actual):
        for group, value in enumerate(expected):
            if value is None:
                continue
            got = (actual >> (group * self.group_width)) & ((1 << self.group_width) - 1)
            if got != value:
                return f"group {group}: {got:#x}, expected {value:#x}"
        return None

    def known(self, expected, actual):
        """Groups of a read that hold written data; the rest start random in every build."""
        return tuple(None if value is None else
                     (actual >> (group * self.group_width)) & ((1 << self.group_width) - 1)
                     for group, value in enumerate(expected))


def addresses(rng, depth):
    """Mostly a small hot set, so that reads find written data."""
    hot = [rng.randrange(depth) for _ in range(32)] + [0, depth - 1]
    while True:
        yield rng.choice(hot) if rng.random() < 0.8 else rng.randrange(depth)


@cocotb.test()
async def single_port(dut):
    params = sim.params()
    depth, width, groups = params["DEPTH"], params["WIDTH"], params["GROUPS"]
    rng = random.Random(depth * 31 + width)
    model = Model(width, groups)
    pick = addresses(rng, depth)
    trace = []
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.req.value = 0
    await FallingEdge(dut.clk)
    expected = None
    reads = 0
    for cycle in range(CYCLES):
        request = rng.random() < 0.85
        write = rng.random() < 0.5
        address = next(pick)
        mask = rng.getrandbits(groups) if rng.random() < 0.5 else (1 << groups) - 1
        data = rng.getrandbits(width)
        dut.req.value = int(request)
        dut.we.value = int(write)
        dut.addr.value = address
        dut.wmask.value = mask
        dut.wdata.value = data
        await FallingEdge(dut.clk)

        # Check the read issued last cycle, then one that is held
        if request and not write:
            expected = model.read(address)
            reads += 1
        if expected is not None:
            actual = int(dut.rdata.value)
            error = model.compare(expected, actual)
            assert error is None, f"cycle {cycle}: {error}"
            trace.append(model.known(expected, actual))
        if request and write:
            model.write(address, mask, data)
    digest = hashlib.sha256(repr(trace).encode()).hexdigest()
    Path(os.environ["BW_BUILD_DIR"], "trace.sha256").write_text(digest + "\n")
    dut._log.info("%dx%d/%d: %d reads match, trace %s", depth, width, groups, reads, digest[:12])


@cocotb.test()
async def two_port(dut):
    params = sim.params()
    depth, width, groups = params["DEPTH"], params["WIDTH"], params["GROUPS"]
    rng = random.Random(depth * 37 + width)
    model = Model(width, groups)
    pick = addresses(rng, depth)
    trace = []
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rd_en.value = 0
    dut.wr_en.value = 0
    await FallingEdge(dut.clk)
    expected = None
    reads = collisions = 0
    for cycle in range(CYCLES):
        read = rng.random() < 0.7
        write = rng.random() < 0.6
        read_address = next(pick)
        write_address = read_address if rng.random() < 0.2 else next(pick)
        mask = rng.getrandbits(groups) if rng.random() < 0.5 else (1 << groups) - 1
        data = rng.getrandbits(width)
        dut.rd_en.value = int(read)
        dut.rd_addr.value = read_address
        dut.wr_en.value = int(write)
        dut.wr_addr.value = write_address
        dut.wr_mask.value = mask
        dut.wr_data.value = data
        await FallingEdge(dut.clk)

        # A read and a write of one address return the old data
        if read:
            expected = model.read(read_address)
            reads += 1
            collisions += int(write and write_address == read_address)
        if expected is not None:
            actual = int(dut.rd_data.value)
            error = model.compare(expected, actual)
            assert error is None, f"cycle {cycle}: {error}"
            trace.append(model.known(expected, actual))
        if write:
            model.write(write_address, mask, data)
    digest = hashlib.sha256(repr(trace).encode()).hexdigest()
    Path(os.environ["BW_BUILD_DIR"], "trace.sha256").write_text(digest + "\n")
    dut._log.info("%dx%d/%d: %d reads match (%d same-address), trace %s", depth, width, groups,
                  reads, collisions, digest[:12])


SINGLE_PORT = [(16, 8, 1), (64, 72, 8), (2048, 38, 1), (4096, 576, 8), (300, 64, 2)]
TWO_PORT = [(16, 8, 1), (128, 512, 8), (512, 64, 1), (512, 64, 4), (4096, 2, 1), (96, 46, 1)]


def run_shape(module, shape, macros):
    depth, width, groups = shape
    kind = "mapped" if macros else "behavioural"
    test = "single_port" if module == "bw_ram_1rw" else "two_port"
    name = f"{module[3:]}_{depth}x{width}_{groups}_{kind}"
    build = sim.run(name, module, "test_ram", sim.primitive_sources(macros=macros),
                    parameters={"DEPTH": depth, "WIDTH": width, "GROUPS": groups},
                    defines={"BW_ASAP7_MACROS": 1} if macros else {}, testcase=test)
    return (build / "trace.sha256").read_text()


def run_both(module, shape):
    """Both builds must pass the model and return the same read data, cycle for cycle."""
    behavioural = run_shape(module, shape, macros=False)
    mapped = run_shape(module, shape, macros=True)
    assert behavioural == mapped, f"{module} {shape}: mapped read trace differs from behavioural"


@pytest.mark.parametrize("shape", SINGLE_PORT, ids=lambda s: "x".join(map(str, s)))
def test_ram_1rw(shape):
    run_both("bw_ram_1rw", shape)


@pytest.mark.parametrize("shape", TWO_PORT, ids=lambda s: "x".join(map(str, s)))
def test_ram_1r1w(shape):
    run_both("bw_ram_1r1w", shape)
