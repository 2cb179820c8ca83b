"""Way power-down in the model and the scoreboard."""

import pytest

from model_defs import OP_MAINT, OUT_MAINT, OUT_REPLAY, lfsr_start_way
from model_maint import OP_CLEAN_INVALIDATE, REG_MAINT_CMD, SCOPE_ALL, command
from model_power import (
    INIT_WAYS_ON,
    EXPECTED_FALL_DRAINED,
    EXPECTED_RISE_WAKING,
    FAULT_FALL_DRAINING,
    FAULT_FALL_ON,
    FAULT_FALL_WAKING,
    FAULT_RISE_OFF,
    IGNORED_FALL_WAKING,
    IGNORED_RISE,
    IRQ_PREDICTED,
    IRQ_SUPPLY_FAULT,
    IRQ_WAY_POWER,
    REG_INIT_STATUS,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_WAY_ENABLE,
    REG_WAY_FAULT,
    REG_WAY_MASK_BASE,
    REG_WAY_POWER,
    REG_WAY_STATE,
    REG_WAY_STATUS,
    REG_WAY_WAKE,
    STATE_DRAINING,
    STATE_OFF,
    STATE_ON,
    STATE_WAKING,
    STATUS_BUSY,
    STATUS_DONE,
)
from model_testkit import commit, commit_fields, install, one_slice_model, read
from scoreboard import Scoreboard, ScoreboardError

SETS = 16
ALL = 0xFF
BUILD = {"slices": 1, "ways": 8, "sets": SETS, "mshrs": 16, "parts": 4, "hist_entries": 4096}
REG_ID = 0x0000


def board():
    scoreboard = Scoreboard(BUILD)
    scoreboard.reset(0)
    scoreboard.init_seen = True
    return scoreboard


def feed(scoreboard, first, last, ack=ALL, request=None, irq=None):
    """Give the pins of cycles first..last; ack and request may be functions of the cycle."""
    for cycle in range(first, last + 1):
        scoreboard.pins(cycle, request(cycle) if callable(request) else request,
                        ack(cycle) if callable(ack) else ack, irq(cycle) if callable(irq) else irq)


def set_op(scoreboard, cycle, set_index, start=0, outcome=OUT_MAINT, evict=0, way=0):
    scoreboard.commit(cycle, 0, **commit_fields(OP_MAINT, outcome, set_index | start << 4, src=1, evict=evict,
                                                way=way))


def empty_walk(scoreboard, cycle, sets):
    for set_index in sets:
        set_op(scoreboard, cycle, set_index)
        cycle += 1
    return cycle


def write_back(scoreboard, cycle, line, awid, b_delay=6):
    scoreboard.mem_aw(cycle, 0, awid, line * 64, 1, 5, 1)
    entry = next(entry for entry in scoreboard.model.evictions[0] if entry.line == line)
    scoreboard.mem_w(cycle + 1, 0, entry.data & ((1 << 256) - 1), 0xFFFFFFFF, 0)
    scoreboard.mem_w(cycle + 2, 0, entry.data >> 256, 0xFFFFFFFF, 1)
    scoreboard.mem_b(cycle + 2 + b_delay, 0, awid, 0)
    return cycle + 2 + b_delay


# Reset


def test_reset_wakes_every_way_and_sets_init_bit_one_after_w():
    scoreboard = Scoreboard(BUILD)
    scoreboard.reset(0)
    feed(scoreboard, -1, 90, request=lambda cycle: ALL if cycle >= 1 else 0, irq=0)
    power = scoreboard.power
    assert scoreboard.reg_read(60, REG_WAY_STATE) == 0x5555
    assert power.state(0, 65) == STATE_WAKING and power.state(7, 66) == STATE_ON
    assert power.all_on_cycle == 66
    assert scoreboard.reg_read_bits(67, REG_INIT_STATUS) == (0, INIT_WAYS_ON)
    assert scoreboard.reg_read_bits(68, REG_INIT_STATUS) == (INIT_WAYS_ON, INIT_WAYS_ON)
    assert scoreboard.reg_read(70, REG_WAY_STATE) == 0xFFFF
    assert scoreboard.reg_read(71, REG_WAY_POWER) == ALL | ALL << 16
    assert scoreboard.reg_read(72, REG_WAY_STATUS) == 0
    assert scoreboard.reg_read(73, REG_WAY_WAKE) == 64
    assert scoreboard.reg_read_bits(74, REG_IRQ_STATUS) == (0, IRQ_PREDICTED)


