"""Way power controller against the cycle rules of way power-down."""

import cocotb

from power_env import WAKE_RESET, WAY_DRAINING, WAY_OFF, WAY_ON, WAY_WAKING, PowerEnv


def bits(mask):
    return [w for w in range(mask.bit_length()) if mask >> w & 1]


def pick(env, count, among):
    ways = bits(among)
    return sum(1 << w for w in env.rng.sample(ways, min(count, len(ways))))


def power_good_cycle(env, way, after, high):
    """First cycle at or after the given one whose synchronized power-good of the way is high (or low)."""
    n = after
    while (env.model.power_good(n) >> way & 1) != high:
        n += 1
        assert n - 2 <= env.cycle, f"way {way}: power-good not {'high' if high else 'low'} by cycle {n}"
    return n


async def wait_power_good(env, way, after):
    """Wait for the first cycle at or after the given one with the way's power-good high, and return it."""
    n = after
    while True:
        while n - 2 > env.cycle:
            await env.next_cycle()
        if env.model.power_good(n) >> way & 1:
            return n
        n += 1


def check_leaving(env, t, ways, drain_done):
    """Leaving ways: eligibility, lookup, shutdown, request and off by the cycle of the drain's done."""
    x = drain_done
    last_off = t + 1
    for w in bits(ways):
        row = env.history[t + 1]
        assert env.way_state(t + 1, w) == WAY_DRAINING, f"way {w} not draining in cycle t + 1"
        assert not row["eligible"] >> w & 1, f"way {w} still eligible in cycle t + 1"
        assert env.history[t]["eligible"] >> w & 1, f"way {w} not eligible in cycle t"
        assert env.first("lookup", t, lambda v, w=w: not v >> w & 1) == x + 1, f"way {w}: lookup not dropped at X + 1"
        assert env.first("shutdown", t, lambda v, w=w: v >> w & 1) == x + 1, f"way {w}: shutdown not raised at X + 1"
        assert env.first("pins", t, lambda v, w=w: not v >> w & 1) == x + 2, f"way {w}: request not dropped at X + 2"
        c = power_good_cycle(env, w, x + 1, 0)
        off = env.first("state", t, lambda v, w=w: (v >> (2 * w) & 3) == WAY_OFF)
        assert off == c + 1, f"way {w}: off in cycle {off}, power-good low first in {c} at or after X + 1"
        last_off = max(last_off, off)
    assert env.history[t + 1]["drain_start"] and not env.history[t + 2]["drain_start"], "drain start is not one pulse"
    assert env.history[t + 1]["drain_ways"] == ways, "drain ways differ from the leaving ways"
    env.log.info("leaving ways %s: draining from %d, drain done %d, off by %d", bits(ways), t + 1, x, last_off)
    return last_off


def check_joining(env, t, ways, wakes):
    """Joining ways: request, shutdown and on by the cycle of power-good and the settle time."""
    last_on = t + 1
    for w in bits(ways):
        assert env.way_state(t + 1, w) == WAY_WAKING, f"way {w} not waking in cycle t + 1"
        assert not env.history[t + 1]["pins"] >> w & 1, f"way {w}: request high in cycle t + 1"
        assert env.history[t + 2]["pins"] >> w & 1, f"way {w}: request low in cycle t + 2"
        p = power_good_cycle(env, w, t + 1, 1)
        wake = wakes(p)
        assert env.first("shutdown", t, lambda v, w=w: not v >> w & 1) == p + 1, f"way {w}: shutdown not dropped at P + 1"
        on = env.first("state", t, lambda v, w=w: (v >> (2 * w) & 3) == WAY_ON)
        assert on == p + 1 + wake, f"way {w}: on in cycle {on}, P {p} and WAKE {wake}"
        assert env.first("eligible", t, lambda v, w=w: v >> w & 1) == on, f"way {w}: eligible apart from on"
        assert env.first("lookup", t, lambda v, w=w: v >> w & 1) == on, f"way {w}: looked up apart from on"
        last_on = max(last_on, on)
    env.log.info("joining ways %s: waking from %d, all on by %d", bits(ways), t + 1, last_on)
    return last_on


