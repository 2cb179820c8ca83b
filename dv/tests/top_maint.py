"""Maintenance operations at the ports."""

import random

import cocotb

from llc_agents import TestbenchError, make_write, ready_pattern
from llc_defs import BURST_INCR, LINE_BYTES, REGS, RESP_SLVERR, home_slice
from llc_env import LlcEnv, WatchdogError
from llc_errors import IRQ_WRITE_BACK, WB_RESP_ERR, WB_VALID, word_write
from llc_stimulus import Stimulus

CLEAN = 1
INVALIDATE = 2
CLEAN_INVALIDATE = 3
OP_NAMES = {CLEAN: "clean", INVALIDATE: "invalidate", CLEAN_INVALIDATE: "clean-invalidate"}
RANGE = 0
PARTITION = 1
ALL = 2
IRQ_MAINT = 0x4
BUSY = 0x1
DONE = 0x2


def command(op, scope, part=0):
    return op | scope << 4 | part << 8


class Maint:
    """Register access that the scoreboard sees in the cycle it happens, and the done watch."""

    def __init__(self, env):
        if env.scoreboard is None:
            raise TestbenchError("the maintenance tests need the scoreboard (BW_TB_SCOREBOARD=1)")
        self.env = env
        self.board = env.scoreboard
        self.running = False
        self.irq_level = 0
        self.done_cycle = None
        self.start_cycle = None
        self.records = []
        env.cycle_hooks.append(self._watch)
        env.commit_hooks.append(self._commit)
        env.work_checks.append(lambda: self.running)

    def _watch(self, cycle):
        level = int(self.env.dut.irq.value)
        if level and not self.irq_level:
            # irq is sampled at the edge that ends the previous cycle
            self.done_cycle = cycle - 1
            self.running = False
            self.board.maint_done(cycle - 1, "irq rose")
        self.irq_level = level

    def _commit(self, record):
        if record["kind_name"] == "maint":
            self.records.append(record)

    def forget(self):
        self.running = False
        self.irq_level = 0
        self.done_cycle = None

    def access(self, write, addr, data=0, strb=0xF):
        """Submit an APB transfer, checked against the scoreboard as it completes."""
        request = self.env.apb.submit(write, addr, data, strb)

        def check(request):
            if write:
                refused = bool(request["pslverr"])
                expected = self.board.reg_write(request["cycle"], addr, data, strb, pslverr=refused)
                if expected is not None and bool(expected) != refused:
                    raise TestbenchError(f"APB write {addr:#06x} = {data:#x} in cycle {request['cycle']}: PSLVERR "
                                         f"{int(refused)}, expected {int(bool(expected))}")
                if addr == REGS["maint_cmd"] and not refused:
                    self.running = True
                    self.done_cycle = None
                    self.start_cycle = request["cycle"]
            else:
                expected = self.board.reg_read(request["cycle"], addr)
                if expected is not None and expected != request["rdata"]:
                    raise TestbenchError(f"APB read {addr:#06x} in cycle {request['cycle']}: {request['rdata']:#x}, "
                                         f"expected {expected:#x}")

        request["on_done"] = check
        return request

    async def write(self, addr, data, strb=0xF):
        request = self.access(True, addr, data, strb)
        await self.env._apb_wait(request)
        return request["pslverr"]

    async def read(self, addr):
        request = self.access(False, addr)
        await self.env._apb_wait(request)
        if request["pslverr"]:
            raise TestbenchError(f"APB read {addr:#06x} answered PSLVERR")
        return request["rdata"]

    async def bounds(self, first_line, last_line):
        first = first_line * LINE_BYTES
        last = last_line * LINE_BYTES
        for name, value in (("maint_addr_lo", first & 0xFFFFFFFF), ("maint_addr_hi", first >> 32),
                            ("maint_end_lo", last & 0xFFFFFFFF), ("maint_end_hi", last >> 32)):
            assert not await self.write(REGS[name], value), f"write to {name} refused"

    async def start(self, op, scope, part=0, lines=None):
        if lines is not None:
            await self.bounds(*lines)
        refused = await self.write(REGS["maint_cmd"], command(op, scope, part))
        if refused:
            raise TestbenchError(f"start of {OP_NAMES[op]} scope {scope} refused")
        self.env.log.info("%s of scope %d started in cycle %d", OP_NAMES[op], scope, self.start_cycle)

    async def wait_done(self, limit):
        """Wait for the interrupt; the limit is a cycle watchdog."""
        env = self.env
        begin = env.cycle
        while self.running:
            await env.cycles(1)
            if env.cycle - begin > limit:
                raise WatchdogError(f"maintenance not done {limit} cycles after cycle {begin}")
        env.log.info("maintenance done in cycle %d, %d cycles after its start", self.done_cycle,
                     self.done_cycle - self.start_cycle)
        status = await self.read(REGS["maint_status"])
        if status != DONE:
            raise TestbenchError(f"MAINT_STATUS {status:#x} after done, expected DONE alone")
        irq_status = await self.read(REGS["irq_status"])
        if not irq_status & IRQ_MAINT:
            raise TestbenchError(f"IRQ_STATUS {irq_status:#x} after done lacks the maintenance bit")
        assert not await self.write(REGS["irq_status"], IRQ_MAINT)
        assert not await self.write(REGS["maint_status"], DONE)
        await env.cycles(4)
        if int(env.dut.irq.value):
            raise TestbenchError("irq still high after IRQ_STATUS bit 2 was cleared")
        return self.done_cycle

    def walk_limit(self):
        build = self.env.build
        return 8 * build.sets + 64 * build.ways + 4000


async def setup(dut, watchdog=6000, seed=None):
    env = LlcEnv(dut, seed=seed)
    env.watchdog_cycles = watchdog
    await env.start()
    maint = Maint(env)
    assert not await maint.write(REGS["irq_enable"], IRQ_MAINT)
    return env, maint, Stimulus(env, random.Random(env.seed + 91))


