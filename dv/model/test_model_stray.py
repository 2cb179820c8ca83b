"""Unexpected memory responses: which are taken, which are dropped, and their log."""

import pytest

from model_defs import OP_FILL, OP_READ, OUT_FILL, OUT_MISS, SRC_MEM
from model_stray import CHANNEL_B, CHANNEL_R, STRAY_OVERFLOW, STRAY_VALID, StrayLog, StrayResponse
from model_testkit import commit_fields
from scoreboard import Scoreboard, ScoreboardError

LINE = 0x4C5
BASE = LINE << 6
BEAT0 = int.from_bytes(bytes(range(32)), "little")
BEAT1 = int.from_bytes(bytes(range(32, 64)), "little")
REG_IRQ_STATUS = 0x30
REG_STRAY_COUNT = 0x174
REG_STRAY_STATUS = 0x17C


def missed_line(scoreboard, ar_cycle=6):
    """A read miss of LINE in entry 0 of the min build's slice, fetched in ``ar_cycle``."""
    scoreboard.issued(1, [0] * 32)
    scoreboard.ar_accepted(1, 0, 1, BASE, 1, 5, 1, 0)
    scoreboard.commit(4, 0, **commit_fields(OP_READ, OUT_MISS, LINE, seq=0, src=SRC_MEM, way=7, mshr=0))
    scoreboard.mem_ar(ar_cycle, 0, 0, BASE, 1, 5, 1, cache=0b0011)


def test_response_that_the_test_did_not_send_on_purpose_is_an_error():
    scoreboard = Scoreboard("min")
    scoreboard.mem_r(10, 0, 3, 0, 0, 1)
    with pytest.raises(ScoreboardError, match="memory response that no entry waits for"):
        scoreboard.finish(20)


def strays(scoreboard):
    return [(response.channel, response.id, response.cycle) for response in scoreboard.model.ecc.stray_log.seen]


def test_beats_outside_the_wait_are_dropped_and_the_fill_keeps_its_data():
    scoreboard = Scoreboard("min")
    scoreboard.expect_strays = True
    missed_line(scoreboard)

    # Same cycle as the AR, an ID with no miss and an ID beyond the entries
    scoreboard.mem_r(6, 0, 0, ~BEAT0, 2, 1)
    scoreboard.mem_r(7, 0, 5, ~BEAT0, 2, 1)
    scoreboard.mem_r(8, 0, 40, 0, 0, 0)

    # The two real beats, RLAST low on both, then a third beat
    scoreboard.issued(31, [0] * 32)
    scoreboard.mem_r(30, 0, 0, BEAT0, 0, 0)
    scoreboard.mem_r(31, 0, 0, BEAT1, 0, 0)
    scoreboard.mem_r(32, 0, 0, ~BEAT1, 2, 1)
    scoreboard.commit(34, 0, **commit_fields(OP_FILL, OUT_FILL, LINE, src=SRC_MEM, way=7, mshr=0))
    scoreboard.r_beat(38, 0, 1, BEAT0, 0, 0)
    scoreboard.r_beat(39, 0, 1, BEAT1, 0, 1)

    # A beat after the fill freed the entry
    scoreboard.mem_r(40, 0, 0, 0, 0, 1)
    scoreboard.finish(100)
    assert strays(scoreboard) == [(CHANNEL_R, 0, 6), (CHANNEL_R, 5, 7), (CHANNEL_R, 40, 8), (CHANNEL_R, 0, 32),
                                  (CHANNEL_R, 0, 40)]
    log = scoreboard.expected_error_log(200)
    assert log["stray_count"] == 5
    assert log["stray_first"] == 0
    assert log["stray_status"] == STRAY_VALID | STRAY_OVERFLOW
    assert log["irq_stray"] == 1
    assert log["err_status"] == 0 and log["err_uncorr_count"] == 0


def write_back(scoreboard, aw_cycle=5, w_cycles=(6, 7)):
    data = BEAT0 | BEAT1 << 256
    scoreboard.model.slices[0]._evict(LINE, [data, 0], 3)
    hooks = [(aw_cycle, 0, lambda: scoreboard.mem_aw(aw_cycle, 0, 9, BASE, 1, 5, 1, cache=0b0011)),
             (w_cycles[0], 1, lambda: scoreboard.mem_w(w_cycles[0], 0, BEAT0, 0xFFFFFFFF, 0)),
             (w_cycles[1], 2, lambda: scoreboard.mem_w(w_cycles[1], 0, BEAT1, 0xFFFFFFFF, 1))]
    for _, _, hook in sorted(hooks, key=lambda item: item[:2]):
        hook()


def test_b_outside_the_wait_is_dropped_and_logs_no_write_back_error():
    scoreboard = Scoreboard("min")
    scoreboard.expect_strays = True

    # Before the AW, in the cycle of the second W beat, with the error response
    scoreboard.mem_b(2, 0, 9, 2)
    write_back(scoreboard)
    scoreboard.mem_b(7, 0, 9, 2)
    scoreboard.mem_b(8, 0, 20, 0)
    scoreboard.mem_b(9, 0, 9, 0)

    # A second B for the same write
    scoreboard.mem_b(10, 0, 9, 2)
    scoreboard.finish(60)
    assert strays(scoreboard) == [(CHANNEL_B, 9, 2), (CHANNEL_B, 9, 7), (CHANNEL_B, 20, 8), (CHANNEL_B, 9, 10)]
    log = scoreboard.expected_error_log(100)
    assert log["stray_count"] == 4 and log["stray_first"] == 9 | 1 << 8
    assert log["wb_status"] == 0 and log["irq_write_back"] == 0