def test_late_power_good_at_reset_delays_the_first_accept():
    walk = max(BUILD["sets"], BUILD["hist_entries"] // 32) + 3
    late = 100

    # Way 3 sees power-good in cycle 102, so W is 102 + 1 + 64
    for accept, fails in ((walk, True), (late + 2 + 65 + 2, False)):
        scoreboard = Scoreboard(BUILD)
        scoreboard.reset(0)
        feed(scoreboard, -1, accept + 4, ack=lambda cycle: ALL if cycle >= late else ALL & ~0x08)
        scoreboard.issued(accept, [0] * 32)
        scoreboard.ar_accepted(accept, 0, 1, 0x1000, 0, 5, 1, 0)
        if fails:
            with pytest.raises(ScoreboardError, match="accepted during initialization"):
                scoreboard.reg_read(accept + 2, REG_ID)
        else:
            scoreboard.reg_read(accept + 2, REG_ID)
            assert scoreboard.power.all_on_cycle == late + 2 + 65
            assert scoreboard.power.transitions[0].power_good[3] == late + 2


# Leaving ways


def leave_way_seven(scoreboard, ack_low=330, request_fall=324):
    """Clear way 7 in cycle 300 with an empty drain whose last op commits in cycle 320."""
    feed(scoreboard, -1, 299)
    assert scoreboard.reg_write(300, REG_WAY_ENABLE, 0x7F, pslverr=False) is False
    feed(scoreboard, 300, 400, ack=lambda cycle: ALL if cycle < ack_low else 0x7F,
         request=lambda cycle: ALL if cycle < request_fall else 0x7F)
    assert scoreboard.reg_read(302, REG_WAY_STATUS) == STATUS_BUSY
    return empty_walk(scoreboard, 305, range(SETS))


def test_leaving_way_timeline_follows_the_drain_and_power_good():
    scoreboard = board()
    leave_way_seven(scoreboard)
    power = scoreboard.power
    assert power.state(7, 300) == STATE_ON and power.state(7, 301) == STATE_DRAINING
    assert power.eligible(300) == ALL and power.eligible(301) == 0x7F

    # The drain is done in cycle 322, power-good seen low from 332
    assert scoreboard.reg_read(334, REG_WAY_STATUS) == STATUS_BUSY
    transition = power.transitions[-1]
    assert transition.drain_done == 322
    assert power.lookup(322) == ALL and power.lookup(323) == 0x7F
    assert transition.power_low[7] == 332 and transition.off[7] == 333 and transition.complete == 333
    assert power.state(7, 332) == STATE_DRAINING and power.state(7, 333) == STATE_OFF
    assert scoreboard.reg_read(335, REG_WAY_STATUS) == STATUS_DONE
    assert scoreboard.reg_read_bits(336, REG_IRQ_STATUS) == (IRQ_WAY_POWER, IRQ_PREDICTED)
    assert scoreboard.reg_read(337, REG_WAY_STATE) == 0x3FFF
    assert scoreboard.reg_read(338, REG_WAY_POWER) == 0x7F | 0x7F << 16
    assert scoreboard.reg_read(339, REG_WAY_ENABLE) == 0x7F
    scoreboard.finish(400)


def test_request_that_falls_before_the_drain_is_done_is_an_error():
    scoreboard = board()
    leave_way_seven(scoreboard, request_fall=323)
    with pytest.raises(ScoreboardError, match="way_power_req mismatch"):
        scoreboard.finish(400)


def test_drain_waits_for_the_b_of_every_write_back_after_its_last_op():
    scoreboard = board()
    model = scoreboard.model
    dirty, clean, other = 3 * SETS + 3, 4 * SETS + 3, 5 * SETS + 3
    install(model, 0, 3, 7, dirty, dirty=True, data=0x77)
    install(model, 0, 3, 6, clean, data=0x66)
    install(model, 0, 3, 2, other, dirty=True, data=0x22)
    feed(scoreboard, -1, 299)
    assert scoreboard.reg_write(300, REG_WAY_ENABLE, 0x3F, pslverr=False) is False
    feed(scoreboard, 300, 500, ack=lambda cycle: ALL if cycle < 420 else 0x3F,
         request=lambda cycle: ALL if cycle < 363 else 0x3F)

    # Set 3 drops the clean way 6 and writes back way 7, and way 2 stays
    cycle = empty_walk(scoreboard, 305, range(3))
    set_op(scoreboard, cycle, 3, evict=1, way=7)
    cycle = empty_walk(scoreboard, cycle + 1, range(4, SETS))
    assert cycle - 1 == 320
    b_cycle = write_back(scoreboard, 330, dirty, 0, b_delay=28)
    assert b_cycle == 360
    scoreboard.reg_read(364, REG_WAY_STATUS)
    transition = scoreboard.power.transitions[-1]
    assert transition.drain_done == b_cycle + 1
    ways = model.slices[0].set_ways(3)
    assert not ways[6].valid and not ways[7].valid and ways[2].valid and ways[2].dirty
    assert scoreboard.drained_lines() == [dirty]
    memory = {dirty: (0x77).to_bytes(64, "little")}
    assert scoreboard.check_memory(memory.__getitem__, [dirty]) == [dirty]
    memory[dirty] = bytes(64)
    with pytest.raises(ScoreboardError, match="memory lost a written-back line"):
        scoreboard.check_memory(memory.__getitem__, [dirty])


def test_drain_set_op_waits_for_a_pending_leaving_way():
    scoreboard = board()
    install(scoreboard.model, 0, 5, 7, 2 * SETS + 5, dirty=True)
    scoreboard.model.slices[0].set_ways(5)[7].pending = True
    feed(scoreboard, -1, 299)
    assert scoreboard.reg_write(300, REG_WAY_ENABLE, 0x7F, pslverr=False) is False
    feed(scoreboard, 300, 330)
    cycle = empty_walk(scoreboard, 305, range(5))
    set_op(scoreboard, cycle, 5, outcome=OUT_REPLAY)
    set_op(scoreboard, cycle + 1, 5, evict=1, way=7)
    with pytest.raises(ScoreboardError, match="missing maintenance replay"):
        scoreboard.reg_read(cycle + 3, REG_WAY_STATUS)


def test_transition_without_leaving_way_runs_no_drain():
    scoreboard = board()
    feed(scoreboard, -1, 320)
    assert scoreboard.reg_write(300, REG_WAY_ENABLE, ALL, pslverr=False) is False
    assert scoreboard.maint.drain is None
    assert scoreboard.reg_read(302, REG_WAY_STATUS) == STATUS_BUSY
    assert scoreboard.reg_read(303, REG_WAY_STATUS) == STATUS_DONE
    assert scoreboard.power.transitions[-1].complete == 301


# Refusals


def test_refusals_use_the_register_values_of_the_setup_phase():
    scoreboard = board()
    feed(scoreboard, -1, 330)
    mask = REG_WAY_MASK_BASE + 4 * 2
    assert scoreboard.reg_write(200, mask, 0x18) is False

    # Partition 2 would keep no way on both before and after
    assert scoreboard.reg_write(300, REG_WAY_ENABLE, 0xE7, pslverr=True) is True
    assert scoreboard.reg_write(302, REG_WAY_ENABLE, 0x100, pslverr=True) is True
    assert scoreboard.reg_write(304, REG_WAY_ENABLE, 0xF7, pslverr=False) is False

    # The transfers right after it already see way 3 draining and the transition busy
    assert scoreboard.reg_write(306, mask, 0x08, pslverr=True) is True
    assert scoreboard.reg_write(308, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_ALL), pslverr=True) is True
    assert scoreboard.reg_write(310, REG_WAY_ENABLE, ALL, pslverr=True) is True
    assert scoreboard.reg_write(312, mask, 0x10, pslverr=False) is False
    assert scoreboard.stats["way_enable_refused"] == 3


