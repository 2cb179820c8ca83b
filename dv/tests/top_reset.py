"""Reset alone, in mid-traffic, and the first cycles after it."""

import random

import cocotb
from cocotb.triggers import Event, RisingEdge

from llc_agents import TestbenchError, ready_pattern
from llc_defs import NUM_PORTS
from llc_env import LlcEnv
from llc_stimulus import Stimulus, scaled

ID = 0x0000
ID_VALUE = 0x42574C43
INIT_STATUS = 0x0008
POLICY_MODE = 0x0010
IRQ_ENABLE = 0x0034

# Edges from the first that samples rst_n low to the first at which the logic is reset
RESET_LATENCY = 2

# First APB transfers after reset: the cycle of their setup phase and of their completion
FIRST_APB = {0: 2, 1: 2, 2: 3}
# A transfer that meets a reset edge completes in cycle 2, and the next one set up after it in cycle 4
MET_DONE = 2
AFTER_MET_DONE = 4


def level(signal):
    return str(signal.value).lower()


def walk_cycle(env):
    """Cycle in which a request held valid from cycle 0 is accepted: the reset walk or the wake of every way."""
    build = env.build
    walk = max(build.sets, build.hist_entries // 32) + 1 + RESET_LATENCY
    ways_on = env.power.first_all_on()
    if ways_on is None:
        raise TestbenchError("a way has not seen power-good after the reset")
    return max(walk, ways_on + 2)


class ResetMonitor:
    """Checks the port levels around every reset and records every APB completion."""

    def __init__(self, env):
        dut = env.dut
        self.dut = dut
        slave = [(p, name) for p in range(NUM_PORTS) for name in ("aw", "w", "ar", "r", "b")]
        memory = [(s, name) for s in range(env.slices) for name in ("aw", "w", "ar", "r", "b")]
        self.slave_readies = [getattr(dut, f"s{p}_axi_{name}ready") for p, name in slave if name in ("aw", "w", "ar")]
        self.slave_valids = [getattr(dut, f"s{p}_axi_{name}valid") for p, name in slave if name in ("r", "b")]
        self.memory_valids = [getattr(dut, f"m{s}_axi_{name}valid") for s, name in memory if name in ("aw", "w", "ar")]
        self.memory_readies = [getattr(dut, f"m{s}_axi_{name}ready") for s, name in memory if name in ("r", "b")]
        self.label = "power-on reset"
        self.edge = 0
        self.low = set()
        self.first_low_edge = None
        self.round_low_edge = None
        self.release_edge = None
        self.reset_edges = 0
        self.first_accept = None
        self.apb_done = []
        self.errors = []
        self.reported = 0

    def expect(self, signal, value):
        seen = level(signal)
        wanted = format(value, f"0{len(seen)}b")
        if seen != wanted:
            self.errors.append(f"{self.label}, {self.where()}: {signal._name} is {seen}, expected {wanted}")

    def where(self):
        if self.release_edge is None or self.edge <= self.release_edge:
            return f"edge {self.edge}"
        return f"cycle {self.cycle_of(self.edge)}"

    def cycle_of(self, edge):
        """Number of the cycle that ends at ``edge``, counted from cycle 0 of the latest reset."""
        return edge - self.release_edge - 1

    def mark(self, label):
        self.label = label
        self.reset_edges = 0
        self.round_low_edge = None
        self.release_edge = None
        self.first_accept = None

    async def run(self):
        dut = self.dut
        closed_outputs = (self.slave_readies + self.slave_valids + self.memory_valids + self.memory_readies
                          + [dut.pready, dut.irq])
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            edge = self.edge
            if level(dut.rst_n) == "0":
                self.low.add(edge)
                if self.first_low_edge is None:
                    self.first_low_edge = edge
                if self.round_low_edge is None:
                    self.round_low_edge = edge
            elif edge - 1 in self.low:
                self.release_edge = edge
            self.reset_edges += edge - RESET_LATENCY in self.low

            # Levels of the cycle that this edge ends, which started at the edge before
            start = edge - 1
            closed = start in self.low or start - 1 in self.low
            reset_state = start - RESET_LATENCY in self.low and not closed
            if self.first_low_edge is None or start < self.first_low_edge:
                pass
            elif closed:
                for signal in closed_outputs:
                    self.expect(signal, 0)
            elif reset_state:
                for signal in self.slave_readies + self.slave_valids + self.memory_valids + [dut.pready, dut.irq]:
                    self.expect(signal, 0)
                for signal in self.memory_readies:
                    self.expect(signal, 1)
            else:
                for signal in self.memory_readies + [dut.pready]:
                    self.expect(signal, 1)

            # First AR accept of port 0 after the latest release
            if (self.release_edge is not None and self.first_accept is None and edge > self.release_edge
                    and level(dut.s0_axi_arvalid) == "1" and level(dut.s0_axi_arready) == "1"):
                self.first_accept = self.cycle_of(edge)

            # APB completions
            if level(dut.psel) == "1" and level(dut.penable) == "1" and level(dut.pready) == "1":
                self.apb_done.append((self.label, edge, level(dut.pslverr), level(dut.prdata)))

    def check(self, log, reset_cycles):
        """Log the mismatches of this reset."""
        if self.reset_edges != reset_cycles:
            self.errors.append(f"{self.label}: {self.reset_edges} reset edges, expected {reset_cycles}")
        log.info("%s: the monitor counts the first AR accept of port 0 in cycle %s", self.label, self.first_accept)
        for error in self.errors[self.reported:]:
            log.error("%s", error)
        self.reported = len(self.errors)

    def finish(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} reset mismatches, first: " + "; ".join(self.errors[:4]))


class Transfer:
    """One APB transfer of a reset round and what it must return."""

    def __init__(self, name, write, addr, data=0, pslverr=0, rdata=None):
        self.name = name
        self.write = write
        self.addr = addr
        self.data = data
        self.pslverr = pslverr
        self.rdata = rdata
        self.request = None

    def drive(self, dut, enable):
        dut.psel.value = 1
        dut.penable.value = enable
        dut.pwrite.value = int(self.write)
        dut.paddr.value = self.addr
        dut.pwdata.value = self.data
        dut.pstrb.value = 0xF if self.write else 0

    def describe(self):
        kind = f"write of {self.data:#x} to" if self.write else "read of"
        return f"{self.name} ({kind} {self.addr:#06x})"


class ResetApb:
    """Drives APB in reset, where the testbench's own master is stopped, and hands the open transfer over."""

    def __init__(self, env, monitor):
        self.env = env
        self.dut = env.dut
        self.monitor = monitor
        self.plan = []
        self.current = None
        self.phase = 0
        self.finished = []

    def start(self, plan):
        self.plan = list(plan)
        self.current = None
        self.phase = 0
        self.finished = []
        self.step(first=True)

    def step(self, first=False):
        """Called after each edge: note a completion at that edge, then drive the next cycle."""
        dut = self.dut
        if not first and self.current is not None:
            if self.phase == 2 and level(dut.pready) == "1":
                self.finished.append((self.current, self.monitor.edge))
                self.current = None
            elif self.phase == 1:
                self.phase = 2
                self.current.drive(dut, 1)
                return
        if self.current is None and self.plan:
            transfer = self.plan.pop(0)
            if transfer is not None:
                self.current = transfer
                self.phase = 1
                transfer.drive(dut, 0)
                return
        if self.current is None:
            dut.psel.value = 0
            dut.penable.value = 0

    def redrive(self):
        """Drive the open transfer again, after the testbench's master has cleared the pins."""
        if self.current is not None:
            self.current.drive(self.dut, int(self.phase == 2))

    def hand_over(self):
        """Give the open transfer to the testbench's master, which drives from cycle 0 on."""
        apb = self.env.apb
        if self.current is None:
            return
        transfer = self.current
        request = {"write": transfer.write, "addr": transfer.addr, "data": transfer.data,
                   "strb": 0xF if transfer.write else 0, "event": Event()}
        scoreboard = self.env.scoreboard
        if transfer.write and scoreboard is not None:
            # Tell the model at completion, because a write acts two cycles after its access phase
            request["on_done"] = lambda done: scoreboard.reg_write(done["cycle"], transfer.addr, transfer.data)
        transfer.request = request
        apb.current = request
        apb.phase = self.phase
        transfer.drive(self.dut, int(self.phase == 2))
        self.current = None


def hold_ports_in_reset(env):
    """Offer every transfer the block could take or give, so that the closed ports meet them."""
    dut = env.dut
    for port in range(NUM_PORTS):
        for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
            getattr(dut, f"s{port}_axi_{name}").value = 1
    for s in range(env.slices):
        for name in ("arready", "awready", "wready"):
            getattr(dut, f"m{s}_axi_{name}").value = 1


def offer_memory_responses(env, value):
    for s in range(env.slices):
        for name in ("rvalid", "bvalid"):
            getattr(env.dut, f"m{s}_axi_{name}").value = value


class Round:
    """One reset: its length, the APB transfers around it and the first requests after it."""

    def __init__(self, label, cycles, before=None, met=None, first_setup=None):
        self.label = label
        self.cycles = cycles
        self.before = before
        self.met = met
        self.first_setup = first_setup
        self.txns = []
        self.first = None

    def plan(self):
        """APB transfers by cycle: one set up in the cycle before rst_n falls and done in the cycle in which
        it falls, then one whose access phase meets the closed port and the reset edges."""
        if self.before is not None:
            return [self.before, self.met]
        return [None, self.met]


async def checked_reset(env, monitor, apb, stim, line, round_):
    """Hold reset for the round's cycles with every port offered a transfer, and queue the first requests."""
    dut = env.dut
    monitor.mark(round_.label)
    env.log.info("%s: reset held for %d cycles", round_.label, round_.cycles)

    # Set up the transfer done before the reset one cycle ahead, so that its access phase is the cycle in
    # which rst_n falls
    apb.start(round_.plan())
    if round_.before is not None:
        await RisingEdge(dut.clk)
        apb.step()
    env.in_reset = True
    dut.rst_n.value = 0
    env._abandon()
    apb.redrive()
    env.shadow.bytes.clear()
    for mem in env.mems:
        mem.lines.clear()
    hold_ports_in_reset(env)
    for index in range(round_.cycles):
        await RisingEdge(dut.clk)
        apb.step()
        # Offer memory responses from the first cycle in which the ports are closed
        if index == 0:
            offer_memory_responses(env, 1)

    def release():
        offer_memory_responses(env, 0)
        apb.hand_over()
        present(env, stim, line, round_)

    await env.reset(cycles=0, wait_init=False, on_release=release)


def present(env, stim, line, round_):
    """A read and a full-line write on every port from cycle 0, and the first APB read when the round asks."""
    for port in range(NUM_PORTS):
        round_.txns.append(env.send(port, stim.full_line_read(line + 2 * port, ident=port)))
        round_.txns.append(env.send(port, stim.full_line_write(line + 2 * port + 1, ident=port)))
    if round_.first_setup is None:
        if round_.met is None:
            return
        round_.first = env.apb.submit(False, ID)
        return
    first = round_.first_setup

    def setup(cycle):
        if cycle == first and round_.first is None:
            round_.first = env.apb.submit(False, ID)

    env.cycle_hooks.append(setup)


async def check_round(env, monitor, apb, round_):
    """Completion cycles and results of the APB transfers, accept cycles, data and registers."""
    label = round_.label
    errors = monitor.errors
    await env.cycles(AFTER_MET_DONE + 2)

    # The transfer done in the cycle in which rst_n falls
    if round_.before is not None:
        done = [edge for transfer, edge in apb.finished if transfer is round_.before]
        first_low = monitor.round_low_edge
        if not done or first_low is None or done[0] != first_low:
            errors.append(f"{label}: {round_.before.describe()} not done at the first edge that samples rst_n low "
                          f"(edge {first_low}), done at {done}")
        seen = [entry for entry in monitor.apb_done if entry[1] in done]
        if seen and seen[0][2] != "0":
            errors.append(f"{label}: {round_.before.describe()} answered PSLVERR {seen[0][2]}")

    # The transfer that met the reset edges, decoded again after them
    met = round_.met
    if met is not None:
        request = met.request
        if request is None or not request["event"].is_set():
            errors.append(f"{label}: {met.describe()} not completed after the reset")
        else:
            env.log.info("%s: %s completed in cycle %d with PSLVERR %d, PRDATA %#x", label, met.describe(),
                         request["cycle"], request["pslverr"], request["rdata"])
            if request["cycle"] != MET_DONE:
                errors.append(f"{label}: {met.describe()} completed in cycle {request['cycle']}, expected {MET_DONE}")
            if request["pslverr"] != met.pslverr:
                errors.append(f"{label}: {met.describe()} answered PSLVERR {request['pslverr']}, "
                              f"expected {met.pslverr}")
            if met.rdata is not None and request["rdata"] != met.rdata:
                errors.append(f"{label}: {met.describe()} read {request['rdata']:#x}, expected {met.rdata:#x}")

    # The first APB read of the round
    expected = FIRST_APB.get(round_.first_setup, AFTER_MET_DONE)
    first = round_.first
    if first is not None:
        env.log.info("%s: APB read of ID set up in cycle %s completed in cycle %s", label,
                     round_.first_setup if round_.first_setup is not None else MET_DONE + 1, first.get("cycle"))
        if not first["event"].is_set() or first["cycle"] != expected:
            errors.append(f"{label}: first APB read completed in cycle {first.get('cycle')}, expected {expected}")
        elif first["pslverr"] or first["rdata"] != ID_VALUE:
            errors.append(f"{label}: first APB read of ID gave {first['rdata']:#x} with PSLVERR "
                          f"{first['pslverr']}, expected {ID_VALUE:#x} without")

    # Requests held valid from cycle 0
    accept = walk_cycle(env)
    await env.cycles(accept)
    accepts = sorted({txn.accept_cycle for txn in round_.txns}, key=str)
    env.log.info("%s: AR and AW held from cycle 0 accepted in cycles %s, expected %d", label, accepts, accept)
    for txn in round_.txns:
        if txn.accept_cycle != accept:
            errors.append(f"{label}: {txn.describe()} held valid from cycle 0 accepted in cycle "
                          f"{txn.accept_cycle}, expected {accept}")
    await env.drain(limit=20000)
    status = await env.reg_read(INIT_STATUS)
    if not status & 1:
        errors.append(f"{label}: INIT_STATUS {status:#x} after the first accept")

    # Registers written around the reset: the scoreboard knows the transfer that met the reset
    policy = met.data if met is not None and met.write and met.addr == POLICY_MODE and not met.pslverr else 0
    for addr, wanted in ((POLICY_MODE, policy), (IRQ_ENABLE, 0)):
        value = await env.reg_read(addr, check=False)
        if value != wanted:
            errors.append(f"{label}: register {addr:#06x} reads {value:#x} after the reset, expected {wanted:#x}")
    if policy:
        await env.reg_write(POLICY_MODE, 0)
    monitor.check(env.log, round_.cycles)


def write_irq_enable(value):
    return Transfer("write done as rst_n falls", True, IRQ_ENABLE, value)


@cocotb.test()
async def reset_alone(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    monitor = ResetMonitor(env)
    apb = ResetApb(env, monitor)
    cocotb.start_soon(monitor.run())
    stim = Stimulus(env, random.Random(env.seed + 17))

    # Power on with one reset cycle and an APB read set up in cycle 0
    power_on = Round("power-on reset", 1, first_setup=0)
    dut.psel.value = 0
    dut.penable.value = 0
    await env.start(reset_cycles=1, wait_init=False,
                    on_release=lambda: present(env, stim, 0x700000, power_on))
    await check_round(env, monitor, apb, power_on)

    # Reset again while idle, with each kind of APB transfer around the reset
    rounds = [
        Round("idle reset 0", 8, before=write_irq_enable(0x1F),
              met=Transfer("write met by the reset", True, POLICY_MODE, 1)),
        Round("idle reset 1", 8, met=Transfer("read met by the reset", False, IRQ_ENABLE, rdata=0)),
        Round("idle reset 2", 2, first_setup=1),
        Round("idle reset 3", 1, met=Transfer("refused write met by the reset", True, ID, 0x1234, pslverr=1)),
        Round("idle reset 4", 3, first_setup=2),
    ]
    for index, round_ in enumerate(rounds):
        if round_.met is not None and round_.met.addr == IRQ_ENABLE:
            assert not await env.reg_write(IRQ_ENABLE, 0x1F)
        await checked_reset(env, monitor, apb, stim, 0x710000 + 16 * index, round_)
        await check_round(env, monitor, apb, round_)
    await env.end()
    monitor.finish()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env = LlcEnv(dut)
    env.watchdog_cycles = 4000
    monitor = ResetMonitor(env)
    apb = ResetApb(env, monitor)
    cocotb.start_soon(monitor.run())
    await env.start()
    monitor.check(env.log, 8)
    rng = random.Random(env.seed + 31)
    stim = Stimulus(env, rng)
    for mem in env.mems:
        mem.read_latency = 30
        mem.read_jitter = 40
        mem.interleave = True
        mem.aw_ready_prob = 0.5
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.7)
    shapes = [
        dict(cycles=8, before=write_irq_enable(0xF), met=Transfer("read met by the reset", False, ID, rdata=ID_VALUE)),
        dict(cycles=1, first_setup=2),
        dict(cycles=3, met=Transfer("write met by the reset", True, POLICY_MODE, 2)),
        dict(cycles=2, first_setup=0),
    ]

    for round_index in range(scaled(4)):
        shape = shapes[round_index % len(shapes)]

        # Start traffic and reset while it is in flight
        pool = [0x800000 + index * 5 for index in range(48)]
        for index in range(160):
            env.send(index % 4, stim.burst(rng.choice(pool), rng.random() < 0.5, ident=rng.randrange(8)))
        await env.cycles(150 + 40 * (round_index % 3))
        in_flight = len(env.outstanding) + sum(len(p.ar_queue) + len(p.aw_queue) for p in env.ports)
        env.log.info("round %d: reset with %d requests in flight", round_index, in_flight)

        # Check the first cycles after the reset on every port and on APB
        env.txns.clear()
        round_ = Round(f"mid-traffic reset {round_index}", **shape)
        await checked_reset(env, monitor, apb, stim, 0x900000 + 16 * round_index, round_)
        await check_round(env, monitor, apb, round_)
    await env.end()
    monitor.finish()
