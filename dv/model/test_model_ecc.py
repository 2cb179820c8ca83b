"""SECDED codes, injected RAM errors and the error log in the model."""

import random

import pytest

from model_defs import LINE_ALL, OUT_HIT, OUT_MISS, OUT_REPLAY, OUT_SELF_FILL
from model_ecc import (
    CLEAN,
    CORRECTED,
    DATA_CODE,
    LOG_OVERFLOW,
    LOG_VALID,
    InjectionError,
    POISON_FLIP,
    SOURCE_DATA,
    SOURCE_TAG,
    UNCORRECTABLE,
    WB_OVERFLOW,
    WB_POISON,
    WB_RESP_ERR,
    WB_VALID,
    Secded,
    WriteBackError,
    WriteBackLog,
    tag_code,
)
from model_registers import REG_ERR_CORR_COUNT, REG_ERR_STATUS, REG_TAG_ERR_STATUS
from model_testkit import commit, fill, install, one_slice_model, read, write

SET = 5
WORD = (1 << 64) - 1


def line_of(model, tag, set_index=SET):
    return tag << model.build.set_bits | set_index


def test_data_bit_zero_has_column_seven_and_the_code_has_eight_check_bits():
    assert DATA_CODE.checks == 8
    assert DATA_CODE.columns[0] == 0b111
    assert DATA_CODE.encode(1) == 0b111
    assert all(bin(column).count("1") % 2 == 1 and bin(column).count("1") >= 3 for column in DATA_CODE.columns)
    assert len(set(DATA_CODE.columns)) == 64
    # 56 columns of weight 3 come first, then the lightest eight of weight 5
    assert bin(DATA_CODE.columns[55]).count("1") == 3 and DATA_CODE.columns[56] == 0b00011111


@pytest.mark.parametrize("set_bits,width,checks", [(4, 38, 7), (6, 36, 7), (11, 31, 7), (16, 26, 6)])
def test_tag_code_width_follows_the_set_count(set_bits, width, checks):
    code = tag_code(set_bits)
    assert (code.data_width, code.checks) == (width, checks)


@pytest.mark.parametrize("width", [26, 31, 38, 64])
def test_single_bits_are_corrected_and_pairs_detected(width):
    code = Secded(width)
    rng = random.Random(width)
    for _ in range(40):
        data = rng.getrandbits(width)
        stored = code.code(data)
        assert code.decode(stored) == (data, 0, CLEAN)
        first, second = rng.sample(range(code.width), 2)
        value, syndrome_one, status = code.decode(stored ^ 1 << first)
        assert (value, status) == (data, CORRECTED)
        _, syndrome_two, _ = code.decode(stored ^ 1 << second)
        value, syndrome, status = code.decode(stored ^ 1 << first ^ 1 << second)
        assert status == UNCORRECTABLE and syndrome == syndrome_one ^ syndrome_two


def test_poisoned_word_reads_as_syndrome_three():
    _, syndrome, status = DATA_CODE.decode(DATA_CODE.code(0x1234, POISON_FLIP))
    assert (syndrome, status) == (0x03, UNCORRECTABLE)


def resident(model, way=2, dirty=False, data=None, part=0, tag=0x41):
    line = line_of(model, tag)
    data = data if data is not None else random.Random(tag).getrandbits(512)
    install(model, 0, SET, way, line, dirty=dirty, part=part, data=data)
    return line, data


def test_single_data_error_is_corrected_and_counted_on_every_read():
    model = one_slice_model()
    line, data = resident(model)
    model.ecc.inject_data(0, SET, 2, 3, 1 << 17)
    for cycle in (10, 20):
        request = read(line)
        assert commit(model, request, cycle).outcome == OUT_HIT
        assert (request.expect_data, request.expect_err) == (data, False)
    log = model.ecc.expected_log()
    assert (log["err_corr_count"], log["err_uncorr_count"], log["irq_ecc"]) == (2, 0, 0)