def test_way_enable_is_refused_during_maintenance_and_initialization():
    scoreboard = Scoreboard(BUILD)
    scoreboard.reset(0)
    feed(scoreboard, -1, 330)
    assert scoreboard.reg_write(100, REG_WAY_ENABLE, 0x7F, pslverr=True) is True
    scoreboard.init_seen = True
    assert scoreboard.reg_write(300, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_ALL), pslverr=False) is False
    assert scoreboard.reg_write(303, REG_WAY_ENABLE, 0x7F, pslverr=True) is True
    assert scoreboard.power.transitions[-1].reset


def test_write_that_cannot_be_predicted_follows_the_pslverr_seen():
    scoreboard = board()
    feed(scoreboard, -1, 330)
    scoreboard.init_seen = False
    assert scoreboard.reg_write(300, REG_WAY_ENABLE, 0x7F, pslverr=False) is None
    assert scoreboard.power.transitions[-1].leaving == 0x80
    scoreboard = board()
    scoreboard.init_seen = False
    feed(scoreboard, -1, 330)
    with pytest.raises(ScoreboardError, match="cannot follow"):
        scoreboard.reg_write(300, REG_WAY_ENABLE, 0x7F)


# Eligibility and lookup in the model


def test_a_miss_committing_in_t_plus_one_may_still_take_a_leaving_way():
    start = lfsr_start_way(0xACE1, 8)
    for cycle, victim in ((101, start), (102, (start + 1) % 8)):
        model = one_slice_model()
        model.power.write(100, REG_WAY_ENABLE, ALL & ~(1 << start))
        decision = commit(model, read(0x40), cycle, mshr_index=0)
        assert decision.way == victim, cycle


