"""The scoreboard's done rule for maintenance and irq under every enable."""

import pytest

from model_maint import OP_CLEAN_INVALIDATE, REG_MAINT_CMD, SCOPE_ALL, command
from model_power import REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_WAY_ENABLE
from model_testkit import install
from scoreboard import ScoreboardError
from test_model_power import SETS, board, empty_walk, feed, set_op, write_back

IRQ_MAINT = 0x04
IRQ_WAYS = 0x20
LAST = 304 + SETS - 1
B_CYCLE = LAST + 1 + 2 + 20
END = B_CYCLE + 40


def walked(scoreboard, dirty=True, enable=None, irq=None):
    """Feed the pins, then run a clean-invalidate of the whole cache from cycle 300 whose last op is in LAST.

    With a dirty line its write-back has its B in B_CYCLE.
    """
    if enable is not None:
        assert scoreboard.reg_write(200, REG_IRQ_ENABLE, enable) is False
    feed(scoreboard, -1, END, irq=irq)
    line = 3 * SETS + 2
    install(scoreboard.model, 0, 2, 1, line, dirty=dirty, data=0x55)
    assert scoreboard.reg_write(300, REG_MAINT_CMD, command(OP_CLEAN_INVALIDATE, SCOPE_ALL), pslverr=False) is False
    cycle = empty_walk(scoreboard, 304, range(2))
    set_op(scoreboard, cycle, 2, evict=int(dirty), way=1)
    assert empty_walk(scoreboard, cycle + 1, range(3, SETS)) - 1 == LAST
    if dirty:
        assert write_back(scoreboard, LAST + 1, line, 0, b_delay=20) == B_CYCLE


@pytest.mark.parametrize("dirty", [True, False])
def test_way_enable_refused_up_to_done_and_accepted_after_it(dirty):
    scoreboard = board()
    scoreboard.exact_done = True
    walked(scoreboard, dirty)
    done = B_CYCLE + 1 if dirty else LAST + 2

    # The write's setup phase is the cycle before its access phase, and BUSY reads clear from done + 1
    assert scoreboard.reg_write(done + 1, REG_WAY_ENABLE, 0x7F, pslverr=True) is True
    assert scoreboard.reg_write(done + 2, REG_WAY_ENABLE, 0x7F, pslverr=False) is False


def test_irq_follows_bit_two_from_the_cycle_after_done():
    scoreboard = board()
    scoreboard.exact_done = True
    done = B_CYCLE + 1

    # High from the cycle after done to the cycle of the access phase of the clearing write
    walked(scoreboard, enable=IRQ_MAINT | IRQ_WAYS, irq=lambda cycle: int(done + 1 <= cycle <= done + 10))
    assert scoreboard.reg_write(done + 10, REG_IRQ_STATUS, IRQ_MAINT) is False
    scoreboard.reg_read(END, REG_IRQ_STATUS)
    assert not scoreboard.errors
    assert scoreboard.power.irq_compared > END - 220


@pytest.mark.parametrize("shift", [-1, 1])
def test_irq_one_cycle_off_the_done_cycle_is_an_error(shift):
    scoreboard = board()
    scoreboard.exact_done = True
    done = B_CYCLE + 1
    with pytest.raises(ScoreboardError, match="irq mismatch"):
        walked(scoreboard, enable=IRQ_MAINT, irq=lambda cycle: int(cycle >= done + 1 + shift))
        scoreboard.reg_read(END, REG_IRQ_STATUS)


def test_error_cause_enabled_after_an_injection_is_an_error():
    scoreboard = board()
    scoreboard.exact_done = True
    assert scoreboard.reg_write(200, REG_IRQ_ENABLE, 0x3F) is False
    scoreboard.stats["ram_errors_data"] += 1
    with pytest.raises(ScoreboardError, match="cannot predict"):
        feed(scoreboard, -1, 220, irq=0)
        scoreboard.reg_read(222, REG_IRQ_STATUS)


def test_other_causes_are_not_compared_without_the_switch():
    scoreboard = board()
    walked(scoreboard, enable=IRQ_MAINT, irq=lambda cycle: int(cycle > 210))
    scoreboard.reg_read(END, REG_IRQ_STATUS)
    assert not scoreboard.errors