def check_done(env, t, q):
    """Done in cycle Q only, between the write and the next one."""
    later = [n for n in env.write_cycles if n > t]
    end = min(later) if later else env.cycle
    pulses = [n for n in range(t + 1, end + 1) if n in env.history and env.history[n]["done"]]
    assert pulses == [q], f"write in cycle {t}: done in cycles {pulses}, expected only {q}"


async def drain_and_check(env, leave):
    t = await env.write(env.on_ways() & ~leave)
    q = await env.wait_done(t)
    x = env.drain_cycles[-1]
    assert x > t + 1, "drain done before the drain started"
    off = check_leaving(env, t, leave, x)
    assert q == off, f"Q {q}, last leaving way off in {off}"
    check_done(env, t, q)
    return t, q


async def join_and_check(env, join, wakes=None):
    t = await env.write(env.on_ways() | join)
    q = await env.wait_done(t)
    on = check_joining(env, t, join, wakes or (lambda p: WAKE_RESET))
    assert q == on, f"Q {q}, last joining way on in {on}"
    check_done(env, t, q)
    return t, q


@cocotb.test()
async def reset_wake_with_power_good_high(dut):
    env = PowerEnv(dut, seed=1)
    await env.start()
    release = env.model.release

    # Every way wakes with P in the first cycle and the reset value of WAKE
    w_cycle = await env.wait_ready()
    assert w_cycle == release + 1 + WAKE_RESET, f"W is {w_cycle}, cycle 1 is {release}"
    assert env.history[release]["pins"] == env.built, "requests low after reset"
    assert env.first("shutdown", release - 1, lambda v: v == 0) == release + 1, "RAMs left shutdown late"
    assert env.first("ready", release - 1, lambda v: v) == w_cycle, "ready apart from W"
    assert not any(env.history[n]["done"] for n in env.history if n >= release), "done for the reset wake"
    await env.cycles(5)
    env.check()
    env.log.info("W is cycle %d with cycle 1 at %d", w_cycle, release)