def test_b_waits_for_data_offered_before_its_aw():
    scoreboard = Scoreboard("min")
    scoreboard.expect_strays = True
    write_back(scoreboard, aw_cycle=8, w_cycles=(5, 6))
    scoreboard.mem_b(8, 0, 9, 0)
    scoreboard.mem_b(9, 0, 9, 0)
    scoreboard.finish(60)
    assert strays(scoreboard) == [(CHANNEL_B, 9, 8)]


def test_log_takes_the_lowest_slice_and_r_before_b():
    log = StrayLog()
    log.add(StrayResponse(2, CHANNEL_R, 3, 50))
    log.add(StrayResponse(1, CHANNEL_B, 7, 50))
    log.add(StrayResponse(1, CHANNEL_R, 4, 50))
    log.settle()
    assert log.values() == {"stray_count": 3, "stray_first": 4 | 1 << 12, "stray_status": STRAY_VALID | STRAY_OVERFLOW,
                            "irq_stray": 1}

    # Cleared with nothing near, the capture stays until the next one
    log.clear("valid", 100)
    log.clear("overflow", 100)
    log.clear("count", 100)
    assert log.values()["stray_first"] == 4 | 1 << 12 and log.values()["stray_status"] == 0
    log.add(StrayResponse(0, CHANNEL_B, 11, 120))
    log.settle()
    assert log.values() == {"stray_count": 1, "stray_first": 11 | 1 << 8, "stray_status": STRAY_VALID,
                            "irq_stray": 1}


@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_clear_takes_a_report_from_its_setup_phase_on(offset):
    # The clear acts in cycle 100, so its setup phase is in cycle 98, and a response reports in the next cycle
    log = StrayLog()
    log.add(StrayResponse(0, CHANNEL_R, 1, 40))
    log.add(StrayResponse(0, CHANNEL_B, 2, 98 + offset - 1))
    log.clear("valid", 100)
    log.settle()
    if offset < 0:
        assert (log.values()["stray_first"], log.values()["stray_status"]) == (1, STRAY_OVERFLOW)
    else:
        assert (log.values()["stray_first"], log.values()["stray_status"]) == (2 | 1 << 8, STRAY_VALID)


@pytest.mark.parametrize("offset,count", [(-2, 0), (-1, 1)])
def test_count_clear_keeps_an_increment_of_its_cycle(offset, count):
    log = StrayLog()
    log.add(StrayResponse(0, CHANNEL_R, 1, 98 + offset - 1))
    log.clear("count", 100)
    log.settle()
    assert log.values()["stray_count"] == count


def test_clear_without_a_cycle_leaves_its_field_open():
    log = StrayLog()
    log.add(StrayResponse(0, CHANNEL_R, 1, 40))
    log.clear("irq", None)
    assert log.values()["irq_stray"] is None
    log.clear("irq", 300)
    assert log.values()["irq_stray"] == 0


def test_count_saturates():
    log = StrayLog()
    log.count = 0xFFFFFFFE
    for cycle in (10, 11, 12):
        log.add(StrayResponse(0, CHANNEL_R, 1, cycle))
    log.settle()
    assert log.values()["stray_count"] == 0xFFFFFFFF


def test_register_writes_clear_the_log_and_interrupt_bit_four():
    scoreboard = Scoreboard("min")
    scoreboard.expect_strays = True
    scoreboard.mem_r(10, 0, 3, 0, 0, 1)
    scoreboard.mem_b(10, 0, 4, 0)
    log = scoreboard.expected_error_log(60)
    assert (log["stray_count"], log["stray_status"], log["irq_stray"]) == (2, STRAY_VALID | STRAY_OVERFLOW, 1)
    assert not scoreboard.reg_write(80, REG_STRAY_STATUS, STRAY_VALID)
    assert not scoreboard.reg_write(90, REG_STRAY_COUNT, 0)
    assert not scoreboard.reg_write(100, REG_IRQ_STATUS, 1 << 4)
    log = scoreboard.expected_error_log(110)
    assert (log["stray_count"], log["stray_status"], log["irq_stray"]) == (0, STRAY_OVERFLOW, 0)
    assert log["stray_first"] == 3


def test_log_under_traffic_follows_the_register_delays():
    scoreboard = Scoreboard("min")
    scoreboard.expect_strays = True
    scoreboard.mem_r(10, 0, 3, 0, 0, 1)
    # Reported in cycle 11: the capture shows from the access phase in 14 and the count from 15
    assert scoreboard.expected_error_log_at(13)["stray_status"] == 0
    at_capture = scoreboard.expected_error_log_at(14)
    assert (at_capture["stray_status"], at_capture["stray_count"], at_capture["irq_stray"]) == (STRAY_VALID, 0, 1)
    assert scoreboard.expected_error_log_at(15)["stray_count"] == 1


def test_interrupt_enable_keeps_bit_four():
    scoreboard = Scoreboard("min")
    scoreboard.expect_strays = True
    assert not scoreboard.reg_write(5, 0x34, 0x1F)
    assert scoreboard.reg_read(10, 0x34) == 0x1F
    assert scoreboard.reg_read_error(12, 0x178) is False
    assert scoreboard.reg_write(14, 0x178, 1)
