"""Slice unit tests: memory responses that no miss entry or write-back entry waits for."""

import os
import random

import cocotb

from slice_env import SliceEnv
from slice_tests import line_in_set, random_data, random_run

MEM_IDS = 64
WB_ENTRIES = 16


def snapshot(dut):
    """Values of the miss, fill buffer and write-back registers that a response could change."""
    num_mshrs = int(dut.NUM_MSHRS.value)
    wb = dut.u_slice.u_writeback
    fb = dut.u_slice.u_fill_buf
    values = {"mshr_free": int(dut.mshr_free.value)}
    for name in ("state_q", "wait_q", "newest_q", "b_last_q", "read_wait_q", "upper_next_q",
                 "aw_sent_q", "w_sent_q", "r_valid_q"):
        values[f"wb.{name}"] = int(getattr(wb, name).value)
    for entry in range(WB_ENTRIES):
        values[f"wb.copies_q[{entry}]"] = int(wb.copies_q[entry].value)
    for name in ("count_q", "head_q", "tail_q", "err_q"):
        values[f"fb.{name}"] = int(getattr(fb, name).value)
    for entry in range(num_mshrs):
        for name in ("data_q", "merged_q", "poison_q"):
            values[f"fb.{name}[{entry}]"] = int(getattr(fb, name)[entry].value)
    return values


def check_reports(env):
    """Every stray response is reported once, in the cycle after its handshake, and nothing else is."""
    expected = [(cycle + 1, channel, ident) for cycle, channel, ident in env.mem.strays_sent]
    reported = list(env.stray_reports)
    env.log.info("%d stray responses sent, %d reported", len(expected), len(reported))
    assert reported == expected, (
        f"stray reports differ: first expected {expected[:3]}, first reported {reported[:3]}")


def check_quiet(env):
    """No miss entry, write-back entry or fill is left once the traffic is over."""
    dut = env.dut
    num_mshrs = int(dut.NUM_MSHRS.value)
    assert int(dut.mshr_free.value) == num_mshrs, f"{int(dut.mshr_free.value)} of {num_mshrs} MSHRs free"
    assert int(dut.maint_wb_busy.value) == 0, "write-back entries still busy"
    assert int(dut.u_slice.u_fill_buf.count_q.value) == 0, "fill queue not empty"
    assert int(dut.u_slice.u_writeback.read_wait_q.value) == 0, "a read still waits for data"


async def wait_strays_sent(env, limit=2000):
    waited = 0
    while env.mem.stray_r or env.mem.stray_b:
        await env.cycles(1)
        waited += 1
        assert waited < limit, "stray responses were not all driven"
    await env.cycles(10)


@cocotb.test()
async def stray_responses_while_idle(dut):
    """Every ID on R (with and without rlast, OKAY and SLVERR) and on B into an idle slice changes nothing."""
    env = SliceEnv(dut, latency=20)
    await env.start()
    rng = random.Random(5)
    num_mshrs = int(dut.NUM_MSHRS.value)

    # Leave dirty lines, finished fills and used write-back entries behind
    lines = [line_in_set(env, 3, index) for index in range(env.num_ways + 4)]
    for index, line in enumerate(lines):
        env.write(index % 4, line, random_data(rng))
    await env.wait_idle()
    for line in lines[:4]:
        env.read(0, line)
    await env.wait_idle()
    dut._log.info("%d write-backs before the stray responses", len(env.mem.writes))
    assert env.mem.writes, "no write-back entry was used"

    before = snapshot(dut)
    commits = len(env.commits)

    # Send every ID on both channels, back to back and also one R beat and one B in the same cycle
    start = env.cycle + 2
    for ident in range(MEM_IDS):
        for last in (0, 1):
            env.mem.stray_r.append((start + 2 * ident + last, ident, rng.getrandbits(256), last,
                                    rng.choice([0, 2])))
        env.mem.stray_b.append((start + 2 * ident, ident, rng.choice([0, 2])))
    await wait_strays_sent(env)

    after = snapshot(dut)
    changed = [name for name in before if before[name] != after[name]]
    assert not changed, f"stray responses changed {changed[:8]}"
    assert len(env.commits) == commits, f"{len(env.commits) - commits} commits after the stray responses"
    check_reports(env)
    assert len(env.mem.strays_sent) == 3 * MEM_IDS
    dut._log.info("IDs 0 to %d sent on R and B, %d MSHRs in this build", MEM_IDS - 1, num_mshrs)

    # The lines still read back as written
    for line in lines:
        env.read(1, line)
    await env.wait_idle()
    env.check()
    check_quiet(env)


@cocotb.test()
async def stray_responses_under_traffic(dut):
    """Random traffic while stray R beats and Bs arrive with IDs that wait for nothing, third beats among them."""
    seed = int(os.environ.get("SLICE_SEED", "11"))
    env = SliceEnv(dut, latency=25, rsp_ready_prob=0.8, seed=seed, jitter=12)
    rng = random.Random(seed)
    mem = env.mem
    counts = {"third": 0, "r": 0, "b": 0, "b_early": 0}

    # Choose each ID in the cycle that drives it, from what the memory has answered so far
    def pick_r(cycle):
        if rng.random() > 0.12:
            return None
        ident = None
        if mem.last_closed and mem.last_closed[0] == cycle - 1 and rng.random() < 0.5:
            ident = mem.last_closed[1]
            counts["third"] += 1
        if ident is None or ident in mem.open_reads:
            ident = rng.choice([i for i in range(MEM_IDS) if i not in mem.open_reads])
        counts["r"] += 1
        return (cycle, ident, rng.getrandbits(256), rng.randrange(2), rng.choice([0, 0, 2]))

    def pick_b(cycle):
        if rng.random() > 0.08:
            return None
        owed = {answer[1] for answer in mem.b}
        early = [awid for awid, _ in mem.aw if awid not in owed]
        if early and rng.random() < 0.5:
            ident = rng.choice(early)
            counts["b_early"] += 1
        else:
            ident = rng.choice([i for i in range(MEM_IDS) if i not in owed])
        counts["b"] += 1
        return (cycle, ident, rng.choice([0, 2]))

    await env.start()
    mem.ready_prob = 0.7
    mem.pick_stray_r = pick_r
    mem.pick_stray_b = pick_b
    sets = [2, 7]
    lines = [line_in_set(env, s, index) for s in sets for index in range(env.num_ways + 5)]
    await random_run(dut, env, rng, lines, 1200, 50)
    mem.pick_stray_r = None
    mem.pick_stray_b = None
    await wait_strays_sent(env)
    await env.wait_idle()
    dut._log.info("stray R beats %d (third beats %d), stray Bs %d (after the AW only %d), write-backs %d",
                  counts["r"], counts["third"], counts["b"], counts["b_early"], len(mem.writes))
    env.check()
    check_reports(env)
    check_quiet(env)
    assert counts["third"] and counts["b_early"], "no third beat or no B between AW and the last W beat"
