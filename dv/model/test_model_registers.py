"""Register values, refused writes and the effect delay."""

from model_defs import MODE_FORCE_OFF, THRESH_RESET
from model_registers import (
    ID_VALUE,
    RegisterFile,
    REG_BAND,
    REG_BUILD,
    REG_ID,
    REG_INIT_STATUS,
    REG_SLICE_STATUS_BASE,
    REG_IO_COST,
    REG_PART_MAP_BASE,
    REG_PERIOD,
    REG_POLICY_MODE,
    REG_THRESH_INIT,
    REG_THRESH_LIMITS,
    REG_WAY_MASK_BASE,
)
from scoreboard import Scoreboard


def test_reset_values():
    scoreboard = Scoreboard("odd")
    assert scoreboard.reg_read(0, REG_ID) == ID_VALUE
    assert scoreboard.reg_read(0, REG_THRESH_INIT) == THRESH_RESET
    assert scoreboard.reg_read(0, REG_THRESH_LIMITS) == 16 | 1024 << 16
    assert scoreboard.reg_read(0, REG_BAND) == 512 | 1024 << 16
    assert scoreboard.reg_read(0, REG_PERIOD) == 14
    assert scoreboard.reg_read(0, REG_WAY_MASK_BASE + 4) == 0xFFF
    assert scoreboard.reg_read(0, REG_BUILD) == 3 | 12 << 4 | 6 << 9 | 32 << 14 | 4 << 21 | 13 << 26
    assert scoreboard.reg_read(0, REG_INIT_STATUS) is None


def test_refused_writes_change_nothing():
    scoreboard = Scoreboard("odd")
    assert scoreboard.reg_write(1, REG_THRESH_LIMITS, 300 | 200 << 16) is True
    assert scoreboard.reg_read(2, REG_THRESH_LIMITS) == 16 | 1024 << 16
    assert scoreboard.reg_write(3, REG_THRESH_LIMITS, 200 | 200 << 16) is False
    assert scoreboard.reg_write(4, REG_WAY_MASK_BASE + 8, 0) is True
    assert scoreboard.reg_read(5, REG_WAY_MASK_BASE + 8) == 0xFFF
    assert scoreboard.reg_write(6, REG_POLICY_MODE, 3) is True
    assert scoreboard.reg_write(7, REG_PERIOD, 3) is True
    assert scoreboard.reg_write(8, REG_ID, 0) is True
    assert scoreboard.reg_write(9, 0x0100, 0x30) is True
    assert scoreboard.reg_read_error(10, 0x0100) is False
    assert scoreboard.reg_read_error(11, 0x0198) is True
    assert scoreboard.reg_read_error(12, REG_BAND) is False
    assert scoreboard.reg_read_error(13, REG_BAND + 2) is True
    assert scoreboard.reg_write(14, REG_BAND, 600 | 500 << 16) is True
    assert scoreboard.reg_write(15, REG_WAY_MASK_BASE + 4 * 4, 0xF) is True
    assert scoreboard.reg_read(16, REG_WAY_MASK_BASE + 4 * 4) == 0
    assert scoreboard.reg_write(17, REG_WAY_MASK_BASE, 0xF000) is True
    assert scoreboard.reg_write(18, REG_WAY_MASK_BASE, 0xF00F) is False
    assert scoreboard.reg_read(19, REG_WAY_MASK_BASE) == 0x00F
    assert scoreboard.reg_write(20, REG_PART_MAP_BASE, 0x4) is True
    assert scoreboard.reg_write(21, REG_PART_MAP_BASE, 0x3) is False
    assert scoreboard.reg_write(22, REG_SLICE_STATUS_BASE, 0) is True
    assert scoreboard.reg_write(23, 0x1000, 0) is True
    assert scoreboard.reg_read_error(24, 0x101C) is True
    assert scoreboard.reg_read(25, 0x1000 + 32 * 5) == 0


def test_byte_strobes_merge():
    scoreboard = Scoreboard("odd")
    assert scoreboard.reg_write(1, REG_THRESH_LIMITS, 0xFFFF_0020, strb=0x1) is False
    assert scoreboard.reg_read(2, REG_THRESH_LIMITS) == 0x20 | 1024 << 16


def test_writes_take_effect_two_cycles_later():
    scoreboard = Scoreboard("odd")
    model = scoreboard.model
    scoreboard.reg_write(10, REG_POLICY_MODE, MODE_FORCE_OFF)
    scoreboard.reg_write(10, REG_IO_COST, 1)
    model.advance(11)
    assert model.config.mode == 0 and model.config.io_high == 0
    model.advance(12)
    assert model.config.mode == MODE_FORCE_OFF and model.config.io_high == 1