def test_ageing_takes_the_smallest_cost_of_the_eligible_ways_only():
    model = one_slice_model()
    for way in range(8):
        install(model, 0, 0, way, (way + 1) * SETS, cost=1 if way == 7 else 2)
    model.power.write(100, REG_WAY_ENABLE, 0x7F)
    decision = commit(model, read(40 * SETS), 102, mshr_index=0)
    assert decision.decrement == 2 and decision.way == 0
    ways = model.slices[0].set_ways(0)
    assert [way.cost for way in ways] == [0, 0, 0, 0, 0, 0, 0, 1]


def test_joining_way_is_eligible_from_p_plus_two_plus_wake():
    model = one_slice_model()
    power = model.power
    power.record_pins(99, ack=ALL)
    power.record_pins(160, ack=0x7F)
    power.record_pins(210, ack=ALL)
    power.write(100, REG_WAY_ENABLE, 0x7F)
    power.advance(101)
    power.set_drain_done(power.transitions[-1], 150)
    assert power.request(152) == 0x7F and power.state(7, 162) == STATE_DRAINING and power.state(7, 163) == STATE_OFF
    assert not power.busy(164)

    # WAKE of 5 from cycle 191 acts on power-good seen in cycle 212
    power.write(190, REG_WAY_WAKE, 5)
    power.write(200, REG_WAY_ENABLE, ALL)
    assert power.request(201) == 0x7F and power.request(202) == ALL
    power.write(214, REG_WAY_WAKE, 0)
    transition = power.transitions[-1]
    assert power.state(7, 217) == STATE_WAKING and power.state(7, 218) == STATE_ON
    assert transition.power_good[7] == 212 and transition.wake[7] == 5 and transition.complete == 218
    start = lfsr_start_way(0xACE1, 8)
    assert start == 7
    assert commit(model, read(0x40), 218, mshr_index=0).way == 0
    model.slices[0].lfsr = 0xACE1
    assert commit(model, read(0x41), 219, mshr_index=1).way == 7