def test_double_data_error_poisons_covering_reads_and_is_logged_once_per_read():
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 6, 1 << 3 | 1 << 70)
    covering = read(line, mask=0xFF << 48)
    other = read(line, mask=0xFF)
    commit(model, covering, 10)
    commit(model, other, 20)
    assert covering.expect_err and not other.expect_err
    log = model.ecc.expected_log()
    assert log["err_uncorr_count"] == 2 and log["err_status"] == 0b11
    assert log["err_first_loc"] == SET | 2 << 16 | 6 << 20
    assert log["err_first_synd"] == DATA_CODE.columns[3] ^ 1 << 6
    assert log["irq_ecc"] == 1 << 1


def test_whole_word_write_clears_the_error_and_partial_write_keeps_the_other_word():
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 1, 1 << 5 | 1 << 9)
    model.ecc.inject_data(0, SET, 2, 4, 1 << 60 | 1 << 61)
    commit(model, write(line, 0xFF << 8, 0), 10)
    assert model.ecc.expected_log()["err_uncorr_count"] == 0

    # The self-fill reads word 4 as uncorrectable but writes back word 0 only
    decision = commit(model, write(line, 0x0F, 0xAB), 20, mshr_index=3)
    assert decision.outcome == OUT_SELF_FILL
    fill(model, 0, 3, 30)
    assert model.ecc.data_flips[(0, SET, 2)] == {4: 1 << 60 | 1 << 61}
    request = read(line, mask=0xFF << 32)
    commit(model, request, 40)
    assert request.expect_err
    assert model.ecc.expected_log()["err_uncorr_count"] == 2


def test_dirty_victim_with_double_error_writes_the_word_back_poisoned():
    model = one_slice_model()
    model.config.way_mask[0] = 1 << 2
    line, _ = resident(model, dirty=True)
    model.ecc.inject_data(0, SET, 2, 7, 1 << 0 | 1 << 1)
    model.ecc.inject_data(0, SET, 2, 0, 1 << 64)
    decision = commit(model, read(line_of(model, 0x99)), 10, mshr_index=0)
    assert decision.outcome == OUT_MISS and decision.evict
    entry = model.slices[0].write_backs[line][0]
    assert entry.poison == 1 << 7
    log = model.ecc.expected_log()
    assert (log["err_corr_count"], log["err_uncorr_count"]) == (1, 1)
    assert not model.ecc.data_flips


def test_corrected_tag_replays_once_then_hits():
    model = one_slice_model()
    line, data = resident(model)
    model.ecc.inject_tag(0, SET, 2, 1 << 30)
    request = read(line)
    assert commit(model, request, 10).outcome == OUT_REPLAY
    assert commit(model, request, 16).outcome == OUT_HIT
    assert request.expect_data == data
    log = model.ecc.expected_log()
    assert (log["tag_corr_count"], log["tag_uncorr_count"], log["tag_err_status"], log["irq_ecc"]) == (1, 0, 0, 0)
    assert not model.ecc.replay_explained(0, request, 16)

    # Another op of the set may replay as one of the three commits after the handler, and never later
    other = read(line_of(model, 0x55))
    assert model.ecc.replay_explained(0, other, 16)
    model.ecc.note_commit(0)
    model.ecc.note_commit(0)
    assert model.ecc.replay_explained(0, other, 18)
    model.ecc.note_commit(0)
    assert not model.ecc.replay_explained(0, other, 19)


def test_no_op_replays_behind_a_dropped_way():
    model = one_slice_model()
    line, _ = resident(model, way=3)
    model.ecc.inject_tag(0, SET, 3, 1 << 4 | 1 << 9)
    assert "dropped" in commit(model, read(line), 10).reason
    assert not model.ecc.replay_explained(0, read(line_of(model, 0x55)), 11)


@pytest.mark.parametrize("dirty", [False, True])
def test_uncorrectable_tag_drops_the_way_and_its_occupancy(dirty):
    model = one_slice_model()
    line, _ = resident(model, way=6, dirty=dirty, part=0)
    other, _ = resident(model, way=1, tag=0x42)
    model.ecc.inject_tag(0, SET, 6, 1 << 0 | 1 << 33)
    model.ecc.inject_tag(0, SET, 1, 1 << 2)
    request = read(line)
    # The lower way is handled first, one way per replay
    assert "way 1" in commit(model, request, 10).reason
    assert "way 6" in commit(model, request, 15).reason
    assert commit(model, request, 20, mshr_index=0).outcome == OUT_MISS
    assert model.slices[0].occupancy[0] == 1
    assert line not in model.slices[0].write_backs
    log = model.ecc.expected_log()
    assert (log["tag_corr_count"], log["tag_uncorr_count"], log["tag_err_status"]) == (1, 1, 1)
    assert log["tag_first_loc"] == SET | 6 << 16 | int(dirty) << 28
    assert log["irq_ecc"] == 1 << 3


