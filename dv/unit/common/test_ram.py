"""RAM wrappers with random traffic and shutdown, behavioural and macro-mapped builds."""

import hashlib
import os
import random
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import common_sim as sim

CYCLES = 4000
CHECKER = sim.ROOT / "dv" / "checkers" / "bw_ram_1rw_chk.sv"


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
    dut.shutdown.value = 0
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
async def single_port_shutdown(dut):
    """Traffic between shutdown windows: zero read data inside them, nothing kept across them."""
    params = sim.params()
    depth, width, groups = params["DEPTH"], params["WIDTH"], params["GROUPS"]
    rng = random.Random(depth * 41 + width)
    model = Model(width, groups)
    pick = addresses(rng, depth)
    trace = []
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.req.value = 0
    dut.shutdown.value = 0
    await FallingEdge(dut.clk)
    expected = None
    shutdown = False
    wake_cycle = 0
    windows = reads = clamped = 0
    for cycle in range(CYCLES):
        # Open a window of 1 to 40 cycles now and then; its users send no request inside it
        if not shutdown and cycle > 8 and rng.random() < 0.01:
            shutdown = True
            wake_cycle = cycle + rng.randint(1, 40)
            windows += 1
        elif shutdown and cycle >= wake_cycle:
            shutdown = False
        request = not shutdown and rng.random() < 0.85
        write = rng.random() < 0.5
        address = next(pick)
        mask = rng.getrandbits(groups) if rng.random() < 0.5 else (1 << groups) - 1
        data = rng.getrandbits(width)
        dut.shutdown.value = int(shutdown)
        dut.req.value = int(request)
        dut.we.value = int(write)
        dut.addr.value = address
        dut.wmask.value = mask
        dut.wdata.value = data
        await FallingEdge(dut.clk)

        # Read data is zero while shut down, and every word and the held read are lost
        if shutdown:
            actual = int(dut.rdata.value)
            assert actual == 0, f"cycle {cycle}: read data {actual:#x} while shut down"
            clamped += 1
            model.words.clear()
            expected = None
            continue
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
    assert windows > 10, f"only {windows} shutdown windows"
    digest = hashlib.sha256(repr(trace).encode()).hexdigest()
    Path(os.environ["BW_BUILD_DIR"], "trace.sha256").write_text(digest + "\n")
    dut._log.info("%dx%d/%d: %d shutdown windows (%d cycles clamped), %d reads match, trace %s",
                  depth, width, groups, windows, clamped, reads, digest[:12])


def chip_enables(dut):
    """The wrapper's chip enable, and in a mapped build the tiling's and the first macro's."""
    enables = {"wrapper": dut.enable}
    try:
        tiling = dut.g_macro.u_asap7
    except AttributeError:
        return enables
    enables["tiling"] = tiling.req
    enables["first macro"] = tiling.g_row[0].g_group[0].g_column[0].u_tile.ce
    return enables


@cocotb.test()
async def request_in_shutdown(dut):
    """A write and then a read while shut down: chip enables stay low, and the checker fires."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.req.value = 0
    dut.shutdown.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wmask.value = 0
    dut.wdata.value = 0
    for _ in range(12):
        await FallingEdge(dut.clk)
    dut.shutdown.value = 1
    await FallingEdge(dut.clk)
    dut.req.value = 1
    dut.we.value = 1
    dut.wmask.value = (1 << sim.params()["GROUPS"]) - 1
    await Timer(1, unit="ns")
    enables = chip_enables(dut)
    for name, enable in enables.items():
        assert int(enable.value) == 0, f"{name}: chip enable high while shut down"
    dut._log.info("chip enables low while shut down: %s", ", ".join(enables))
    await FallingEdge(dut.clk)
    dut.we.value = 0
    await FallingEdge(dut.clk)
    dut._log.info("no checker stopped the request")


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

# Data RAM of one way in the layout slice and in the default slice, and a tag RAM of the layout slice
SHUTDOWN = [(256, 576, 8), (2048, 576, 8), (256, 41, 1)]


def run_shape(module, shape, macros, testcase=None, checker=False):
    depth, width, groups = shape
    kind = "mapped" if macros else "behavioural"
    test = testcase or ("single_port" if module == "bw_ram_1rw" else "two_port")
    suffix = "" if testcase is None else f"_{testcase}"
    name = f"{module[3:]}_{depth}x{width}_{groups}_{kind}{suffix}"
    sources = sim.primitive_sources(macros=macros) + ([CHECKER] if checker else [])
    build = sim.run(name, module, "test_ram", sources,
                    parameters={"DEPTH": depth, "WIDTH": width, "GROUPS": groups},
                    defines={"BW_ASAP7_MACROS": 1} if macros else {}, testcase=test)
    return build


def run_both(module, shape, testcase=None, checker=False):
    """Both builds must pass the model and return the same read data, cycle for cycle."""
    behavioural = run_shape(module, shape, False, testcase, checker)
    mapped = run_shape(module, shape, True, testcase, checker)
    traces = [(build / "trace.sha256").read_text() for build in (behavioural, mapped)]
    assert traces[0] == traces[1], f"{module} {shape}: mapped read trace differs from behavioural"


@pytest.mark.parametrize("shape", SINGLE_PORT, ids=lambda s: "x".join(map(str, s)))
def test_ram_1rw(shape):
    run_both("bw_ram_1rw", shape)


@pytest.mark.parametrize("shape", TWO_PORT, ids=lambda s: "x".join(map(str, s)))
def test_ram_1r1w(shape):
    run_both("bw_ram_1r1w", shape)


@pytest.mark.parametrize("shape", SHUTDOWN, ids=lambda s: "x".join(map(str, s)))
def test_ram_1rw_shutdown(shape):
    run_both("bw_ram_1rw", shape, "single_port_shutdown", checker=True)


@pytest.mark.parametrize("macros", [False, True], ids=["behavioural", "mapped"])
def test_ram_1rw_request_in_shutdown_caught(macros):
    """The bound checker must stop a request to a shut-down RAM, after the chip enables stayed low."""
    # The assertion stops the simulator, which the runner reports as a failed command
    with pytest.raises((AssertionError, RuntimeError)):
        run_shape("bw_ram_1rw", (256, 576, 8), macros, "request_in_shutdown", checker=True)
    suffix = "mapped" if macros else "behavioural"
    logs = sorted(sim.BUILD.glob(f"ram_1rw_256x576_8_{suffix}_request_in_shutdown*/test.log"))
    assert logs, "no log of the run"
    log = logs[-1].read_text()
    assert "chip enables low while shut down" in log, "the chip enables were not checked"
    assert "a_no_request_in_shutdown" in log, "the checker did not fire"
    assert "no checker stopped the request" not in log, "the run went on past the request"