def test_zero_wake_and_a_write_that_sets_and_clears_at_once():
    model = one_slice_model()
    power = model.power
    power.record_pins(70, ack=0x7F)
    power.record_pins(105, ack=ALL)
    power.record_pins(125, ack=0xBF)
    power.write(50, REG_WAY_ENABLE, 0x7F)
    power.advance(51)
    power.set_drain_done(power.transitions[-1], 60)
    assert power.state(7, 73) == STATE_OFF and not power.busy(75)
    power.write(90, REG_WAY_WAKE, 0)
    power.write(100, REG_WAY_ENABLE, 0xBF)
    transition = power.transitions[-1]
    assert transition.leaving == 0x40 and transition.joining == 0x80

    # Way 7 is on the cycle after its power-good, way 6 drains until cycle 110 and is off once power-good falls
    assert power.states(101)[6:] == [STATE_DRAINING, STATE_WAKING]
    assert power.state(7, 107) == STATE_WAKING and power.state(7, 108) == STATE_ON
    assert transition.power_good[7] == 107
    power.set_drain_done(transition, 110)
    assert power.request(111) == ALL and power.request(112) == 0xBF
    assert power.lookup(110) == 0xFF and power.lookup(111) == 0xBF
    assert power.state(6, 127) == STATE_DRAINING and power.state(6, 128) == STATE_OFF
    assert transition.complete == 128 and not power.busy(129)


# Status, interrupt and irq pin


def test_done_and_irq_bit_five_clear_by_write_and_stay_set_when_they_meet():
    scoreboard = board()
    feed(scoreboard, -1, 400, irq=lambda cycle: int(301 <= cycle <= 305 or cycle >= 311),
         request=ALL)
    assert scoreboard.reg_write(290, REG_IRQ_ENABLE, IRQ_WAY_POWER) is False
    assert scoreboard.reg_write(299, REG_WAY_ENABLE, ALL, pslverr=False) is False
    assert scoreboard.reg_read(302, REG_WAY_STATUS) == STATUS_DONE
    assert scoreboard.reg_write(305, REG_IRQ_STATUS, IRQ_WAY_POWER) is False
    assert scoreboard.reg_read_bits(307, REG_IRQ_STATUS) == (0, IRQ_PREDICTED)

    # Completion in cycle 310 and a clear in its access phase leave the bit set
    assert scoreboard.reg_write(309, REG_WAY_ENABLE, ALL, pslverr=False) is False
    assert scoreboard.reg_write(310, REG_IRQ_STATUS, IRQ_WAY_POWER) is False
    assert scoreboard.reg_read_bits(313, REG_IRQ_STATUS) == (IRQ_WAY_POWER, IRQ_PREDICTED)
    assert scoreboard.reg_write(320, REG_WAY_STATUS, STATUS_DONE) is False
    assert scoreboard.reg_read(322, REG_WAY_STATUS) == 0
    scoreboard.finish(400)


def test_irq_pin_that_rises_early_is_an_error():
    scoreboard = board()
    feed(scoreboard, -1, 340, irq=lambda cycle: int(cycle >= 300))
    assert scoreboard.reg_write(290, REG_IRQ_ENABLE, IRQ_WAY_POWER) is False
    assert scoreboard.reg_write(299, REG_WAY_ENABLE, ALL, pslverr=False) is False
    with pytest.raises(ScoreboardError, match="irq mismatch"):
        scoreboard.finish(340)


def test_unknown_request_or_irq_after_cycle_one_is_an_error():
    scoreboard = board()
    scoreboard.pins(0, ALL, ALL, None, unknown=1 << 16 | 0x3)
    feed(scoreboard, 1, 20, request=ALL, irq=0)
    with pytest.raises(ScoreboardError, match="unknown output"):
        scoreboard.pins(21, ALL & ~0x4, ALL, 0, unknown=0x4)
    assert len(scoreboard.errors) == 1


def test_an_accepted_way_enable_write_clears_done():
    scoreboard = board()
    feed(scoreboard, -1, 330)
    assert scoreboard.reg_write(299, REG_WAY_ENABLE, ALL, pslverr=False) is False
    assert scoreboard.reg_read(303, REG_WAY_STATUS) == STATUS_DONE
    assert scoreboard.reg_write(305, REG_WAY_ENABLE, 0x7F, pslverr=False) is False
    assert scoreboard.reg_read(307, REG_WAY_STATUS) == STATUS_BUSY


# Reset in mid-transition


def test_reset_in_mid_transition_waits_for_power_good_again():
    scoreboard = board()
    leave_way_seven(scoreboard)
    scoreboard.reg_read(340, REG_WAY_STATUS)
    assert scoreboard.power.state(7, 334) == STATE_OFF

    # The switch of way 7 is off at the reset and sees the request from cycle 20
    scoreboard.reset(0)
    feed(scoreboard, -1, 150, ack=lambda cycle: ALL if cycle >= 20 else 0x7F,
         request=lambda cycle: ALL if cycle >= 1 else None)
    assert scoreboard.reg_read(30, REG_WAY_STATE) == 0x5555
    assert scoreboard.reg_read(120, REG_WAY_ENABLE) == ALL
    assert scoreboard.power.all_on_cycle == 22 + 65