@cocotb.test()
async def reset_wake_with_late_power_good(dut):
    env = PowerEnv(dut, seed=2)
    env.supply.hold = env.built
    env.supply.ack = 0
    await env.start()
    release = env.model.release

    # Raise power-good way by way and change WAKE while some ways count
    order = env.rng.sample(range(env.ways), env.ways)
    raised = {}
    for index, w in enumerate(order):
        await env.cycles(env.rng.randrange(1, 9))
        if index == env.ways // 2:
            env.wake = 5
        env.supply.set(w, 1)
        raised[w] = env.cycle + 1
    w_cycle = await env.wait_ready()
    expected = 0
    for w in range(env.ways):
        p = max(release, raised[w] + 2)
        assert power_good_cycle(env, w, release, 1) == p
        wake = 5 if p >= raised[order[env.ways // 2]] else WAKE_RESET
        on = env.first("state", release, lambda v, w=w: (v >> (2 * w) & 3) == WAY_ON)
        assert on == p + 1 + wake, f"way {w}: on in {on}, P {p}, WAKE {wake}"
        expected = max(expected, on)
    assert w_cycle == expected, f"W is {w_cycle}, last way on in {expected}"
    env.check()
    env.log.info("late power-good after reset: W %d with cycle 1 at %d", w_cycle, release)


@cocotb.test()
async def leaving_ways(dut):
    env = PowerEnv(dut, seed=3)
    await env.start()
    await env.wait_ready()

    # Shrink three times, then one way at a time down to a single way
    for count in (1, 2, env.ways // 3):
        leave = pick(env, count, env.on_ways())
        await drain_and_check(env, leave)
        await env.cycles(env.rng.randrange(1, 6))
        await join_and_check(env, leave)
    while bin(env.on_ways()).count("1") > 1:
        await drain_and_check(env, pick(env, 1, env.on_ways()))
    env.check()
    env.log.info("down to way %s", bits(env.on_ways()))


@cocotb.test()
async def joining_ways(dut):
    env = PowerEnv(dut, seed=4, rise=(0, 30))
    await env.start()
    await env.wait_ready()

    # Drop to one way and bring the rest back in two writes
    keep = pick(env, 1, env.built)
    await drain_and_check(env, env.built & ~keep)
    half = pick(env, env.ways // 2, env.built & ~keep)
    await join_and_check(env, half)
    await join_and_check(env, env.built & ~env.on_ways())
    assert env.on_ways() == env.built
    env.check()


@cocotb.test()
async def set_and_clear_at_once(dut):
    env = PowerEnv(dut, seed=5)
    await env.start()
    await env.wait_ready()

    for _ in range(4):
        # Swap some ways that are on for some that are off
        off = pick(env, max(1, env.ways // 4), env.on_ways())
        await drain_and_check(env, off)
        leave = pick(env, max(1, env.ways // 4), env.on_ways())
        t = await env.write(env.on_ways() & ~leave | off)
        q = await env.wait_done(t)
        last_off = check_leaving(env, t, leave, env.drain_cycles[-1])
        last_on = check_joining(env, t, off, lambda p: WAKE_RESET)
        assert q == max(last_off, last_on), f"Q {q}, halves ended in {last_off} and {last_on}"
        check_done(env, t, q)
        await join_and_check(env, leave)
    env.check()


@cocotb.test()
async def wake_of_zero_and_reset_value(dut):
    env = PowerEnv(dut, seed=6)
    await env.start()
    await env.wait_ready()

    # Wake one way with each settle time, and change WAKE while a way counts
    way = pick(env, 1, env.built)
    for wake in (0, WAKE_RESET, 1, 2, 0, 300):
        await drain_and_check(env, way)
        env.wake = wake
        t = await env.write(env.on_ways() | way)
        p = await wait_power_good(env, bits(way)[0], t + 1)
        while env.cycle < p + 1:
            await env.next_cycle()
        env.wake = 7 if wake != 7 else 9
        q = await env.wait_done(t)
        on = check_joining(env, t, way, lambda p, wake=wake: wake)
        assert q == on
        if wake == 0:
            shutdown_low = env.first("shutdown", t, lambda v: not v >> bits(way)[0] & 1)
            assert shutdown_low == on, "with WAKE 0 the way is not on as its RAMs leave shutdown"
        check_done(env, t, q)
        env.log.info("WAKE %d: P %d, on %d", wake, p, on)
    env.check()


@cocotb.test()
async def late_power_good(dut):
    env = PowerEnv(dut, seed=7, late=1.0, late_range=(70, 140))
    await env.start()
    await env.wait_ready()

    # Each joining way waits more than 64 cycles for its power-good
    for _ in range(3):
        join = pick(env, 2, env.on_ways())
        await drain_and_check(env, join)
        t, q = await join_and_check(env, join)
        for w in bits(join):
            p = power_good_cycle(env, w, t + 1, 1)
            assert p - (t + 1) > 64, f"way {w} saw power-good after {p - t - 1} cycles"
            for n in range(t + 1, p + 1):
                assert env.way_state(n, w) == WAY_WAKING and env.history[n]["shutdown"] >> w & 1
        env.log.info("late power-good: write %d, done %d", t, q)
    env.check()


@cocotb.test()
async def reset_in_mid_transition(dut):
    env = PowerEnv(dut, seed=8)
    await env.start()
    await env.wait_ready()
    expected_reset = {"lookup": 0, "eligible": 0, "shutdown": env.built, "pins": env.built, "ready": 0,
                      "done": 0, "drain_start": 0, "drain_ways": 0}

    async def reset_and_check(cycles, label):
        first_low = env.cycle + 1
        release = await env.reset(cycles)
        for n in range(first_low + 1, release + 1):
            row = env.history[n] if n in env.history else None
            if row is None:
                await env.next_cycle()
                row = env.history[n]
            for key, value in expected_reset.items():
                assert row[key] == value, f"{label}: {key} is {row[key]:#x} in cycle {n} after a reset edge"
            for w in range(env.ways):
                assert env.way_state(n, w) == WAY_WAKING, f"{label}: way {w} not waking in cycle {n}"
        w_cycle = await env.wait_ready()
        env.log.info("%s: reset edges end cycles %d to %d, W %d", label, first_low, release - 1, w_cycle)
        return release

    # Reset while leaving ways drain, before the engine's done
    env.engine_hold = True
    leave = pick(env, 2, env.on_ways())
    t = await env.write(env.on_ways() & ~leave)
    await env.cycles(10)
    await reset_and_check(3, "while draining")
    env.engine_hold = False
    assert not any(env.history[n]["done"] for n in range(t + 1, env.cycle + 1)), "abandoned write completed"

    # Reset with ways off and their supply down, so each waits for power-good again
    leave = pick(env, 3, env.on_ways())
    await drain_and_check(env, leave)
    release = await reset_and_check(1, "with ways off")
    for w in bits(leave):
        p = power_good_cycle(env, w, release, 1)
        assert p > release, f"way {w}: power-good seen at once after reset"
        assert env.first("shutdown", release - 1, lambda v, w=w: not v >> w & 1) == p + 1

    # Reset while joining ways count their settle time
    leave = pick(env, 2, env.on_ways())
    await drain_and_check(env, leave)
    t = await env.write(env.on_ways() | leave)
    p = 0
    for w in bits(leave):
        p = max(p, await wait_power_good(env, w, t + 1))
    while env.cycle < p + 10:
        await env.next_cycle()
    await reset_and_check(2, "while counting")

    # Reset right after the write
    leave = pick(env, 1, env.on_ways())
    t = await env.write(env.on_ways() & ~leave)
    await reset_and_check(1, "in the cycle after the write")
    env.check()


@cocotb.test()
async def done_timing(dut):
    env = PowerEnv(dut, seed=9)
    await env.start()
    await env.wait_ready()

    # A write that neither sets nor clears a way completes in t + 1, with no drain
    t = await env.write(env.on_ways())
    q = await env.wait_done(t)
    assert q == t + 1, f"Q {q} for an empty transition written in {t}"
    assert not env.history[t + 1]["drain_start"], "drain started without leaving ways"
    check_done(env, t, q)

    # High bits above the build change nothing
    if env.ways < 16:
        t = await env.write(0xFFFF)
        q = await env.wait_done(t)
        assert q == t + 1 and env.history[q]["state"] >> (2 * env.ways) == 0
        check_done(env, t, q)

    # Power-good already low at the drain's done: off from X + 2
    way = pick(env, 1, env.on_ways())
    w = bits(way)[0]
    env.engine_hold = True
    t = await env.write(env.on_ways() & ~way)
    await env.cycles(3)
    env.supply.hold |= way
    env.supply.set(w, 0)
    await env.cycles(6)
    env.drain_at = env.cycle + 1
    env.engine_hold = False
    q = await env.wait_done(t)
    x = env.drain_cycles[-1]
    assert q == x + 2, f"Q {q} with the drain done in {x} and power-good already low"
    assert env.way_state(x + 1, w) == WAY_DRAINING, "way off before the RAMs were shut down"
    check_done(env, t, q)
    env.supply.hold &= ~way
    await join_and_check(env, way)

    # Power-good still high at the join: P is t + 1
    way = pick(env, 1, env.on_ways())
    w = bits(way)[0]
    await drain_and_check(env, way)
    env.supply.hold |= way
    env.supply.set(w, 1)
    await env.cycles(3)
    t, q = await join_and_check(env, way)
    assert power_good_cycle(env, w, t + 1, 1) == t + 1
    assert q == t + 2 + WAKE_RESET, f"Q {q} with P at t + 1 = {t + 1}"
    env.supply.hold &= ~way
    env.check()


@cocotb.test()
async def random_transitions(dut):
    env = PowerEnv(dut, seed=10, rise=(0, 20), fall=(0, 20), late=0.05)
    await env.start()
    await env.wait_ready()
    completed = abandoned = 0

    # Random writes, settle times, supply delays, drain lengths and resets
    for index in range(40):
        env.drain_delay = env.rng.choice([(1, 3), (1, 40), (30, 90)])
        env.wake = env.rng.choice([0, 1, 2, 5, 17, WAKE_RESET])
        enable = env.rng.randrange(1, 1 << 16)
        if not enable & env.built:
            enable |= 1
        t = await env.write(enable)
        if env.rng.random() < 0.1:
            await env.cycles(env.rng.randrange(1, 60))
            await env.reset(env.rng.randrange(1, 4))
            await env.wait_ready()
            abandoned += 1
            continue
        if env.rng.random() < 0.3:
            await env.cycles(env.rng.randrange(1, 20))
            env.wake = env.rng.choice([0, 3, WAKE_RESET])
        q = await env.wait_done(t, limit=4000)
        check_done(env, t, q)
        completed += 1
        await env.cycles(env.rng.randrange(1, 4))
    env.check()
    env.log.info("%d transitions completed and %d abandoned by a reset, %d cycles", completed, abandoned, env.cycle)


async def until(env, cycle):
    while env.cycle < cycle:
        await env.next_cycle()


async def edge(env, way, c, high):
    """Make the synchronized power-good of the way rise (or fall) exactly in cycle c."""
    await until(env, c - 3)
    assert env.cycle == c - 3, f"way {way}: too late for an edge in cycle {c}"
    env.supply.hold |= 1 << way
    env.supply.set(way, int(high))
    await env.next_cycle()
    assert env.model.power_good(c) >> way & 1 == int(high) and env.model.power_good(c - 1) >> way & 1 != int(high), \
        f"way {way}: power-good already {'high' if high else 'low'} before cycle {c}"


def pulses(env, way, first, last):
    return [n for n in range(first, last + 1) if env.history[n]["fault"] >> way & 1]


def release(env, way, high):
    """Hand the way back to the supply stand-in with its pin at the given level."""
    env.supply.hold &= ~(1 << way)
    env.supply.pending.pop(way, None)
    env.supply.set(way, int(high))


async def fault_check(env, way, first, expected, label):
    """The way's fault pulses from cycle first to the last expected one and ten cycles on."""
    last = max(expected + [first]) + 10
    await until(env, last)
    seen = pulses(env, way, first, last)
    assert seen == expected, f"{label}: fault pulses of way {way} in cycles {seen}, expected {expected}"
    env.log.info("%s: way %d, fault pulses %s", label, way, seen)


async def leave_with_drain_at(env, way, delay):
    """Write the way out with the engine held, and return t and the cycle X set for its drain's done."""
    env.engine_hold = True
    t = await env.write(env.on_ways() & ~(1 << way))
    x = t + delay
    env.drain_at = x
    return t, x


@cocotb.test()
async def fault_fall_while_on(dut):
    env = PowerEnv(dut, seed=11)
    await env.start()
    await env.wait_ready()

    # Fall of one way, then two ways in one cycle, each flagged at c + 1
    first, second, third = env.rng.sample(range(env.ways), 3)
    c = env.cycle + 6
    await edge(env, first, c, 0)
    await fault_check(env, first, c - 2, [c + 1], "fall while on")
    for n in range(c, c + 10):
        assert env.way_state(n, first) == WAY_ON and env.history[n]["lookup"] >> first & 1, \
            f"way {first} left on or lookup after its fault, cycle {n}"
    c = env.cycle + 5
    await until(env, c - 3)
    env.supply.hold |= 1 << second | 1 << third
    env.supply.set(second, 0)
    env.supply.set(third, 0)
    await fault_check(env, second, c - 2, [c + 1], "fall of two ways")
    await fault_check(env, third, c - 2, [c + 1], "fall of two ways")

    # A rise while on is not a fault
    c = env.cycle + 4
    await edge(env, first, c, 1)
    await fault_check(env, first, c - 2, [], "rise while on")
    for way in (first, second, third):
        release(env, way, 1)
    await env.cycles(5)
    env.check()


@cocotb.test()
async def fault_fall_while_draining(dut):
    env = PowerEnv(dut, seed=12)
    await env.start()
    await env.wait_ready()
    way = env.rng.randrange(env.ways)

    # A fall while the RAMs still run, early in the drain and at X itself
    for offset in (-12, 0):
        t, x = await leave_with_drain_at(env, way, 20)
        c = x + offset
        await edge(env, way, c, 0)
        q = await env.wait_done(t)
        await fault_check(env, way, t, [c + 1], f"fall at X {offset:+d}")
        assert env.way_state(x + 1, way) == WAY_DRAINING and q == x + 2, f"Q {q} with X {x}"
        assert env.drain_cycles[-1] == x
        release(env, way, 0)
        env.engine_hold = False
        await join_and_check(env, 1 << way)

    # The expected fall at X + 1 is not a fault
    t, x = await leave_with_drain_at(env, way, 15)
    await edge(env, way, x + 1, 0)
    q = await env.wait_done(t)
    await fault_check(env, way, t, [], "fall at X + 1")
    assert q == x + 2, f"Q {q} with X {x}"
    release(env, way, 0)
    env.engine_hold = False
    await join_and_check(env, 1 << way)
    env.check()


@cocotb.test()
async def fault_fall_while_waking(dut):
    env = PowerEnv(dut, seed=13)
    await env.start()
    await env.wait_ready()
    way = env.rng.randrange(env.ways)
    env.wake = 10

    # A fall at P + 1, the first cycle with the RAMs out of shutdown, and one while the way settles
    for offset in (1, 6):
        await drain_and_check(env, 1 << way)
        env.supply.hold |= 1 << way
        t = await env.write(env.on_ways() | 1 << way)
        p = t + 6
        await edge(env, way, p, 1)
        await edge(env, way, p + offset, 0)
        q = await env.wait_done(t)
        await fault_check(env, way, t, [p + offset + 1], f"fall at P + {offset}")
        assert env.first("shutdown", t, lambda v: not v >> way & 1) == p + 1
        assert q == p + 1 + env.wake, f"Q {q} with P {p}: the fault moved the wake"

        # The rise that follows, with the way on, is not a fault
        c = env.cycle + 4
        await edge(env, way, c, 1)
        await fault_check(env, way, c - 2, [], "rise while on after a fault")
        release(env, way, 1)

    # The expected rise at P is not a fault, nor a fall before the RAMs leave shutdown
    await drain_and_check(env, 1 << way)
    env.supply.hold |= 1 << way
    c = env.cycle + 4
    await edge(env, way, c, 1)
    await fault_check(env, way, c - 2, [c + 1], "rise while off")
    fall = env.cycle + 3
    env.supply.set(way, 0)
    await env.next_cycle()
    t = await env.write(env.on_ways() | 1 << way)
    assert fall == t + 1, f"fall in {fall}, write in {t}"
    p = t + 8
    await edge(env, way, p, 1)
    q = await env.wait_done(t)
    await fault_check(env, way, t, [], "fall at t + 1 and rise at P")
    assert q == p + 1 + env.wake, f"Q {q} with P {p}"
    release(env, way, 1)
    env.check()


@cocotb.test()
async def fault_rise_while_off(dut):
    env = PowerEnv(dut, seed=14)
    await env.start()
    await env.wait_ready()
    way = env.rng.randrange(env.ways)

    # A rise while off is a fault, the way stays off, and a later join finds P at t + 1
    await drain_and_check(env, 1 << way)
    env.supply.hold |= 1 << way
    c = env.cycle + 5
    await edge(env, way, c, 1)
    await fault_check(env, way, c - 2, [c + 1], "rise while off")
    assert all(env.way_state(n, way) == WAY_OFF for n in range(c, env.cycle + 1)), "way left off after a rise"
    release(env, way, 1)
    t, q = await join_and_check(env, 1 << way)
    assert power_good_cycle(env, way, t + 1, 1) == t + 1

    # A rise in the first cycle the way is off is a fault
    t, x = await leave_with_drain_at(env, way, 10)
    await edge(env, way, x + 1, 0)
    await edge(env, way, x + 2, 1)
    q = await env.wait_done(t)
    assert q == x + 2 and env.way_state(x + 2, way) == WAY_OFF, f"Q {q} with X {x}"
    await fault_check(env, way, t, [x + 3], "rise as the way turns off")
    release(env, way, 1)
    env.engine_hold = False
    await join_and_check(env, 1 << way)

    # A rise while draining with the RAMs shut down is not a fault, after a fall at X that is
    t, x = await leave_with_drain_at(env, way, 10)
    await edge(env, way, x, 0)
    await edge(env, way, x + 1, 1)
    await edge(env, way, x + 3, 0)
    q = await env.wait_done(t)
    assert q == x + 4, f"Q {q} with X {x} and power-good low again in X + 3"
    await fault_check(env, way, t, [x + 1], "fall at X, rise at X + 1, fall at X + 3")
    release(env, way, 0)
    env.engine_hold = False
    await join_and_check(env, 1 << way)
    env.check()


@cocotb.test()
async def fault_reset(dut):
    env = PowerEnv(dut, seed=15)
    await env.start()
    await env.wait_ready()

    # Faults on every way, a reset while they are flagged, and a late power-good after it
    env.supply.hold = env.built
    env.supply.ack = 0
    c = env.cycle + 3
    await until(env, c)
    assert env.history[c]["fault"] == 0
    await env.cycles(1)
    assert env.history[c + 1]["fault"] == env.built, "falls while on not flagged for every way"
    release_cycle = await env.reset(3)
    order = env.rng.sample(range(env.ways), env.ways)
    for w in order:
        await env.cycles(env.rng.randrange(1, 6))
        env.supply.set(w, 1)
    await env.wait_ready()
    seen = [n for n in range(c + 2, env.cycle + 1) if env.history[n]["fault"]]
    assert seen == [], f"fault pulses in cycles {seen} around a reset at {release_cycle} and its wake"

    # A fall during the reset wake after the RAMs leave shutdown is a fault like any other
    env.supply.ack = 0
    await env.reset(2)
    way = env.rng.randrange(env.ways)
    env.wake = 20
    p = env.cycle + 5
    await edge(env, way, p, 1)
    await edge(env, way, p + 2, 0)
    await fault_check(env, way, p - 4, [p + 3], "fall in the reset wake")
    env.supply.hold = 0
    env.supply.ack = env.built
    await env.wait_ready()
    env.check()


@cocotb.test()
async def faults_at_random(dut):
    env = PowerEnv(dut, seed=16, rise=(0, 20), fall=(0, 20))
    await env.start()
    await env.wait_ready()
    glitches = 0

    async def glitch():
        nonlocal glitches
        while True:
            await env.cycles(env.rng.randrange(3, 40))
            way = env.rng.randrange(env.ways)
            if env.supply.hold >> way & 1:
                continue
            level = env.supply.ack >> way & 1
            env.supply.hold |= 1 << way
            env.supply.set(way, 1 - level)
            await env.cycles(env.rng.randrange(1, 12))
            env.supply.hold &= ~(1 << way)
            env.supply.set(way, env.supply.last_req >> way & 1)
            glitches += 1

    # Random writes and drains while pins glitch, every cycle checked against the rules
    task = cocotb.start_soon(glitch())
    for _ in range(30):
        env.drain_delay = env.rng.choice([(1, 3), (1, 40)])
        env.wake = env.rng.choice([0, 1, 5, 17])
        enable = env.rng.randrange(1, 1 << 16)
        if not enable & env.built:
            enable |= 1
        t = await env.write(enable)
        q = await env.wait_done(t, limit=4000)
        check_done(env, t, q)
        await env.cycles(env.rng.randrange(1, 4))
    task.cancel()
    flagged = sum(1 for n in env.history if env.history[n]["fault"])
    assert flagged > 0, "no fault was flagged"
    env.check()
    env.log.info("%d glitches, %d cycles with a fault pulse, %d cycles", glitches, flagged, env.cycle)