def test_two_slices_in_one_cycle_capture_the_lower_slice_and_overflow():
    model = one_slice_model()
    log = model.ecc.logs[SOURCE_DATA]
    from model_ecc import EccEvent

    log.report([EccEvent(5, 3, SOURCE_DATA, True, 1, 2, 4, 0x11), EccEvent(5, 1, SOURCE_DATA, True, 9, 2, 6, 0x22)])
    assert log.first.slice == 1 and log.overflow and log.uncorrectable == 2
    tag = model.ecc.logs[SOURCE_TAG]
    tag.report([EccEvent(5, 0, SOURCE_TAG, True, 1, 2, 0, 0x11)])
    assert tag.first.slice == 0 and not tag.overflow


def test_one_uncorrectable_word_does_not_overflow():
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 2, 3)
    model.ecc.inject_data(0, SET, 2, 5, 1)
    commit(model, read(line, mask=LINE_ALL), 10)
    log = model.ecc.expected_log()
    assert log["err_status"] == 1 and log["err_corr_count"] == 1


def test_register_writes_clear_the_log():
    from scoreboard import Scoreboard

    scoreboard = Scoreboard("min")
    model = scoreboard.model
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 2, 3)
    commit(model, read(line), 10)
    commit(model, read(line), 20)
    assert scoreboard.expected_error_log(30)["err_status"] == 0b11
    scoreboard.reg_write(40, 0x150, 0b01)
    assert scoreboard.expected_error_log(41)["err_status"] == 0b10
    scoreboard.reg_write(50, 0x144, 0)
    scoreboard.reg_write(60, 0x30, 1 << 1)
    log = scoreboard.expected_error_log(61)
    assert (log["err_uncorr_count"], log["irq_ecc"]) == (0, 0)


def test_op_behind_a_tag_fix_replays_without_handling_the_next_way():
    model = one_slice_model()
    line, _ = resident(model, way=2)
    other, _ = resident(model, way=4, tag=0x42)
    model.ecc.inject_tag(0, SET, 2, 1 << 1)
    model.ecc.inject_tag(0, SET, 4, 1 << 7)
    first, second = read(line), read(other)
    assert "way 2" in commit(model, first, 10).reason
    assert commit(model, second, 11).reason == "tag error met behind the last tag fix"
    assert model.ecc.expected_log()["tag_corr_count"] == 1
    assert "way 4" in commit(model, first, 30).reason
    assert model.ecc.handled_unseen(0, line, "corrected tag in way 4")
    assert commit(model, second, 31).outcome == OUT_HIT
    assert model.ecc.expected_log()["tag_corr_count"] == 2


def test_log_under_traffic_follows_the_register_delays():
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 5, 1 << 3 | 1 << 60)
    commit(model, read(line), 10)
    # Reported in cycle 14: the capture shows from setup 16 and the count from setup 17
    assert model.ecc.expected_log_at(15)["err_status"] == 0
    at_capture = model.ecc.expected_log_at(16)
    assert (at_capture["err_status"], at_capture["err_uncorr_count"], at_capture["irq_ecc"]) == (1, 0, 1 << 1)
    assert model.ecc.expected_log_at(17)["err_uncorr_count"] == 1
    assert model.ecc.expected_log()["err_uncorr_count"] == 1


def test_log_under_traffic_leaves_tag_fields_open_behind_a_deferred_error():
    model = one_slice_model()
    line, _ = resident(model, way=2)
    other, _ = resident(model, way=4, tag=0x42)
    model.ecc.inject_tag(0, SET, 2, 1 << 1)
    model.ecc.inject_tag(0, SET, 4, 1 << 7)
    commit(model, read(line), 10)
    assert commit(model, read(other), 11).reason == "tag error met behind the last tag fix"
    values = model.ecc.expected_log_at(20)
    assert values["tag_corr_count"] is None and values["err_corr_count"] == 0