def test_way_enable_after_maintenance_uses_the_done_cycle_of_the_model():
    scoreboard = board()
    model = scoreboard.model
    line = 3 * SETS + 2
    install(model, 0, 2, 1, line, dirty=True, data=0x55)
    feed(scoreboard, -1, 400)
    assert scoreboard.reg_write(300, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_ALL), pslverr=False) is False
    cycle = empty_walk(scoreboard, 304, range(2))
    set_op(scoreboard, cycle, 2, evict=1, way=1)
    cycle = empty_walk(scoreboard, cycle + 1, range(3, SETS))
    b_cycle = write_back(scoreboard, cycle, line, 0)

    # Done in the cycle after the B: refused before, not predicted in it, accepted after
    assert scoreboard.reg_write(b_cycle, REG_WAY_ENABLE, 0x7F, pslverr=True) is True
    assert scoreboard.reg_write(b_cycle + 2, REG_WAY_ENABLE, 0x7F, pslverr=True) is None
    assert scoreboard.reg_write(b_cycle + 4, REG_WAY_ENABLE, 0x7F, pslverr=False) is False


def test_ram_error_in_a_way_that_is_not_on_is_refused():
    scoreboard = board()
    leave_way_seven(scoreboard)
    scoreboard.ram_error(340, 0, "data", 3, 7, 1)
    with pytest.raises(ScoreboardError, match="has no specified outcome"):
        scoreboard.reg_read(342, REG_WAY_STATUS)


# Supply faults


def fault_reads(power, cycle, addr=REG_WAY_FAULT):
    """Values of a register read with its setup phase in cycle - 1 and in cycle."""
    return power.read(cycle, addr)[0], power.read(cycle + 1, addr)[0]


def test_fall_while_on_sets_way_fault_and_irq_bit_six_from_c_plus_two():
    model = one_slice_model()
    power = model.power
    power.record_pins(198, ack=ALL & ~0x04)
    assert fault_reads(power, 202) == (0, 0x04)
    assert fault_reads(power, 202, REG_IRQ_STATUS) == (0, IRQ_SUPPLY_FAULT)
    assert power.faults.changes == [(200, 2, FAULT_FALL_ON)]
    assert power.state(2, 300) == STATE_ON and power.read(300, REG_WAY_FAULT) == (0x04, 0xFFFFFFFF)


def test_fall_at_x_is_a_fault_and_at_x_plus_one_is_not():
    model = one_slice_model()
    power = model.power
    power.write(100, REG_WAY_ENABLE, 0x3F)
    power.advance(101)
    power.set_drain_done(power.transitions[-1], 150)
    power.record_pins(148, ack=0xBF)
    power.record_pins(149, ack=0x3F)
    power.advance(160)
    assert power.faults.changes == [(150, 6, FAULT_FALL_DRAINING), (151, 7, EXPECTED_FALL_DRAINED)]
    assert fault_reads(power, 152) == (0, 0x40)
    assert fault_reads(power, 160) == (0x40, 0x40)

    # Both ways are off in X + 2, the faulty one because its power-good is already low
    assert power.state(6, 151) == STATE_DRAINING and power.state(6, 152) == STATE_OFF
    assert power.state(7, 152) == STATE_OFF and power.transitions[-1].complete == 152


