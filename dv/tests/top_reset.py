"""Reset alone, in mid-traffic, and the first cycle after it."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from llc_agents import TestbenchError, ready_pattern
from llc_defs import NUM_PORTS
from llc_env import LlcEnv
from llc_stimulus import Stimulus, scaled

ID = 0x0000
ID_VALUE = 0x42574C43
INIT_STATUS = 0x0008
POLICY_MODE = 0x0010
IRQ_ENABLE = 0x0034

# Transfers set up while rst_n is low: (write, offset, data)
IN_RESET_TRANSFERS = [(True, POLICY_MODE, 1), (False, ID, 0), (True, ID, 0x1234)]
# Transfers set up at the last low edge and completed in the cycle before cycle 0
STRADDLING_TRANSFERS = [(True, IRQ_ENABLE, 0xF), (False, ID, 0)]
# Reset lengths of the rounds in mid-traffic
RESET_CYCLES = (8, 1, 3)


def level(signal):
    return str(signal.value).lower()


def walk_cycle(build):
    """Cycle in which a request held valid from cycle 0 is accepted."""
    return max(build.sets, build.hist_entries // 32) + 1


class ResetMonitor:
    """Checks the port levels around every reset and the APB transfers set up in reset."""

    def __init__(self, env):
        dut = env.dut
        self.dut = dut
        self.slave_readies = [getattr(dut, f"s{p}_axi_{name}") for p in range(NUM_PORTS)
                              for name in ("awready", "wready", "arready")]
        self.slave_valids = [getattr(dut, f"s{p}_axi_{name}") for p in range(NUM_PORTS)
                             for name in ("bvalid", "rvalid")]
        self.memory_valids = [getattr(dut, f"m{s}_axi_{name}") for s in range(env.slices)
                              for name in ("awvalid", "wvalid", "arvalid")]
        self.memory_readies = [getattr(dut, f"m{s}_axi_{name}") for s in range(env.slices)
                               for name in ("bready", "rready")]
        self.label = "power-on reset"
        self.edge = 0
        self.started = False
        self.setup_in_reset = None
        self.setup_write = False
        self.low_edges = 0
        self.release_edge = None
        self.first_accept = None
        self.transfers = []
        self.errors = []
        self.reported = 0

    def expect(self, signal, value):
        seen = level(signal)
        wanted = format(value, f"0{len(seen)}b")
        if seen != wanted:
            self.errors.append(f"{self.label}, edge {self.edge}: {signal._name} is {seen}, expected {wanted}")

    def mark(self, label):
        self.label = label
        self.edge = 0
        self.low_edges = 0
        self.release_edge = None
        self.first_accept = None

    async def run(self):
        dut = self.dut
        previous_low = False
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            low = level(dut.rst_n) == "0"

            # Check the levels of the cycle that this edge ends
            if low:
                self.low_edges += 1
                for signal in self.slave_readies:
                    self.expect(signal, 0)
            if previous_low:
                for signal in self.slave_valids + self.memory_valids + [dut.irq]:
                    self.expect(signal, 0)
                for signal in self.memory_readies:
                    self.expect(signal, 1)
            # Count the first AR accept from the release edge on its own
            if previous_low and not low:
                self.release_edge = self.edge
                self.first_accept = None
            elif self.release_edge is not None and self.first_accept is None:
                if level(dut.s0_axi_arvalid) == "1" and level(dut.s0_axi_arready) == "1":
                    self.first_accept = self.edge - self.release_edge - 1

            if low or self.started:
                self.expect(dut.pready, 1)
                self.started = True

            # Follow APB transfers whose setup phase an edge in reset sampled
            select, enable = level(dut.psel), level(dut.penable)
            if select == "1" and enable == "0":
                self.setup_in_reset = low
                self.setup_write = level(dut.pwrite) == "1"
            elif select == "1" and enable == "1" and level(dut.pready) == "1":
                if self.setup_in_reset:
                    self.transfers.append(self.label)
                    self.expect(dut.pslverr, 0)
                    if not self.setup_write:
                        self.expect(dut.prdata, 0)
                self.setup_in_reset = None
            previous_low = low

    def check(self, log, reset_cycles, in_reset_transfers):
        """Log the mismatches of this reset; every transfer set up in it must have completed."""
        if self.low_edges != reset_cycles:
            self.errors.append(f"{self.label}: {self.low_edges} edges sampled rst_n low, expected {reset_cycles}")
        log.info("%s: the monitor counts the first AR accept of port 0 in cycle %s", self.label, self.first_accept)
        seen = self.transfers.count(self.label)
        if seen != in_reset_transfers:
            self.errors.append(f"{self.label}: {seen} APB transfers set up in reset completed, "
                               f"expected {in_reset_transfers}")
        for error in self.errors[self.reported:]:
            log.error("%s", error)
        self.reported = len(self.errors)

    def finish(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} reset mismatches, first: " + "; ".join(self.errors[:4]))


def drive_apb(dut, select, enable=0, write=False, addr=0, data=0):
    dut.psel.value = select
    dut.penable.value = enable
    dut.pwrite.value = int(write)
    dut.paddr.value = addr
    dut.pwdata.value = data
    dut.pstrb.value = 0xF if write else 0


def first_cycle_requests(env, stim, line):
    """A read and a full-line write on every port, and an APB read of ID, all from cycle 0."""
    requests = {"txns": []}

    def present():
        for port in range(NUM_PORTS):
            requests["txns"].append(env.send(port, stim.full_line_read(line + 2 * port, ident=port)))
            requests["txns"].append(env.send(port, stim.full_line_write(line + 2 * port + 1, ident=port)))
        requests["apb"] = env.apb.submit(False, ID)

    return requests, present


async def checked_reset(env, monitor, cycles, straddle, present, label):
    """Hold reset for the given cycles with valids high and APB transfers set up in it."""
    dut = env.dut
    monitor.mark(label)
    env.log.info("%s: reset held for %d cycles", label, cycles)
    env.in_reset = True
    dut.rst_n.value = 0
    env._abandon()
    env.shadow.bytes.clear()
    for mem in env.mems:
        mem.lines.clear()

    # Hold the slave valids high, the readies must stay low
    for port in range(NUM_PORTS):
        for name in ("arvalid", "awvalid", "wvalid"):
            getattr(dut, f"s{port}_axi_{name}").value = 1

    # Plan the APB phases, the last one is set up at the last low edge
    pairs = min(len(IN_RESET_TRANSFERS), (cycles - 1) // 2)
    phases = []
    for write, addr, data in IN_RESET_TRANSFERS[:pairs]:
        phases += [(1, 0, write, addr, data), (1, 1, write, addr, data)]
    phases += [(0, 0, False, 0, 0)] * (cycles - 1 - len(phases))
    write, addr, data = straddle
    phases.append((1, 0, write, addr, data))

    for phase in phases:
        drive_apb(dut, *phase)
        await RisingEdge(dut.clk)

    def release():
        drive_apb(dut, 1, 1, write, addr, data)
        present()

    await env.reset(cycles=0, wait_init=False, on_release=release)
    return pairs + 1


async def check_first_cycle(env, monitor, requests, reset_cycles, in_reset_transfers):
    """Accept cycles of the requests from cycle 0, then the data and the registers."""
    label = monitor.label
    expected = walk_cycle(env.build)
    await env.cycles(expected + 4)
    accepts = sorted({txn.accept_cycle for txn in requests["txns"]}, key=str)
    env.log.info("%s: AR and AW held from cycle 0 accepted in cycles %s, expected %d", label, accepts, expected)
    for txn in requests["txns"]:
        if txn.accept_cycle != expected:
            monitor.errors.append(f"{label}: {txn.describe()} held valid from cycle 0 accepted in cycle "
                                  f"{txn.accept_cycle}, expected {expected}")

    apb = requests["apb"]
    env.log.info("%s: APB read set up in cycle 0 has its access phase in cycle %s", label, apb.get("cycle"))
    if not apb["event"].is_set() or apb["cycle"] != 1:
        monitor.errors.append(f"{label}: APB read set up in cycle 0 has its access phase in cycle "
                              f"{apb.get('cycle')}, expected 1")
    elif apb["pslverr"] or apb["rdata"] != ID_VALUE:
        monitor.errors.append(f"{label}: APB read of ID from cycle 0 gave {apb['rdata']:#x} with PSLVERR "
                              f"{apb['pslverr']}, expected {ID_VALUE:#x} without")

    await env.drain(limit=20000)
    status = await env.reg_read(INIT_STATUS)
    if not status & 1:
        monitor.errors.append(f"{label}: INIT_STATUS {status:#x} after the first accept")

    # Check that writes set up in reset changed nothing
    for addr in (POLICY_MODE, IRQ_ENABLE):
        value = await env.reg_read(addr, check=False)
        if value != 0:
            monitor.errors.append(f"{label}: register {addr:#06x} reads {value:#x} after a write in reset")
    monitor.check(env.log, reset_cycles, in_reset_transfers)


@cocotb.test()
async def reset_alone(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    monitor = ResetMonitor(env)
    cocotb.start_soon(monitor.run())
    stim = Stimulus(env, random.Random(env.seed + 17))

    # Power on with one reset cycle, a write set up in it and completed after it
    write, addr, data = STRADDLING_TRANSFERS[0]
    drive_apb(dut, 1, 0, write, addr, data)
    requests, present = first_cycle_requests(env, stim, 0x700000)

    def release():
        drive_apb(dut, 1, 1, write, addr, data)
        present()

    await env.start(reset_cycles=1, wait_init=False, on_release=release)
    await check_first_cycle(env, monitor, requests, 1, 1)

    # Reset again while idle
    for round_index, straddle in enumerate(STRADDLING_TRANSFERS):
        requests, present = first_cycle_requests(env, stim, 0x710000 + 16 * round_index)
        transfers = await checked_reset(env, monitor, 8, straddle, present, f"idle reset {round_index}")
        await check_first_cycle(env, monitor, requests, 8, transfers)
    await env.end()
    monitor.finish()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    monitor = ResetMonitor(env)
    cocotb.start_soon(monitor.run())
    await env.start()
    monitor.check(env.log, 8, 0)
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
        cycles = RESET_CYCLES[round_index % len(RESET_CYCLES)]

        # Start traffic and reset while it is in flight
        pool = [0x800000 + index * 5 for index in range(48)]
        for index in range(160):
            env.send(index % 4, stim.burst(rng.choice(pool), rng.random() < 0.5, ident=rng.randrange(8)))
        await env.cycles(150 + 40 * (round_index % 3))
        in_flight = len(env.outstanding) + sum(len(p.ar_queue) + len(p.aw_queue) for p in env.ports)
        env.log.info("round %d: reset with %d requests in flight", round_index, in_flight)

        # Check the first cycle after the reset on every port and on APB
        env.txns.clear()
        requests, present = first_cycle_requests(env, stim, 0x900000 + 16 * round_index)
        straddle = STRADDLING_TRANSFERS[round_index % len(STRADDLING_TRANSFERS)]
        transfers = await checked_reset(env, monitor, cycles, straddle, present, f"mid-traffic reset {round_index}")
        await check_first_cycle(env, monitor, requests, cycles, transfers)
    await env.end()
    monitor.finish()