def test_op_accepted_after_a_correction_was_found_is_not_behind_it():
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_tag(0, SET, 2, 1 << 30)
    commit(model, read(line), 10)
    model.ecc.note_commit(0)
    early, late = read(line_of(model, 0x55)), read(line_of(model, 0x56))
    early.accept_cycle, late.accept_cycle = 9, 12
    assert model.ecc.replay_explained(0, early, 13)
    assert not model.ecc.replay_explained(0, late, 13)


def test_write_back_log_takes_the_first_report_and_counts_the_rest():
    log = WriteBackLog()
    assert log.values() == {"wb_status": 0, "wb_addr": 0, "irq_write_back": 0}

    # A poisoned write-back alone
    log.add(WriteBackError(0, 0x40, True, False, b_cycle=180))
    log.settle()
    assert log.values() == {"wb_status": WB_VALID | WB_POISON, "wb_addr": 0x40 * 64, "irq_write_back": 1}

    # Error responses of two slices in one later cycle overflow
    log.add(WriteBackError(2, 0x81, False, True, b_cycle=260))
    log.add(WriteBackError(1, 0x82, False, True, b_cycle=260))
    log.settle()
    assert log.values()["wb_status"] == WB_VALID | WB_OVERFLOW | WB_POISON

    # Cleared with nothing near, the capture stays until the next one, which takes the lowest slice
    log.clear("valid", 300)
    log.clear("overflow", 300)
    assert log.values() == {"wb_status": WB_POISON, "wb_addr": 0x40 * 64, "irq_write_back": 1}
    log.add(WriteBackError(2, 0x81, False, True, b_cycle=360))
    log.add(WriteBackError(1, 0x82, True, True, b_cycle=360))
    log.settle()
    assert log.values()["wb_status"] == WB_VALID | WB_OVERFLOW | WB_POISON | WB_RESP_ERR
    assert log.values()["wb_addr"] == 0x82 * 64


@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_write_back_log_clear_takes_a_report_from_its_setup_phase_on(offset):
    # The clear acts in cycle 151, so its setup phase is in cycle 149
    log = WriteBackLog()
    log.add(WriteBackError(0, 0x40, False, True, b_cycle=99))
    log.add(WriteBackError(0, 0x41, True, False, b_cycle=149 + offset - 1))
    log.clear("valid", 151)
    log.settle()
    if offset < 0:
        assert log.values()["wb_status"] == WB_OVERFLOW | WB_RESP_ERR and log.values()["wb_addr"] == 0x40 * 64
    else:
        assert log.values()["wb_status"] == WB_VALID | WB_POISON and log.values()["wb_addr"] == 0x41 * 64


def test_write_back_log_interrupt_bit_stays_for_a_report_in_the_setup_phase():
    log = WriteBackLog()
    log.add(WriteBackError(0, 0x40, False, True, b_cycle=147))
    log.clear("irq", 151)
    assert log.values()["irq_write_back"] == 0
    log.add(WriteBackError(0, 0x41, False, True, b_cycle=158))
    log.clear("irq", 161)
    log.settle()
    assert log.values()["irq_write_back"] == 1

    # A clear that the model cannot place in time leaves the field open
    log.clear("irq", None)
    assert log.values()["irq_write_back"] is None
    log.clear("irq", 400)
    assert log.values()["irq_write_back"] == 0


@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_data_log_clear_takes_a_report_from_its_setup_phase_on(offset):
    # A read reports in the fourth cycle after its commit, and the write's setup phase is in cycle 39
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 6, 1 << 3 | 1 << 70)
    commit(model, read(line), 10)
    commit(model, read(line), 39 + offset - 4)
    model.ecc.register_write(REG_ERR_STATUS, LOG_VALID, 40)
    log = model.ecc.expected_log()
    assert log["err_uncorr_count"] == 2
    assert log["err_status"] == (LOG_OVERFLOW if offset < 0 else LOG_VALID)