def test_fall_while_waking_counts_from_p_plus_one():
    model = one_slice_model()
    power = model.power
    power.record_pins(130, ack=0x7F)
    power.write(100, REG_WAY_ENABLE, 0x7F)
    power.advance(101)
    power.set_drain_done(power.transitions[-1], 120)
    power.write(190, REG_WAY_WAKE, 10)

    # Power-good high for one cycle: the rise in P is expected, the fall in P + 1 is not
    power.record_pins(208, ack=ALL)
    power.record_pins(209, ack=0x7F)
    power.write(200, REG_WAY_ENABLE, ALL)
    power.advance(230)
    transition = power.transitions[-1]
    assert transition.power_good[7] == 210 and transition.on[7] == 221
    assert power.faults.changes == [(132, 7, EXPECTED_FALL_DRAINED), (210, 7, EXPECTED_RISE_WAKING),
                                    (211, 7, FAULT_FALL_WAKING)]
    assert fault_reads(power, 213) == (0, 0x80)

    # The fault changes nothing else
    assert power.state(7, 220) == STATE_WAKING and power.state(7, 221) == STATE_ON


def test_fall_while_waking_before_power_good_is_not_a_fault():
    model = one_slice_model()
    power = model.power
    power.record_pins(130, ack=0x7F)
    power.write(100, REG_WAY_ENABLE, 0x7F)
    power.advance(101)
    power.set_drain_done(power.transitions[-1], 120)

    # A rise while off in cycle 200, the write's cycle t, then a fall in t + 1 before any power-good
    power.record_pins(198, ack=ALL)
    power.record_pins(199, ack=0x7F)
    power.record_pins(240, ack=ALL)
    power.write(200, REG_WAY_ENABLE, ALL)
    power.advance(260)
    assert power.faults.changes == [(132, 7, EXPECTED_FALL_DRAINED), (200, 7, FAULT_RISE_OFF),
                                    (201, 7, IGNORED_FALL_WAKING), (242, 7, EXPECTED_RISE_WAKING)]
    assert power.transitions[-1].power_good[7] == 242


def test_rise_while_off_and_a_join_that_finds_power_good_high():
    model = one_slice_model()
    power = model.power
    power.record_pins(130, ack=0x7F)
    power.write(100, REG_WAY_ENABLE, 0x7F)
    power.advance(101)
    power.set_drain_done(power.transitions[-1], 120)

    # The rise in cycle 133 is the first cycle the way is off
    power.record_pins(131, ack=ALL)
    assert power.state(7, 132) == STATE_DRAINING and power.state(7, 133) == STATE_OFF
    assert fault_reads(power, 135) == (0, 0x80)
    assert power.faults.changes == [(132, 7, EXPECTED_FALL_DRAINED), (133, 7, FAULT_RISE_OFF)]
    power.write(200, REG_WAY_ENABLE, ALL)
    power.advance(300)
    assert power.transitions[-1].power_good[7] == 201 and power.state(7, 266) == STATE_ON


def test_rise_while_on_draining_or_waking_is_ignored():
    model = one_slice_model()
    power = model.power

    # On: a fall in 200 is cleared, the rise in 210 sets nothing
    power.record_pins(198, ack=ALL & ~0x04)
    power.record_pins(208, ack=ALL)
    power.write(205, REG_WAY_FAULT, 0x04)
    power.irq_status_write(205, IRQ_SUPPLY_FAULT)

    # Draining: way 7 leaves in 300, falls in 320 and rises in 330 before the drain is done in 350
    power.write(299, REG_WAY_ENABLE, 0x7F)
    power.advance(301)
    power.record_pins(318, ack=0x7F)
    power.record_pins(328, ack=ALL)
    power.write(325, REG_WAY_FAULT, 0x80)
    power.irq_status_write(325, IRQ_SUPPLY_FAULT)
    power.advance(345)
    power.set_drain_done(power.transitions[-1], 350)
    power.record_pins(360, ack=0x7F)

    # Waking: P in 420, a fall in 422 and a rise in 440 before the way is on in 421 + 64
    power.write(400, REG_WAY_ENABLE, ALL)
    power.record_pins(418, ack=ALL)
    power.record_pins(420, ack=0x7F)
    power.write(430, REG_WAY_FAULT, 0x80)
    power.irq_status_write(430, IRQ_SUPPLY_FAULT)
    power.record_pins(438, ack=ALL)
    power.advance(500)
    assert power.faults.changes == [(200, 2, FAULT_FALL_ON), (210, 2, IGNORED_RISE),
                                    (320, 7, FAULT_FALL_DRAINING), (330, 7, IGNORED_RISE),
                                    (362, 7, EXPECTED_FALL_DRAINED), (420, 7, EXPECTED_RISE_WAKING),
                                    (422, 7, FAULT_FALL_WAKING), (440, 7, IGNORED_RISE)]
    assert power.state(7, 440) == STATE_WAKING and power.state(7, 485) == STATE_ON
    for cycle in (213, 333, 443, 460):
        assert power.read(cycle, REG_WAY_FAULT)[0] == 0
        assert power.read(cycle, REG_IRQ_STATUS)[0] & IRQ_SUPPLY_FAULT == 0


