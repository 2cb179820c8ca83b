"""Write hits beside drained write-back entries."""

import random

import cocotb

from llc_agents import TestbenchError, make_write
from llc_defs import BURST_INCR, LINE_BYTES
from llc_env import LlcEnv, Registers
from llc_stimulus import Stimulus
from top_hazards import final_record, wait_for

WRITE_BACK_ENTRIES = 16
RESPONSE_GAP = 30
ANSWER_WAIT = 200
WATCHDOG = 1000
FILL_PORT = 0
READ_BACK_PORT = 1
LAST_PORTS = (2, 3)


def answer_cycle(txn):
    """Cycle of the B of a write or of the first R beat of a read."""
    return txn.done_cycle if txn.write else txn.first_cycle


def latency(txn):
    return answer_cycle(txn) - txn.accept_cycle


class MemoryLog:
    """Handshakes of one memory port as its monitor reports them."""

    def __init__(self, env, s):
        self.s = s
        self.ar = []
        self.aw = []
        self.w = 0
        self.b = []
        env.event_hooks.append(self.event)

    def event(self, name, cycle, s, *fields):
        if s != self.s:
            return
        if name == "mem_ar":
            self.ar.append((cycle, fields[1] // LINE_BYTES))
        elif name == "mem_aw":
            self.aw.append((cycle, fields[0], fields[1] // LINE_BYTES))
        elif name == "mem_w":
            self.w += 1
        elif name == "mem_b":
            self.b.append((cycle, fields[0]))


class DrainedEntryBench:
    """Line H resident in set s + 1, and lines X0 to X15 of set s pushed through one way into the
    write-back buffer while memory holds their Bs."""

    def __init__(self, env, regs, stim, s):
        self.env = env
        self.regs = regs
        self.stim = stim
        self.s = s
        self.mem = env.mems[s]
        self.memory = MemoryLog(env, s)
        build = env.build
        set_index = 9 % build.sets
        tag = 0x90 + 0x20 * s
        self.way = build.ways // 2
        self.hit_line = env.addr_for(s, (set_index + 1) % build.sets, tag) // LINE_BYTES
        self.lines = [env.addr_for(s, set_index, tag + 1 + index) // LINE_BYTES for index in range(WRITE_BACK_ENTRIES)]
        self.entries = {}

    def fail(self, text):
        raise TestbenchError(f"slice {self.s}: {text}")

    async def settle(self):
        env = self.env
        await env.drain()
        await wait_for(env, lambda: not any(fill[0] == self.s for fill in env.pending_fills), 2000,
                       f"fills of slice {self.s}")
        await env.drain_memory()

    async def fill_hit_line(self):
        read = self.env.send(FILL_PORT, self.stim.full_line_read(self.hit_line, ident=1))
        await self.settle()
        if final_record(read)["outcome_name"] != "miss":
            self.fail(f"the first read of line H {self.hit_line:#x} did not miss")
        self.env.log.info("slice %d: line H %#x filled", self.s, self.hit_line)

    def send_last(self, make_requests):
        return [self.env.send(port, txn) for port, txn in zip(LAST_PORTS, make_requests())]

    def check_last(self, txns, outcomes, when):
        if len({txn.accept_cycle for txn in txns}) != 1:
            self.fail(f"{when}: the requests of line H were accepted in cycles "
                      f"{[txn.accept_cycle for txn in txns]}, not in one cycle, so the case was not reached")
        seen = [final_record(txn)["outcome_name"] for txn in txns]
        if seen != outcomes:
            self.fail(f"{when}: the requests of line H committed as {seen}, expected {outcomes}")

    async def idle_latencies(self, make_requests, outcomes):
        txns = self.send_last(make_requests)
        await self.settle()
        self.check_last(txns, outcomes, "on the idle slice")
        latencies = [latency(txn) for txn in txns]
        self.env.log.info("slice %d: idle latencies of %s: %s cycles", self.s,
                          ", ".join(txn.describe() for txn in txns), latencies)
        return latencies

    async def mask_one_way(self):
        for part in range(self.env.build.parts):
            assert not await self.regs.set_way_mask(part, 1 << self.way), f"WAY_MASK[{part}] write refused"
        self.env.log.info("slice %d: every partition masked to way %d", self.s, self.way)

    async def restore(self):
        self.mem.release_b()
        await self.settle()
        for part in range(self.env.build.parts):
            assert not await self.regs.set_way_mask(part, (1 << self.env.build.ways) - 1)

    async def answered(self, txns, what):
        """Wait for the answers with the Bs still held. Past the limit, let the Bs go and report when the
        requests were answered."""
        env = self.env
        start = env.cycle
        while not all(txn.done for txn in txns) and env.cycle - start < ANSWER_WAIT:
            await env.cycles(1)
        if all(txn.done for txn in txns):
            return
        held = self.mem.waiting_b_ids()
        released = env.cycle
        self.mem.release_b()
        await env.drain()
        seen = "; ".join(f"{txn.describe()} accepted in cycle {txn.accept_cycle}, answered in cycle "
                         f"{answer_cycle(txn)}" for txn in txns)
        self.fail(f"{what} not answered within {ANSWER_WAIT} cycles while memory held the Bs of entries {held}. "
                  f"Once every B was let go in cycle {released}: {seen}")

    async def take_every_entry(self):
        env, memory = self.env, self.memory

        # Write X0 to X15 with Bs held
        self.mem.hold_b(range(WRITE_BACK_ENTRIES))
        aw_mark, w_mark = len(memory.aw), memory.w
        for index, line in enumerate(self.lines):
            write = env.send(FILL_PORT, self.stim.full_line_write(line, ident=2))
            await self.answered([write], f"full-line write of X{index}")
            record = final_record(write)
            if record["outcome_name"] != "miss" or record["evict"] != (index > 0):
                self.fail(f"write of X{index} ({line:#x}) committed as {record['outcome_name']} with evict "
                          f"{record['evict']}")

        # Check the fifteen busy entries
        busy = WRITE_BACK_ENTRIES - 1
        await wait_for(env, lambda: memory.w - w_mark == 2 * busy, 200, f"W beats of {busy} write-backs")
        self.entries = {line: ident for _, ident, line in memory.aw[aw_mark:]}
        if sorted(self.entries) != sorted(self.lines[:-1]) or len(set(self.entries.values())) != busy:
            self.fail(f"memory took write-backs {self.entries}, expected X0 to X14 in {busy} entries")
        env.log.info("slice %d: X0 to X14 wait for their Bs in %d entries", self.s, busy)

    async def read_back(self, index, evict):
        """Read X<index> from its write-back entry, and return the read."""
        env, memory = self.env, self.memory
        line = self.lines[index]
        ar_mark, w_mark = len(memory.ar), memory.w
        read = env.send(READ_BACK_PORT, self.stim.full_line_read(line, ident=3))
        await self.answered([read], f"64-byte read of X{index}")
        record = final_record(read)
        if record["outcome_name"] != "miss" or record["src_name"] != "wbuf" or record["evict"] != evict:
            self.fail(f"read of X{index} committed as {record['outcome_name']} from {record['src_name']} with "
                      f"evict {record['evict']}, expected a miss from the write-back buffer with evict {evict}")
        if memory.ar[ar_mark:]:
            self.fail(f"the read of X{index} reached memory")
        if evict:
            await wait_for(env, lambda: memory.w - w_mark == 2, 200, f"W beats of the eviction by X{index}")
        env.log.info("slice %d: read of X%d answered in cycle %d from entry %d, Bs of entries %s held", self.s,
                     index, read.done_cycle, self.entries[line], self.mem.waiting_b_ids())
        return read

    async def release(self, index, cycle):
        """From the given cycle on, let memory send the B of the entry of X<index> alone."""
        env, memory = self.env, self.memory
        entry = self.entries[self.lines[index]]
        await env.cycles(max(0, cycle - env.cycle))
        b_mark = len(memory.b)
        self.mem.release_b([entry])
        await wait_for(env, lambda: len(memory.b) > b_mark, 100, f"B of entry {entry}")
        b_cycle, ident = memory.b[b_mark]
        if ident != entry:
            self.fail(f"memory sent the B of entry {ident} while only entry {entry} was let go")
        env.log.info("slice %d: B of entry %d (X%d) in cycle %d", self.s, entry, index, b_cycle)
        return b_cycle

    async def run(self, make_requests, outcomes, read_backs):
        env = self.env

        # Fill H, measure idle latencies
        # No latency is specified for a write hit, so the last requests are timed here on the idle slice
        # first, and the end of the sequence must repeat those latencies exactly.
        await self.fill_hit_line()
        idle = await self.idle_latencies(make_requests, outcomes)

        # Take every entry through one way
        await self.mask_one_way()
        await self.take_every_entry()

        # Read back, release each B alone
        b_cycle = None
        for step, index in enumerate(read_backs):
            if b_cycle is not None:
                await env.cycles(max(0, b_cycle + RESPONSE_GAP - env.cycle))
            read = await self.read_back(index, evict=int(step == 0))
            b_cycle = await self.release(index, read.done_cycle + RESPONSE_GAP)

        # Repeat the last requests
        await env.cycles(max(0, b_cycle + RESPONSE_GAP - env.cycle))
        b_count = len(self.memory.b)
        held = len(self.mem.waiting_b_ids())
        txns = self.send_last(make_requests)
        await self.answered(txns, "request of line H " + ", ".join(txn.describe() for txn in txns))
        self.check_last(txns, outcomes, f"{RESPONSE_GAP} cycles after the B")
        if len(self.memory.b) != b_count or len(self.mem.waiting_b_ids()) != held:
            self.fail(f"memory sent Bs {self.memory.b[b_count:]} while the requests of line H were open")
        latencies = [latency(txn) for txn in txns]
        env.log.info("slice %d: requests of line H accepted in cycle %d with %d Bs held, latencies %s cycles, "
                     "idle %s", self.s, txns[0].accept_cycle, held, latencies, idle)
        if latencies != idle:
            self.fail(f"requests {', '.join(txn.describe() for txn in txns)} accepted in cycle "
                      f"{txns[0].accept_cycle}, {RESPONSE_GAP} cycles after the B of the last entry read back, "
                      f"with the Bs of {held} entries held: latencies {latencies} cycles, expected the idle "
                      f"latencies {idle}")
        await self.restore()


async def run_case(dut, make_requests, outcomes, read_backs):
    env = LlcEnv(dut)
    env.watchdog_cycles = WATCHDOG
    await env.start()
    regs = Registers(env)
    stim = Stimulus(env, random.Random(env.seed + 401))
    for s in sorted({0, env.slices - 1}):
        bench = DrainedEntryBench(env, regs, stim, s)
        await bench.run(lambda bench=bench: make_requests(bench, stim), outcomes, read_backs)
    await env.end()


def full_line_write(bench, stim):
    return [stim.full_line_write(bench.hit_line, ident=4)]


def partial_write(bench, stim):
    # Leave words 5 and 7 partly written, which makes the hit a self-fill
    base = bench.hit_line * LINE_BYTES
    offsets = list(range(32, 40)) + [42, 43, 44, 61]
    values = {base + offset: stim.rng.randrange(256) for offset in offsets}
    return [make_write(base + 32, values, 0, 5, BURST_INCR, id=4)]


def read_and_write(bench, stim):
    return [stim.full_line_read(bench.hit_line, ident=5), stim.full_line_write(bench.hit_line, ident=4)]


@cocotb.test()
async def full_line_write_hit_after_one_drained_entry(dut):
    await run_case(dut, full_line_write, ["hit"], [14])


@cocotb.test()
async def partial_write_hit_after_one_drained_entry(dut):
    await run_case(dut, partial_write, ["self_fill"], [14])


@cocotb.test()
async def read_and_write_hits_after_two_drained_entries(dut):
    await run_case(dut, read_and_write, ["hit", "hit"], [14, 13])