def test_partition_is_looked_up_at_acceptance():
    scoreboard = Scoreboard("odd")
    scoreboard.reg_write(10, REG_PART_MAP_BASE, 0x3 << 8)
    for cycle in (11, 12):
        scoreboard.issued(cycle, [0] * 32)
        scoreboard.ar_accepted(cycle, 0, 1, 0x1000, 0, 5, 1, 2)
    scoreboard.issued(13, [0] * 32)
    scoreboard.ar_accepted(13, 0, 1, 0x1000, 0, 5, 1, 0)
    parts = [request.part for request in scoreboard.responses[(0, 0, 1)]]
    assert parts == [0, 3]


def test_threshold_write_reaches_every_slice():
    scoreboard = Scoreboard("default")
    scoreboard.reg_write(10, REG_THRESH_INIT, 400)
    scoreboard.model.advance(12)
    assert all(scoreboard.expected_slice_status(index)["threshold"] == 400 for index in range(8))
    scoreboard.reg_write(13, REG_THRESH_LIMITS, 16 | 300 << 16)
    scoreboard.model.advance(15)
    assert scoreboard.expected_slice_status(0) == {"threshold": 300, "cs_on": True}


def test_status_shows_a_threshold_load_from_the_cycle_after_its_effect():
    scoreboard = Scoreboard("odd")
    scoreboard.init_seen = True

    # Access phase 10, effect in 12: a read set up in 12 shows the old value, one set up in 13 the new
    assert scoreboard.reg_write(10, REG_THRESH_INIT, 700) is False
    reads = [scoreboard.reg_read(access, REG_SLICE_STATUS_BASE + 8) & 0xFFFF for access in (12, 13, 14)]
    assert reads == [THRESH_RESET, THRESH_RESET, 700]


def test_status_readback_after_initialization():
    scoreboard = Scoreboard("odd")
    scoreboard.issued(5, [0] * 32)
    scoreboard.ar_accepted(5, 0, 1, 0x1000, 0, 5, 1, 0)
    scoreboard.reg_write(6, REG_THRESH_LIMITS, 16 | 100 << 16)
    assert scoreboard.reg_read(9, REG_INIT_STATUS) == 0x3 | 0x7 << 8
    assert scoreboard.reg_read(9, REG_SLICE_STATUS_BASE + 4) == 128 | 1 << 16 | 1 << 17
    assert scoreboard.reg_read(10, REG_SLICE_STATUS_BASE + 4) == 100 | 1 << 16 | 1 << 17
    assert scoreboard.reg_read(11, REG_SLICE_STATUS_BASE + 4 * 5) == 0


def test_counters_read_when_quiet():
    from model_stream import SyntheticDesign

    scoreboard = Scoreboard("odd")
    design = SyntheticDesign(scoreboard, build="odd", seed=2)
    end = design.run(ops_per_port=100)
    assert scoreboard.reg_read(end + 1, 0x1000) is None
    counts = scoreboard.expected_counters()
    quiet = end + 40
    assert scoreboard.reg_read(quiet, 0x1000) == counts["hits"][0]
    assert scoreboard.reg_read(quiet + 2, 0x1008) == counts["misses"][0]
    assert scoreboard.reg_read(quiet + 4, 0x100C) == 0
    assert scoreboard.reg_read(quiet + 6, 0x1018) == counts["occupancy"][0]
    assert sum(counts["occupancy"]) == sum(len(slice_model.data) for slice_model in scoreboard.model.slices)
    scoreboard.finish(quiet + 8)


def test_maintenance_registers():
    registers = RegisterFile("odd")
    assert registers.write(0x0100, 0x31) == (True, {})
    assert registers.write(0x0100, 0x11 | 4 << 8) == (True, {})
    assert registers.write(0x0100, 0x11 | 3 << 8) == (None, {})
    assert registers.write(0x0104, 0x1234_5678) == (False, {})
    assert registers.read(0x0104) == 0x1234_5640
    assert registers.write(0x0100, 0x01) == (True, {})
    assert registers.write(0x010C, 0x1234_5640) == (False, {})
    assert registers.write(0x0100, 0x01) == (None, {})
    assert registers.write(0x0110, 0xFFFF_FFFF) == (False, {})
    assert registers.read(0x0110) == 0xFFFF
    assert registers.read(0x0100) is None
    assert registers.read(0x0114) is None
    assert registers.write(0x0114, 0x2) == (False, {})
    assert not registers.read_error(0x0114)