def test_clear_by_write_and_a_fault_in_the_same_cycle_leave_the_bit_set():
    scoreboard = board()
    feed(scoreboard, -1, 400, request=ALL, irq=0, ack=lambda cycle: ALL & ~(0x02 if cycle >= 198 else 0)
         & ~(0x10 if cycle >= 218 else 0) & ~(0x20 if cycle >= 238 else 0))
    assert scoreboard.reg_read(150, REG_WAY_FAULT) == 0

    # Faults in 200, 220 and 240 set their bits in 202, 222 and 242, clears act in 202, 222 and 243
    assert scoreboard.reg_write(201, REG_WAY_FAULT, 0x02) is False
    assert scoreboard.reg_read(204, REG_WAY_FAULT) == 0x02
    assert scoreboard.reg_write(221, REG_IRQ_STATUS, IRQ_SUPPLY_FAULT) is False
    assert scoreboard.reg_read(224, REG_WAY_FAULT) == 0x12
    assert scoreboard.reg_read_bits(226, REG_IRQ_STATUS) == (IRQ_SUPPLY_FAULT, IRQ_PREDICTED)
    assert scoreboard.reg_write(242, REG_WAY_FAULT, 0x32) is False
    assert scoreboard.reg_read(244, REG_WAY_FAULT) == 0
    assert scoreboard.reg_read_bits(246, REG_IRQ_STATUS) == (IRQ_SUPPLY_FAULT, IRQ_PREDICTED)

    # A write whose byte strobe is low clears nothing
    assert scoreboard.reg_write(250, REG_IRQ_STATUS, IRQ_SUPPLY_FAULT, strb=0x2) is False
    assert scoreboard.reg_read_bits(253, REG_IRQ_STATUS) == (IRQ_SUPPLY_FAULT, IRQ_PREDICTED)
    assert scoreboard.power.faults.faults == [(200, 1, FAULT_FALL_ON), (220, 4, FAULT_FALL_ON),
                                              (240, 5, FAULT_FALL_ON)]
    scoreboard.finish(400)


def test_irq_pin_follows_bit_six_and_an_early_rise_is_an_error():
    for rise, fails in ((302, False), (301, True)):
        scoreboard = board()
        feed(scoreboard, -1, 340, request=ALL, irq=lambda cycle: int(cycle >= rise),
             ack=lambda cycle: ALL if cycle < 298 else ALL & ~0x80)
        assert scoreboard.reg_write(290, REG_IRQ_ENABLE, IRQ_SUPPLY_FAULT | IRQ_WAY_POWER) is False
        if fails:
            with pytest.raises(ScoreboardError, match="irq mismatch"):
                scoreboard.finish(340)
        else:
            scoreboard.finish(340)


def test_reset_clears_way_fault_and_changes_around_it_do_not_report():
    scoreboard = board()
    feed(scoreboard, -1, 120, request=ALL, ack=lambda cycle: ALL if cycle < 98 else ALL & ~0x08)
    assert scoreboard.reg_read(104, REG_WAY_FAULT) == 0x08

    # Power-good of way 3 stays low through the reset and comes back in cycle 40 after it
    scoreboard.reset(0)
    feed(scoreboard, -1, 200, request=lambda cycle: ALL if cycle >= 1 else 0, irq=0,
         ack=lambda cycle: ALL if cycle >= 40 else ALL & ~0x08)
    assert scoreboard.reg_read(20, REG_WAY_FAULT) == 0
    assert scoreboard.reg_read(160, REG_WAY_FAULT) == 0
    assert scoreboard.power.faults.changes == [(42, 3, EXPECTED_RISE_WAKING)]
    assert scoreboard.power.all_on_cycle == 42 + 65
    scoreboard.finish(200)