@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_tag_log_clear_takes_a_report_from_its_setup_phase_on(offset):
    model = one_slice_model()
    first, _ = resident(model, way=2)
    second, _ = resident(model, way=4, tag=0x42)
    model.ecc.inject_tag(0, SET, 2, 1 << 0 | 1 << 9)
    assert "dropped" in commit(model, read(first), 10).reason
    model.ecc.inject_tag(0, SET, 4, 1 << 1 | 1 << 5)
    assert "dropped" in commit(model, read(second), 39 + offset - 1).reason
    model.ecc.register_write(REG_TAG_ERR_STATUS, LOG_VALID, 40)
    log = model.ecc.expected_log()
    status, way = (LOG_OVERFLOW, 2) if offset < 0 else (LOG_VALID, 4)
    assert (log["tag_uncorr_count"], log["tag_err_status"], log["tag_first_loc"] >> 16 & 0xF) == (2, status, way)


@pytest.mark.parametrize("offset,count", [(-2, 0), (-1, 1)])
def test_count_clear_keeps_an_increment_of_its_cycle(offset, count):
    # Counts change in the third cycle after a report, so one in the cycle before the setup phase meets the clear
    model = one_slice_model()
    line, _ = resident(model)
    model.ecc.inject_data(0, SET, 2, 3, 1 << 17)
    commit(model, read(line), 39 + offset - 4)
    model.ecc.register_write(REG_ERR_CORR_COUNT, 0, 40)
    assert model.ecc.expected_log()["err_corr_count"] == count


def test_state_changes_follow_the_table_of_the_specification():
    model = one_slice_model()
    slice_model = model.slices[0]
    lost, kept, marked = (line_of(model, tag) for tag in (0x41, 0x42, 0x43))
    install(model, 0, SET, 0, lost, dirty=True)
    install(model, 0, SET, 1, kept, dirty=True)
    install(model, 0, SET, 2, marked)

    # Valid cleared: the line misses and its occupancy stays
    model.ecc.inject_state(0, SET, 0, 1 << 8)
    assert commit(model, read(lost), 10, mshr_index=0).outcome == OUT_MISS
    assert slice_model.occupancy[0] == 3

    # Dirty cleared and set, pending set on a valid way that still hits, cost changed
    model.ecc.inject_state(0, SET, 1, 1 << 7)
    model.ecc.inject_state(0, SET, 2, 1 << 7 | 1 << 6 | 0x3 << 4)
    ways = slice_model.set_ways(kept)
    assert not ways[1].dirty and ways[2].dirty and ways[2].pending and ways[2].cost == 3
    assert commit(model, read(marked), 20).outcome == OUT_HIT

    # Changes the table does not cover are refused
    with pytest.raises(InjectionError):
        model.ecc.inject_state(0, SET, 5, 1 << 8)
    with pytest.raises(InjectionError):
        model.ecc.inject_state(0, SET, 1, 1)


def test_a_held_tag_bit_costs_one_correction_and_one_drop_per_line():
    model = one_slice_model()
    line, _ = resident(model, way=3, tag=0x51)
    other = line_of(model, 0x52)
    code = model.ecc.stored_tag(line)
    model.ecc.stick_tag_bit(0, SET, 3, 0, (code & 1) ^ 1)

    # The first op corrects the tag, and the next one after the write finds it wrong again and drops the way
    request = read(line)
    assert "corrected tag in way 3" in commit(model, request, 10).reason
    assert "uncorrectable tag in way 3" in commit(model, request, 20).reason
    assert commit(model, request, 30, mshr_index=0).outcome == OUT_MISS
    log = model.ecc.expected_log()
    assert (log["tag_corr_count"], log["tag_uncorr_count"]) == (1, 1)
    assert log["tag_first_synd"] == model.ecc.tag_code.columns[0]

    # A read of another line, with the bit released while it holds the wrong value, meets nothing more
    model.ecc.release_tag_bit(0, SET, 3)
    assert commit(model, read(other), 40, mshr_index=1).outcome == OUT_MISS
    assert model.ecc.expected_log()["tag_uncorr_count"] == 1