async def set_part(maint, user, part):
    addr = REGS["part_map_base"] + 4 * (user // 8)
    value = await maint.read(addr)
    shift = 4 * (user % 8)
    assert not await maint.write(addr, (value & ~(0xF << shift)) | part << shift)


def final_outcome(txn):
    records = [record for record in txn.commits if record["outcome_name"] != "replay"]
    if len(records) != 1:
        raise TestbenchError(f"{txn.describe()} has {len(records)} commits other than replay")
    record = records[0]
    return record["outcome_name"] if record["outcome_name"] != "miss" else "miss_" + record["src_name"]


def memory_bytes(env, line):
    return bytes(env.mems[home_slice(line, env.slices)].line_data(line))


def shadow_bytes(env, line):
    return bytes(env.shadow.value(line * LINE_BYTES + offset) for offset in range(LINE_BYTES))


def check_model_memory(env):
    """Memory must hold what the model says, except poisoned words."""
    checked = 0
    for line, (data, poison) in env.scoreboard.expected_memory().items():
        want = data.to_bytes(LINE_BYTES, "little")
        seen = memory_bytes(env, line)
        for word in range(8):
            if poison >> word & 1:
                continue
            if seen[8 * word:8 * word + 8] != want[8 * word:8 * word + 8]:
                raise TestbenchError(f"memory line {line:#x} word {word}: {seen[8 * word:8 * word + 8].hex()}, "
                                     f"model {want[8 * word:8 * word + 8].hex()}")
        checked += 1
    env.log.info("memory matches the model on %d lines", checked)


def resync_shadow(env):
    """Take dropped dirty bytes out of the flat memory after an invalidate, with memory quiet."""
    model = env.scoreboard.model
    changed = 0
    for addr in list(env.shadow.bytes):
        line = addr // LINE_BYTES
        slice_model = model.slices[home_slice(line, env.slices)]
        if line in slice_model.data:
            value = (slice_model.data[line][0] >> (8 * (addr % LINE_BYTES))) & 0xFF
        else:
            value = memory_bytes(env, line)[addr % LINE_BYTES]
        if env.shadow.bytes[addr] != value:
            changed += 1
        env.shadow.settle(addr, value)
    return changed


class Case:
    """Lines of one directed case: in scope or not, dirty or clean."""

    def __init__(self, env, stim, rng):
        self.env = env
        self.stim = stim
        self.rng = rng
        self.lines = {}

    def add(self, line, in_scope, dirty, user=0):
        self.lines[line] = (in_scope, dirty, user)

    async def load(self):
        env = self.env
        for index, (line, (_, dirty, user)) in enumerate(self.lines.items()):
            if dirty:
                env.send(index % 4, self.stim.full_line_write(line, ident=index % 8, user=user))
            else:
                env.send(index % 4, self.stim.full_line_read(line, ident=index % 8, user=user))
        await env.drain()

    async def read_back(self):
        env = self.env
        reads = {}
        for index, (line, (_, _, user)) in enumerate(self.lines.items()):
            reads[line] = env.send(index % 4, self.stim.full_line_read(line, ident=8 + index % 8, user=user))
        await env.drain()
        return {line: final_outcome(txn) for line, txn in reads.items()}


def pick_lines(rng, count, first, last):
    """Both ends of a range and random lines between them."""
    chosen = {first, last}
    while len(chosen) < count:
        chosen.add(rng.randrange(first, last + 1))
    return sorted(chosen)


def same_set_lines(env, first, last, set_index, count):
    """Up to ``count`` lines of one set of one slice inside a range."""
    sets = env.build.sets
    by_slice = {}
    for line in range(first + (set_index - first) % sets, last + 1, sets):
        by_slice.setdefault(home_slice(line, env.slices), []).append(line)
    best = max(by_slice.values(), key=len, default=[])
    return best[:count]


async def directed_case(env, maint, stim, rng, op, scope, large, base):
    build = env.build
    case = Case(env, stim, rng)
    part_in = build.parts - 1
    part_out = 0 if build.parts > 1 else None
    user_in, user_out = 5, 6
    await set_part(maint, user_in, part_in)
    if part_out is not None:
        await set_part(maint, user_out, part_out)

    # Lines in and out of scope, dirty and clean
    set_index = (base // 7) % build.sets
    if scope == RANGE:
        count = build.sets * build.ways + 100 if large else min(40, build.sets * build.ways)
        first, last = base, base + count - 1
        for index, line in enumerate(pick_lines(rng, min(24, count), first, last)):
            case.add(line, True, index % 3 != 2, user_in)
        case.add(first - 1, False, True, user_in)
        case.add(last + 1, False, True, user_in)
        if large:
            for index, line in enumerate(same_set_lines(env, first, last, set_index, 3)):
                case.add(line, True, index != 1, user_in)
        kind = "line ops" if count <= build.sets * build.ways else "a set walk"
    else:
        first = last = None
        for index in range(24):
            case.add(base + 37 * index, True, index % 3 != 2, user_in)
        if part_out is not None:
            for index in range(8):
                case.add(base + 37 * index + 5, scope == ALL, index % 2 == 0, user_out)
        kind = "a set walk"

        # Several lines of one set, from both partitions, to make the set op repeat
        for tag in range(3):
            case.add(env.addr_for(0, set_index, 0x300 + base % 97 * 8 + tag) // LINE_BYTES, True, tag != 1, user_in)
            if part_out is not None:
                other = env.addr_for(0, set_index, 0x380 + base % 97 * 8 + tag) // LINE_BYTES
                case.add(other, scope == ALL, tag != 2, user_out)
    await case.load()
    env.log.info("%s of scope %d over %d lines as %s", OP_NAMES[op], scope, len(case.lines), kind)

    # Run the operation with nothing else going on
    await maint.start(op, scope, part_in, None if scope != RANGE else (first, last))
    await maint.wait_done(maint.walk_limit())

    # Every dirty line in scope of a clean reached memory by done
    if op != INVALIDATE:
        for line, (in_scope, dirty, _) in case.lines.items():
            if in_scope and dirty and memory_bytes(env, line) != shadow_bytes(env, line):
                raise TestbenchError(f"{OP_NAMES[op]}: memory of line {line:#x} at done misses the written data")
    await env.drain_memory()
    check_model_memory(env)
    if op == INVALIDATE:
        env.log.info("invalidate dropped %d written bytes", resync_shadow(env))

    # A following read hits out of scope and after a clean, and misses otherwise
    outcomes = await case.read_back()
    for line, (in_scope, dirty, _) in case.lines.items():
        expected = {"hit"} if not in_scope or op == CLEAN else {"miss_mem", "miss_wbuf"}
        if outcomes[line] not in expected:
            raise TestbenchError(f"{OP_NAMES[op]} of scope {scope}: read of line {line:#x} (in scope {in_scope}, "
                                 f"dirty {dirty}) was a {outcomes[line]}, expected {sorted(expected)}")
    occupancy = await maint.read(0x1000 + 32 * part_in + 0x18)
    env.log.info("%s of scope %d: reads after done as expected, occupancy of partition %d is %d", OP_NAMES[op],
                 scope, part_in, occupancy)


@cocotb.test()
async def every_operation_in_every_scope(dut):
    env, maint, stim = await setup(dut)
    rng = random.Random(env.seed + 93)
    base = 0x4000000
    for op in (CLEAN, INVALIDATE, CLEAN_INVALIDATE):
        for scope, large in ((RANGE, False), (RANGE, True), (PARTITION, False), (ALL, False)):
            base += 0x100000 + 1
            await directed_case(env, maint, stim, rng, op, scope, large, base)

            # Leave an empty cache for the next case
            await maint.start(CLEAN_INVALIDATE, ALL)
            await maint.wait_done(maint.walk_limit())
    env.log.info("every operation and scope checked, %d maintenance records seen", len(maint.records))
    await env.end()


def random_traffic(env, stim, rng, pool, count, users):
    for index in range(count):
        txn = stim.burst(rng.choice(pool), rng.random() < 0.45, ident=rng.randrange(8), user=rng.choice(users),
                         density=rng.choice([1.0, 0.5]))
        env.send(rng.randrange(4), txn)


@cocotb.test()
async def operations_under_random_traffic(dut):
    await traffic_case(dut)


@cocotb.test()
async def operations_under_random_traffic_seed_5(dut):
    # Seed 5 on the min build once took a line from a write-back entry two cycles after its B
    await traffic_case(dut, seed=5)


async def traffic_case(dut, seed=None):
    env, maint, stim = await setup(dut, watchdog=8000, seed=seed)
    env.progress_every = 4000
    rng = random.Random(env.seed + 95)
    build = env.build
    part = build.parts - 1
    users = [1, 2, 3, 4]
    for user in users[:2]:
        await set_part(maint, user, part)

    # Memory with random latency and stalls, random R and B ready
    for mem in env.mems:
        mem.read_latency = 20
        mem.read_jitter = 60
        mem.interleave = True
        mem.ar_ready_prob = 0.7
        mem.aw_ready_prob = 0.6
        mem.w_ready_prob = 0.7
    for port in env.ports:
        port.rready_fn = ready_pattern(port.rng, 0.8)
        port.bready_fn = ready_pattern(port.rng, 0.7)
        port.ar_gap = 0.3
        port.aw_gap = 0.3

    # A few sets per slice with more lines than ways
    pool = [env.addr_for(s, set_index, tag + 1) // LINE_BYTES for s in range(env.slices)
            for set_index in (3, 17 % build.sets, build.sets - 1) for tag in range(build.ways + 3)]
    random_traffic(env, stim, rng, pool, 300, users)
    await env.cycles(200)

    # Both operations start while traffic flows and run with more of it
    for op, scope in ((CLEAN_INVALIDATE, ALL), (CLEAN, PARTITION), (CLEAN_INVALIDATE, ALL)):
        random_traffic(env, stim, rng, pool, 300, users)
        await env.cycles(rng.randrange(20, 120))
        await maint.start(op, scope, part)
        random_traffic(env, stim, rng, pool, 200, users)
        await maint.wait_done(maint.walk_limit())
        env.log.info("%s done under traffic, %d reads and %d writes checked so far", OP_NAMES[op],
                     env.counts["reads_done"], env.counts["writes_done"])
    await env.drain()
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def partition_while_its_mask_shrinks(dut):
    env, maint, stim = await setup(dut)
    build = env.build
    part = build.parts - 1
    user = 7
    await set_part(maint, user, part)
    sets = [1, 6 % build.sets, build.sets // 2 + 1]

    # Fill every way of a few sets from the partition, half of them dirty
    lines = [env.addr_for(s, set_index, 0x40 + tag) // LINE_BYTES for s in range(env.slices) for set_index in sets
             for tag in range(build.ways)]
    for index, line in enumerate(lines):
        maker = stim.full_line_write if index % 2 else stim.full_line_read
        env.send(index % 4, maker(line, ident=index % 8, user=user))
    await env.drain()

    # Shrink the mask in the cycles around the start, and keep missing into the same sets
    mask_address = REGS["way_mask_base"] + 4 * part
    maint.access(True, mask_address, 0x3)
    await maint.start(CLEAN_INVALIDATE, PARTITION, part)
    maint.access(True, mask_address, 0x1)
    newcomers = [env.addr_for(s, set_index, 0x200 + tag) // LINE_BYTES for s in range(env.slices) for set_index in sets
                 for tag in range(2)]
    for index, line in enumerate(newcomers):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8, user=user))
    await maint.wait_done(maint.walk_limit())
    await env.drain()
    await env.drain_memory()
    check_model_memory(env)

    # Every line of the partition resident before the start, in any way, has left the cache
    reads = [env.send(index % 4, stim.full_line_read(line, ident=index % 8, user=user)) for index, line in enumerate(lines)]
    await env.drain()
    hits = [txn for txn in reads if final_outcome(txn) == "hit"]
    env.log.info("%d lines of partition %d read after done, %d hit", len(reads), part, len(hits))
    if hits:
        raise TestbenchError(f"{len(hits)} lines of the partition survived its clean-invalidate, first "
                             f"{hits[0].describe()}")
    assert not await maint.write(mask_address, (1 << build.ways) - 1)
    await env.end()


@cocotb.test()
async def read_of_line_in_write_back_buffer(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    for s in range(env.slices):
        line = env.lines_in_slice(s, 1, start=0x5000000 + 0x40 * s)[0]
        env.send(0, stim.full_line_write(line, ident=1))
        await env.drain()

        # The clean-invalidate puts the line in the buffer, where memory refuses its write
        stall_end = env.cycle + 500
        env.mems[s].stall_writes_until = stall_end
        mark = len(maint.records)
        await maint.start(CLEAN_INVALIDATE, RANGE, lines=(line, line))
        while not any(record["outcome_name"] == "maint" for record in maint.records[mark:]):
            await env.cycles(1)
        read = env.send(1, stim.full_line_read(line, ident=2))
        await env.drain()
        outcome = final_outcome(read)
        if outcome != "miss_wbuf":
            raise TestbenchError(f"read of line {line:#x} in the write-back buffer was a {outcome}")
        done = await maint.wait_done(maint.walk_limit() + 500)
        if done <= stall_end:
            raise TestbenchError(f"done in cycle {done} while memory refused the write-back until {stall_end}")
        env.log.info("slice %d: read answered from the buffer in cycle %d, done in cycle %d", s, read.done_cycle, done)
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def read_of_line_a_clean_left_in_write_back_buffer(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    build = env.build
    set_index = 13 % build.sets
    ways_of = track_ways(env)
    mask_address = REGS["way_mask_base"]
    for s in range(env.slices):
        line = env.addr_for(s, set_index, 0x81 + s) // LINE_BYTES
        env.send(0, stim.full_line_write(line, ident=1))
        await env.drain()

        # The clean copies the line into the buffer, where memory refuses its write
        stall_end = env.cycle + 600
        env.mems[s].stall_writes_until = stall_end
        mark = len(maint.records)
        await maint.start(CLEAN, RANGE, lines=(line, line))
        while not any(record["outcome_name"] == "maint" for record in maint.records[mark:]):
            await env.cycles(1)
        first = env.send(1, stim.full_line_read(line, ident=2))
        await env.drain()
        if final_outcome(first) != "hit":
            raise TestbenchError(f"read of line {line:#x} right after its clean was a {final_outcome(first)}")

        # A miss through the line's way drops the clean copy while the buffer still holds the line
        assert not await maint.write(mask_address, 1 << ways_of[line])
        await env.cycles(4)
        other = env.addr_for(s, set_index, 0x181 + s) // LINE_BYTES
        env.send(2, stim.full_line_read(other, ident=3))
        await env.drain()
        assert not await maint.write(mask_address, (1 << build.ways) - 1)
        second = env.send(3, stim.full_line_read(line, ident=4))
        await env.drain()
        if env.cycle >= stall_end:
            raise TestbenchError(f"slice {s}: the stall ended before the second read, the case was not reached")
        if final_outcome(second) != "miss_wbuf":
            raise TestbenchError(f"read of line {line:#x} after its clean copy was evicted was a "
                                 f"{final_outcome(second)}, expected a miss served from the write-back buffer")
        done = await maint.wait_done(maint.walk_limit() + 600)
        if done <= stall_end:
            raise TestbenchError(f"done in cycle {done} while memory refused the write-back until {stall_end}")
        env.log.info("slice %d: hit after the clean, buffer read in cycle %d after the eviction, done in cycle %d",
                     s, second.done_cycle, done)
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def partial_write_meets_clean_invalidate(dut):
    env, maint, stim = await setup(dut)
    rng = random.Random(env.seed + 97)
    lines = env.lines_in_slice(0, 24, start=0x5100000)
    replays = 0
    for delay, line in enumerate(lines):
        env.send(0, stim.full_line_write(line, ident=1))
        await env.drain()
        await maint.bounds(line, line)

        # A 4-byte write lands on the dirty line a few cycles around the op of that line
        mark = len(maint.records)
        request = maint.access(True, REGS["maint_cmd"], command(CLEAN_INVALIDATE, RANGE))
        await env.cycles(delay % 12)
        addr = line * LINE_BYTES + 4 * rng.randrange(16)
        values = {addr + index: rng.randrange(256) for index in range(4)}
        env.send(1, make_write(addr & ~31, values, 0, 5, BURST_INCR, id=2))
        await env._apb_wait(request)
        await maint.wait_done(maint.walk_limit())
        replays += sum(1 for record in maint.records[mark:] if record["outcome_name"] == "replay")
        await env.drain()
        read = env.send(2, stim.full_line_read(line, ident=3))
        await env.drain()
        env.log.info("write %d cycles after the start: read back as a %s", delay % 12, final_outcome(read))
    env.log.info("%d maintenance replays seen over %d lines", replays, len(lines))
    if not replays:
        raise TestbenchError("no clean-invalidate met the self-fill of its line, the case was not reached")
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def set_walk_waits_for_pending_ways(dut):
    env, maint, stim = await setup(dut)
    rng = random.Random(env.seed + 99)
    build = env.build
    miss_set, self_fill_set = 4 % build.sets, 9 % build.sets
    for mem in env.mems:
        mem.read_latency = 600

    # Per slice: a dirty line beside a slow miss in one set, a dirty line under a self-fill in another
    dirty, missing, partial = [], [], []
    for s in range(env.slices):
        dirty.append(env.addr_for(s, miss_set, 0x51) // LINE_BYTES)
        missing.append(env.addr_for(s, miss_set, 0x52) // LINE_BYTES)
        partial.append(env.addr_for(s, self_fill_set, 0x53) // LINE_BYTES)
    for index, line in enumerate(dirty + partial):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()
    for index, line in enumerate(missing):
        env.send(0, stim.full_line_read(line, ident=1))
    for index, line in enumerate(partial):
        addr = line * LINE_BYTES + 8 * rng.randrange(8) + 2
        env.send(1, make_write(addr & ~31, {addr: 0x5A, addr + 1: 0xA5}, 0, 5, BURST_INCR, id=2))
    await env.cycles(30)

    # The walk reaches both sets while their ways are pending
    mark = len(maint.records)
    await maint.start(CLEAN_INVALIDATE, ALL)
    await maint.wait_done(maint.walk_limit() + 600)
    await env.drain()
    replayed = {(record["slice"], record["line"]) for record in maint.records[mark:]
                if record["outcome_name"] == "replay"}
    env.log.info("set ops replayed: %s", sorted(replayed))
    for s in range(env.slices):
        if (s, miss_set) not in replayed:
            raise TestbenchError(f"set {miss_set} of slice {s} was not replayed behind its pending miss")
    for line in dirty + partial:
        if memory_bytes(env, line) != shadow_bytes(env, line):
            raise TestbenchError(f"line {line:#x} was not written to memory by the walk")
    reads = [env.send(index % 4, stim.full_line_read(line, ident=3)) for index, line in enumerate(missing + partial)]
    await env.drain()
    hits = [txn.describe() for txn in reads if final_outcome(txn) == "hit"]
    if hits:
        raise TestbenchError(f"lines filled during the walk survived it: {hits[:4]}")
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def clean_writes_back_poisoned_words(dut):
    env, maint, stim = await setup(dut)
    rng = random.Random(env.seed + 101)
    for s in range(env.slices):
        line = env.lines_in_slice(s, 1, start=0x5300000 + 0x80 * s)[0]
        mem = env.mems[s]

        # A fill whose first beat fails, then a write to the good half makes the line dirty
        mem.read_error_lines[line] = {0}
        first = stim.full_line_read(line, ident=1)
        first.expect_resp = RESP_SLVERR
        env.send(0, first)
        await env.drain()
        del mem.read_error_lines[line]
        addr = line * LINE_BYTES + 40 + rng.randrange(8)
        env.send(1, make_write(addr & ~31, {addr: rng.randrange(256)}, 0, 5, BURST_INCR, id=2))
        await env.drain()

        # The clean writes the line back with the strobes of the poisoned words low
        mark = len(env.events)
        await maint.start(CLEAN, RANGE, lines=(line, line))
        await maint.wait_done(maint.walk_limit())
        strobes = [event[4] for event in env.events[mark:] if event[0] == "mem_w" and event[2] == s]
        env.log.info("slice %d: write-back strobes %s", s, [hex(value) for value in strobes])
        if len(strobes) != 2 or strobes[0] != 0:
            raise TestbenchError(f"clean of a line with a poisoned beat wrote strobes {strobes}")
        again = stim.full_line_read(line, ident=3)
        again.expect_resp = RESP_SLVERR
        env.send(2, again)
        await env.drain()
        if final_outcome(again) != "hit":
            raise TestbenchError(f"read after the clean was a {final_outcome(again)}")
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def done_waits_for_b_of_evicted_line(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    build = env.build
    set_index = build.sets - 1
    ways_of = {}
    env.commit_hooks.append(lambda record: ways_of.__setitem__(record["line"], record["way"])
                            if record["outcome_name"] == "miss" else None)
    line = env.addr_for(0, set_index, 0x11) // LINE_BYTES
    env.send(0, stim.full_line_write(line, ident=1))
    await env.drain()

    # The memory of slice 0 holds every B while a miss evicts the dirty line during the walk
    mask_address = REGS["way_mask_base"]
    assert not await maint.write(mask_address, 1 << ways_of[line])
    hold_end = env.cycle + build.sets + 1500
    env.mems[0].hold_b_until = hold_end
    mark = len(env.events)
    await maint.start(CLEAN, ALL)
    env.send(1, stim.full_line_read(env.addr_for(0, set_index, 0x12) // LINE_BYTES, ident=2))
    done = await maint.wait_done(maint.walk_limit() + 1500)
    b_cycles = [event[1] for event in env.events[mark:] if event[0] == "mem_b" and event[2] == 0]
    last_op = max(record["cycle"] for record in maint.records if record["outcome_name"] == "maint")
    env.log.info("last op in cycle %d, B of slice 0 in cycles %s, done in cycle %d", last_op, b_cycles, done)
    if not b_cycles or done <= max(b_cycles):
        raise TestbenchError(f"done in cycle {done} before the B of the evicted line (B cycles {b_cycles})")
    if max(b_cycles) <= last_op:
        raise TestbenchError("the held B arrived before the last op, so done was not held by it")
    assert not await maint.write(mask_address, (1 << build.ways) - 1)
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def start_refused_while_busy_and_during_initialization(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    build = env.build
    lines = [env.addr_for(s, 2, 0x21 + tag) // LINE_BYTES for s in range(env.slices) for tag in range(3)]
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()

    # A second start while busy is refused and changes nothing; new bounds wait for the next start
    first = command(CLEAN_INVALIDATE, ALL)
    await maint.start(CLEAN_INVALIDATE, ALL)
    if not await maint.write(REGS["maint_cmd"], command(INVALIDATE, ALL)):
        raise TestbenchError("a start while BUSY was accepted")
    assert not await maint.write(REGS["maint_addr_lo"], 0x1240)
    status = await maint.read(REGS["maint_status"])
    seen = await maint.read(REGS["maint_cmd"])
    if status & BUSY != BUSY or seen != first:
        raise TestbenchError(f"after a refused start MAINT_STATUS {status:#x}, MAINT_CMD {seen:#x}, expected busy and {first:#x}")
    await maint.wait_done(maint.walk_limit())
    await env.drain_memory()
    check_model_memory(env)

    # Reset in the middle of a walk, with writes to memory held back so it lasts
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()
    for mem in env.mems:
        mem.hold_b_until = env.cycle + 4000
    await maint.start(CLEAN, ALL)
    await env.cycles(build.sets // 2 + 20)
    env.log.info("reset with %d maintenance records seen", len(maint.records))
    env.in_reset = True
    env.dut.rst_n.value = 0
    env._abandon()
    maint.forget()
    env.shadow.bytes.clear()
    for mem in env.mems:
        mem.lines.clear()
        mem.hold_b_until = None
    await env.cycles(4)

    # A read and a start in the first cycle after reset: the start is refused, the read waits
    line = env.lines_in_slice(0, 1, start=0x5200000)[0]
    presented = {}

    def present():
        presented["read"] = env.send(0, stim.full_line_read(line, ident=1))
        presented["start"] = maint.access(True, REGS["maint_cmd"], command(CLEAN, ALL))

    await env.reset(cycles=0, wait_init=False, on_release=present)
    start = presented["start"]
    await env._apb_wait(start)
    if not start["pslverr"]:
        raise TestbenchError(f"start in cycle {start['cycle']} after reset, before initialization, was accepted")
    await env.drain(limit=build.sets * 2 + build.hist_entries // 16 + 4000)
    env.log.info("start refused in cycle %d, read accepted in cycle %d", start["cycle"], presented["read"].accept_cycle)
    for name, value in (("maint_status", 0), ("maint_cmd", 0), ("irq_status", 0)):
        seen = await maint.read(REGS[name])
        if seen != value:
            raise TestbenchError(f"{name} reads {seen:#x} after reset, expected {value:#x}")

    # The first start after initialization runs, with an access in the same cycle
    await env.wait_init()
    assert not await maint.write(REGS["irq_enable"], IRQ_MAINT)
    env.send(1, stim.full_line_write(line, ident=2))
    await maint.start(CLEAN, ALL)
    await maint.wait_done(maint.walk_limit())
    await env.drain()
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


def track_ways(env):
    ways_of = {}
    env.commit_hooks.append(lambda record: ways_of.__setitem__(record["line"], record["way"])
                            if record["outcome_name"] == "miss" else None)
    return ways_of


def set_op_commits(maint, mark, slice_index, set_index, sets):
    return [record for record in maint.records[mark:]
            if record["slice"] == slice_index and record["outcome_name"] == "maint"
            and record["src"] == 1 and record["line"] & (sets - 1) == set_index]


@cocotb.test()
async def clean_of_all_under_a_hot_writer(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    rng = random.Random(env.seed + 103)
    build = env.build
    set_index = 5 % build.sets
    ways_of = track_ways(env)

    # Make two lines of one set dirty
    pair = [env.addr_for(0, set_index, 0x61 + tag) // LINE_BYTES for tag in range(2)]
    for index, line in enumerate(pair):
        env.send(index, stim.full_line_write(line, ident=index))
    await env.drain()

    # Aim the writer at the lower way, which a walk restarting at way 0 would meet again and again
    hot, quiet = sorted(pair, key=lambda line: ways_of[line])
    env.log.info("hot line %#x in way %d, quiet line %#x in way %d", hot, ways_of[hot], quiet, ways_of[quiet])
    running = [True]
    sent = [0]

    async def writer():
        while running[0]:
            env.send(2 + sent[0] % 2, word_write(hot, rng.randrange(8), rng.getrandbits(64), ident=3))
            sent[0] += 1
            await env.cycles(rng.randrange(1, 4))

    # Start the clean of all with the writer already hammering
    task = cocotb.start_soon(writer())
    await env.cycles(20)
    mark = len(maint.records)
    await maint.start(CLEAN, ALL)
    limit = maint.walk_limit()
    try:
        done = await maint.wait_done(limit)
        quiet_written = memory_bytes(env, quiet) == shadow_bytes(env, quiet)
    finally:
        running[0] = False
        await task
    entries = set_op_commits(maint, mark, 0, set_index, build.sets)
    env.log.info("done in cycle %d with %d writes of the hot line sent, set %d entered %d times", done, sent[0],
                 set_index, len(entries))
    if not quiet_written:
        raise TestbenchError(f"clean of all under a hot writer: line {quiet:#x} not in memory at done")
    if len(entries) > build.ways:
        raise TestbenchError(f"set {set_index} entered {len(entries)} times, more than its {build.ways} ways")
    await env.drain()
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def clean_of_all_beside_a_stream_of_misses(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    build = env.build
    set_index = 7 % build.sets
    latency = 300
    for mem in env.mems:
        mem.read_latency = latency
    dirty = env.addr_for(0, set_index, 0x71) // LINE_BYTES
    env.send(0, stim.full_line_write(dirty, ident=1))
    await env.drain()

    # Keep ways of the set pending with reads of new lines, about one new miss per way and round trip
    running = [True]
    sent = [0]

    async def stream():
        tag = 0x400
        while running[0]:
            line = env.addr_for(0, set_index, tag) // LINE_BYTES
            env.send(2 + tag % 2, stim.full_line_read(line, ident=tag % 8))
            tag += 1
            sent[0] += 1
            await env.cycles(max(4, latency // build.ways))

    task = cocotb.start_soon(stream())
    await env.cycles(latency)
    mark = len(maint.records)
    await maint.start(CLEAN, ALL)

    # Allow the walk, its wait for the misses it fenced out, and the write-back
    limit = maint.walk_limit() + 4 * latency
    try:
        done = await maint.wait_done(limit)
        dirty_written = memory_bytes(env, dirty) == shadow_bytes(env, dirty)
    finally:
        running[0] = False
        await task
    replays = [record for record in maint.records[mark:] if record["outcome_name"] == "replay"
               and record["src"] == 1 and record["line"] & (build.sets - 1) == set_index]
    env.log.info("done in cycle %d, %d misses sent, set op of set %d replayed %d times", done, sent[0], set_index,
                 len(replays))
    if not dirty_written:
        raise TestbenchError(f"clean of all beside a miss stream: line {dirty:#x} not in memory at done")
    if not replays:
        raise TestbenchError(f"the set op of set {set_index} never met a pending way, the case was not reached")
    await env.drain()
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def start_uses_the_bounds_it_checked(dut):
    env, maint, stim = await setup(dut)
    base = 0x150000
    lines = list(range(base, base + 24))
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()

    # List old bounds, new start line, PSLVERR and the lines the clean must reach
    cases = [
        ((base, base + 7), base + 4, False, range(base + 4, base + 8)),
        ((base + 8, base + 11), base + 12, True, range(0)),
        ((base + 20, base + 18), base + 16, False, range(base + 16, base + 19)),
    ]
    for (first, last), new_first, refused, cleaned in cases:
        await maint.bounds(first, last)
        setting = maint.access(True, REGS["maint_addr_lo"], new_first * LINE_BYTES)
        start = maint.access(True, REGS["maint_cmd"], command(CLEAN, RANGE))
        await env._apb_wait(start)
        env.log.info("bounds %#x..%#x, start line %#x written in cycle %d, start in cycle %d with PSLVERR %d",
                     first, last, new_first, setting["cycle"], start["cycle"], start["pslverr"])
        if start["cycle"] != setting["cycle"] + 2:
            raise TestbenchError(f"MAINT_CMD write in cycle {start['cycle']} did not follow the MAINT_ADDR_LO write "
                                 f"of cycle {setting['cycle']} back to back")
        if bool(start["pslverr"]) != refused:
            raise TestbenchError(f"start after MAINT_ADDR_LO = line {new_first:#x} with end line {last:#x}: "
                                 f"PSLVERR {start['pslverr']}, expected {int(refused)}")
        if refused:
            continue
        await maint.wait_done(maint.walk_limit())
        await env.drain_memory()

        # Check that exactly the lines the checks covered reach memory
        for line in range(first if first <= last else new_first, max(first, last) + 1):
            written = memory_bytes(env, line) == shadow_bytes(env, line)
            if written != (line in cleaned):
                raise TestbenchError(f"clean of lines {new_first:#x}..{last:#x}: line {line:#x} "
                                     f"{'written' if written else 'not written'} to memory")
    check_model_memory(env)
    await env.end()


async def two_transfers(env, maint, first, second, wait):
    """Two APB writes, back to back when wait is 0 and otherwise with the second sent later."""
    if wait == 0:
        return maint.access(True, *first), maint.access(True, *second)
    leading = maint.access(True, *first)
    await env._apb_wait(leading)
    await env.cycles(wait - 1)
    return leading, maint.access(True, *second)


@cocotb.test()
async def bounds_written_around_the_start(dut):
    env, maint, stim = await setup(dut)
    base = 0x158000
    lines = list(range(base, base + 60))
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()

    # Move the start line just before or just after the start, at several distances
    cleaned = set()
    distances = set()
    first = base
    for wait in range(4):
        for kind in ("valid made empty", "empty made valid", "moved after the start"):
            last = first + 3
            if kind == "empty made valid":
                await maint.bounds(last + 1, last)
            else:
                await maint.bounds(first, last)
            moved = first if kind == "empty made valid" else last + 1
            setting = (REGS["maint_addr_lo"], moved * LINE_BYTES)
            start = (REGS["maint_cmd"], command(CLEAN, RANGE))
            if kind == "moved after the start":
                command_write, bound_write = await two_transfers(env, maint, start, setting, wait)
            else:
                bound_write, command_write = await two_transfers(env, maint, setting, start, wait)
            await env._apb_wait(command_write)
            await env._apb_wait(bound_write)
            distance = command_write["cycle"] - bound_write["cycle"]
            distances.add(distance)
            refused = bool(command_write["pslverr"])
            env.log.info("%s, start line %#x written %d cycles from the start: PSLVERR %d", kind, moved, distance,
                         refused)
            if refused != (kind == "valid made empty"):
                raise TestbenchError(f"{kind}, start line written {distance} cycles from the start: PSLVERR "
                                     f"{int(refused)}")
            if not refused:
                await maint.wait_done(maint.walk_limit())
                cleaned.update(range(first, last + 1))
            await env.drain_memory()

            # Check that exactly the lines of accepted ranges reached memory
            for line in lines:
                written = memory_bytes(env, line) == shadow_bytes(env, line)
                if written != (line in cleaned):
                    raise TestbenchError(f"{kind}, start line written {distance} cycles from the start: line "
                                         f"{line:#x} {'written' if written else 'not written'} to memory")
            first += 5
    env.log.info("start lines written at distances %s from the start, %d lines cleaned", sorted(distances),
                 len(cleaned))
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def done_after_a_failed_write_back(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    line = env.lines_in_slice(0, 1, start=0x5500000)[0]
    env.send(0, stim.full_line_write(line, ident=1))
    await env.drain()

    # Answer SLVERR to the write-back of the clean
    env.mems[0].write_error_lines.add(line)
    mark = len(env.events)
    await maint.start(CLEAN, RANGE, lines=(line, line))
    done = await maint.wait_done(maint.walk_limit())
    env.mems[0].write_error_lines.discard(line)
    b_cycles = [event[1] for event in env.events[mark:] if event[0] == "mem_b" and event[2] == 0]
    status = await maint.read(REGS["err_status"])
    address = await maint.read(REGS["wb_err_addr_lo"]) | (await maint.read(REGS["wb_err_addr_hi"]) & 0xFFFF) << 32
    irq_status = await maint.read(REGS["irq_status"])
    env.log.info("done in cycle %d, B in cycles %s, ERR_STATUS %#x, address %#x, IRQ_STATUS %#x", done, b_cycles,
                 status, address, irq_status)
    if not b_cycles or done <= max(b_cycles):
        raise TestbenchError(f"done in cycle {done} before the failed B (B cycles {b_cycles})")
    if status & (WB_VALID | WB_RESP_ERR) != WB_VALID | WB_RESP_ERR or address != line * LINE_BYTES:
        raise TestbenchError(f"write-back error log after a failed maintenance write-back of line {line:#x}: "
                             f"ERR_STATUS {status:#x}, address {address:#x}")
    if not irq_status & IRQ_WRITE_BACK:
        raise TestbenchError(f"IRQ_STATUS {irq_status:#x} lacks the write-back error bit")

    # Enable the bit with the done watch off, since the pin now rises for the error
    env.cycle_hooks.remove(maint._watch)
    assert not await maint.write(REGS["irq_enable"], IRQ_MAINT | IRQ_WRITE_BACK)
    await env.cycles(2)
    if not int(dut.irq.value):
        raise TestbenchError("irq low with the write-back error bit set and enabled")
    assert not await maint.write(REGS["irq_status"], IRQ_WRITE_BACK)
    assert not await maint.write(REGS["err_status"], WB_VALID | WB_RESP_ERR)
    await env.cycles(4)
    if int(dut.irq.value):
        raise TestbenchError("irq still high after the write-back error was cleared")
    maint.irq_level = 0
    env.cycle_hooks.append(maint._watch)
    await env.drain_memory()
    check_model_memory(env)
    await env.end()


def bound_writes(first_line, last_line, names=("maint_end_lo", "maint_addr_lo", "maint_end_hi", "maint_addr_hi")):
    """APB writes that set the named bound registers to a range, in the order given."""
    first = first_line * LINE_BYTES
    last = last_line * LINE_BYTES
    values = {"maint_addr_lo": first & 0xFFFFFFFF, "maint_addr_hi": first >> 32,
              "maint_end_lo": last & 0xFFFFFFFF, "maint_end_hi": last >> 32}
    return [(REGS[name], values[name]) for name in names]


async def bounds_case(env, maint, stim, rng, old, checked, before, after, lines):
    """Dirty lines, write the old bounds, then the writes before, the start and the writes after, back to back.

    The clean must write back exactly the dirty lines of the checked range. The lines are dropped afterwards
    so that no fill of the next case evicts a dirty line.
    """
    first, last = checked
    for index, line in enumerate(lines):
        env.send(index % 4, stim.full_line_write(line, ident=index % 8))
    await env.drain()
    await env.drain_memory()
    await maint.bounds(*old)

    # Queue every transfer at once, so that they follow each other without a gap
    leading = [maint.access(True, *write) for write in before]
    start = maint.access(True, REGS["maint_cmd"], command(CLEAN, RANGE))
    trailing = [maint.access(True, *write) for write in after]
    for request in leading + [start] + trailing:
        await env._apb_wait(request)
    if start["pslverr"] or any(request["pslverr"] for request in leading + trailing):
        raise TestbenchError(f"clean of lines {first:#x}..{last:#x}: start or bound write refused")
    env.log.info("clean of lines %#x..%#x started in cycle %d, bound writes in cycles %s and %s", first, last,
                 start["cycle"], [request["cycle"] for request in leading], [request["cycle"] for request in trailing])
    await maint.wait_done(maint.walk_limit())
    await env.drain_memory()

    # Check that the dirty lines of the checked range reached memory and no others
    for line in lines:
        written = memory_bytes(env, line) == shadow_bytes(env, line)
        if written != (first <= line <= last):
            raise TestbenchError(f"clean of lines {first:#x}..{last:#x}, bounds written around the start "
                                 f"(old {old[0]:#x}..{old[1]:#x}): line {line:#x} "
                                 f"{'written' if written else 'not written'} to memory")

    await empty_lines(env, maint, lines)


async def empty_lines(env, maint, lines, gap=64):
    """Clean-invalidate the lines, one short range per cluster, which costs far less than a set walk."""
    clusters = []
    for line in sorted(lines):
        if clusters and line - clusters[-1][1] <= gap:
            clusters[-1][1] = line
        else:
            clusters.append([line, line])
    for first, last in clusters:
        await maint.start(CLEAN_INVALIDATE, RANGE, lines=(first, last))
        await maint.wait_done(maint.walk_limit())
    await env.drain_memory()


@cocotb.test()
async def bounds_written_while_busy(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    rng = random.Random(env.seed + 977)
    walk_lines = env.build.sets * env.build.ways
    base = 0x1A0000

    # Narrow and move the range in the four transfers after the start, for a line walk and a set walk
    for large in (False, True):
        length = walk_lines + 16 if large else 16
        for how in ("narrowed", "moved up"):
            first, last = base, base + length - 1
            new = (first + 4, first + 6) if how == "narrowed" else (first + length // 2, last + 24)
            lines = pick_lines(rng, 10, first, last) + [first - 1, first - 2] + [last + offset
                                                                                for offset in (1, 2, 9, 17, 24)]
            env.log.info("%s walk, bounds %s after the start", "set" if large else "line", how)
            await bounds_case(env, maint, stim, rng, (first, last), (first, last), [], bound_writes(*new), lines)
            base += length + 64
    check_model_memory(env)
    await env.end()


@cocotb.test()
async def bounds_written_just_before_the_start(dut):
    env, maint, stim = await setup(dut, watchdog=8000)
    rng = random.Random(env.seed + 983)
    base = 0x1C0000
    high = 1 << 26

    # Each bound register alone, written in the transfer just before the start
    cases = [
        ("end line lowered", (base, base + 15), (base, base + 3), ("maint_end_lo",)),
        ("end line raised", (base, base + 15), (base, base + 23), ("maint_end_lo",)),
        ("start line raised", (base, base + 15), (base + 8, base + 15), ("maint_addr_lo",)),
        ("start line lowered", (base + 8, base + 15), (base, base + 15), ("maint_addr_lo",)),
        ("end line moved to the next 4 GiB", (base, base + 15), (base, base + 15 + high), ("maint_end_hi",)),
        ("start line moved to the next 4 GiB", (base, base + 15 + high), (base + high, base + 15 + high),
         ("maint_addr_hi",)),
    ]
    for how, old, checked, names in cases:
        first, last = checked
        ends = sorted({old[0], old[1], first, last})
        lines = {line + offset for line in ends for offset in (-2, -1, 0, 1, 2)}
        lines |= set(pick_lines(rng, 6, old[0], min(old[1], old[0] + 64)))
        env.log.info("%s: lines %#x..%#x, then %#x..%#x", how, old[0], old[1], first, last)
        await bounds_case(env, maint, stim, rng, old, checked, bound_writes(first, last, names), [], sorted(lines))
        base += 0x100
    check_model_memory(env)
    await env.end()
