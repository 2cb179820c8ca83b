"""Cost weighted by downstream queue depth."""

import pytest

from model_defs import LFSR_SEED_BASE, OP_FILL, OP_READ, OUT_FILL, OUT_MISS, SRC_MEM, lfsr_next, lfsr_start_way
from model_registers import REG_PART_CNT_BASE, REG_QDEPTH_WEIGHT, REG_SLICE_STATUS_BASE, STATUS_IN_FLIGHT_SHIFT
from model_testkit import commit, commit_fields, fill, one_slice_model, read
from scoreboard import Scoreboard, ScoreboardError

SNAPSHOT = 1000
HCF_LOW = REG_PART_CNT_BASE + 0x10


def trained_miss(model, line, issued, depth, weight, cycle, mshr_index=0, io=0, part=0):
    commit(model, read(line, snapshot=SNAPSHOT, io=io, part=part), cycle, mshr_index=mshr_index)
    return fill(model, 0, mshr_index, cycle + 1, now=(SNAPSHOT + issued) & 0xFFFF, depth=depth, weight=weight)


def controller(model, index=0):
    return model.slices[0].cost.controllers[index]


def test_weighted_delta_classifies_and_raw_delta_is_summed():
    model = one_slice_model()

    # Raw 300 is low cost, 300 - 3 * 60 = 120 is high cost
    assert trained_miss(model, 0x100, 300, 3, 60, 10)[1] is True

    # Weighted delta equal to the threshold is low cost, one below is high cost
    assert trained_miss(model, 0x101, 128 + 4 * 25, 4, 25, 20)[1] is False
    assert trained_miss(model, 0x102, 127 + 4 * 25, 4, 25, 30)[1] is True

    # A discount larger than the delta saturates at zero
    assert trained_miss(model, 0x103, 40, 79, 255, 40)[1] is True
    assert controller(model).issued_sum == 300 + 228 + 227 + 40
    assert controller(model).high_count == 3 and controller(model).period_count == 4


def test_weight_zero_and_depth_zero_leave_the_raw_rule():
    model = one_slice_model()
    assert trained_miss(model, 0x200, 128, 80, 0, 10)[1] is False
    assert trained_miss(model, 0x201, 127, 0, 255, 20)[1] is True
    assert trained_miss(model, 0x202, 128, 0, 255, 30)[1] is False


def test_weighted_delta_of_a_wrapped_count():
    model = one_slice_model()
    commit(model, read(0x300, snapshot=0xFFF0), 10, mshr_index=0)

    # (0x0110 - 0xFFF0) mod 2^16 = 288, less 2 * 81 gives 126
    assert fill(model, 0, 0, 11, now=0x0110, depth=2, weight=81)[1] is True
    assert controller(model).issued_sum == 288


def test_io_misses_keep_their_fixed_class():
    model = one_slice_model()
    model.set_config({"io_high": 0})
    assert trained_miss(model, 0x400, 0, 10, 255, 10, io=1)[1] is False
    assert controller(model).period_count == 0


def test_partition_scope_feeds_the_fill_controller():
    model = one_slice_model(parts=2)
    model.set_config({"scope": 1})
    assert trained_miss(model, 0x500, 200, 2, 50, 10, part=1)[1] is True
    assert trained_miss(model, 0x501, 200, 2, 30, 20, part=0)[1] is False
    assert controller(model, 1).high_count == 1 and controller(model, 1).issued_sum == 200
    assert controller(model, 0).high_count == 0 and controller(model, 0).issued_sum == 200


LINES = [0x4C5 + index for index in range(4)]


def victim_ways(count):
    """Ways that the first misses into empty sets take, from the LFSR of slice 0."""
    ways = []
    lfsr = LFSR_SEED_BASE
    for _ in range(count):
        ways.append(lfsr_start_way(lfsr, 8))
        lfsr = lfsr_next(lfsr)
    return ways


class Port:
    """Drives the min build's single slice through the scoreboard, one read miss per MSHR."""

    def __init__(self, strays=False):
        self.scoreboard = Scoreboard("min")
        self.scoreboard.expect_strays = strays
        self.seq = 0

    def misses(self, count):
        """Read misses of the first ``count`` lines in MSHRs 0 up, accepted from cycle 1 and committed from 5."""
        for index in range(count):
            self.scoreboard.issued(1 + index, [SNAPSHOT] * 32)
            self.scoreboard.ar_accepted(1 + index, 0, index, LINES[index] << 6, 1, 5, 1, 0)
        self.ways = victim_ways(count)
        for index in range(count):
            self.scoreboard.commit(5 + index, 0, **commit_fields(OP_READ, OUT_MISS, LINES[index], seq=index,
                                                                 src=SRC_MEM, way=self.ways[index], mshr=index))

    def ar(self, cycle, mshr, line):
        self.scoreboard.mem_ar(cycle, 0, mshr, line << 6, 1, 5, 1, cache=0b0011)

    def beats(self, cycle, mshr, issued=0):
        self.scoreboard.issued(cycle + 1, [SNAPSHOT + issued] * 32)
        self.scoreboard.mem_r(cycle, 0, mshr, 0, 0, 0)
        self.scoreboard.mem_r(cycle + 1, 0, mshr, 0, 0, 1)

    def settle(self):
        """Process every event given so far, with the requests still unanswered."""
        self.scoreboard._flush()

    def mshr(self, index):
        return self.scoreboard.model.slices[0].mshr_by_index[index]


def test_depth_counts_reads_in_flight_and_those_ending_in_the_cycle():
    port = Port()
    port.misses(4)
    port.ar(10, 0, LINES[0])
    port.ar(11, 1, LINES[1])

    # The last beat of MSHR 0 lands in the cycle of the third AR, which still counts it
    port.beats(12, 0)
    port.ar(13, 2, LINES[2])
    port.ar(14, 3, LINES[3])
    port.settle()
    assert [port.mshr(index).depth for index in range(4)] == [0, 1, 2, 2]


def test_dropped_responses_change_no_depth():
    port = Port(strays=True)
    port.misses(3)

    # An R before the AR handshake, in the cycle of the handshake, and a third beat
    port.scoreboard.mem_r(9, 0, 0, 0, 0, 1)
    port.ar(10, 0, LINES[0])
    port.scoreboard.mem_r(10, 0, 0, 0, 0, 1)
    port.beats(11, 0)
    port.scoreboard.mem_r(13, 0, 0, 0, 0, 1)
    port.ar(14, 1, LINES[1])
    port.scoreboard.mem_r(14, 0, 2, 0, 0, 1)
    port.ar(15, 2, LINES[2])
    port.settle()
    assert [port.mshr(index).depth for index in (1, 2)] == [0, 1]


def test_write_back_in_flight_counts_before_its_data_and_a_b_before_the_data_is_dropped():
    port = Port(strays=True)
    port.misses(2)
    model = port.scoreboard.model.slices[0]
    model._evict(0x777, [0, 0], 3)
    port.scoreboard.mem_aw(7, 0, 9, 0x777 << 6, 1, 5, 1, cache=0b0011)

    # The B before the second W beat is dropped, so the write still counts
    port.scoreboard.mem_b(8, 0, 9, 0)
    port.ar(9, 0, LINES[0])
    port.scoreboard.mem_w(10, 0, 0, 0xFFFFFFFF, 0)
    port.scoreboard.mem_w(11, 0, 0, 0xFFFFFFFF, 1)
    port.scoreboard.mem_b(12, 0, 9, 0)
    port.ar(12, 1, LINES[1])
    port.settle()
    assert port.mshr(0).depth == 1
    assert port.mshr(1).depth == 2
    assert model.in_flight.count(13) == 2


def test_weight_in_force_at_the_last_beat_and_hcf_readback():
    port = Port()
    scoreboard = port.scoreboard
    scoreboard.init_seen = True
    trace = scoreboard.model.fill_trace = []
    port.misses(2)
    port.ar(10, 0, LINES[0])
    port.ar(11, 1, LINES[1])

    # Access phase in 98 puts the weight in force from 100, the cycle of the last beat of MSHR 1
    assert scoreboard.reg_write(98, REG_QDEPTH_WEIGHT, 200) is False
    port.beats(98, 0, issued=300)
    port.beats(99, 1, issued=300)
    scoreboard.commit(103, 0, **commit_fields(OP_FILL, OUT_FILL, LINES[0], src=SRC_MEM, way=port.ways[0], mshr=0))
    scoreboard.commit(104, 0, **commit_fields(OP_FILL, OUT_FILL, LINES[1], src=SRC_MEM, way=port.ways[1], mshr=1))
    assert scoreboard.reg_read_value(130, HCF_LOW) == 1
    assert scoreboard.reg_read_value(131, REG_QDEPTH_WEIGHT) == 200
    assert [(note.depth, note.weight, note.high) for note in trace] == [(0, 0, False), (1, 200, True)]
    port.settle()


def test_slice_status_shows_the_count_two_cycles_before_the_access_phase():
    port = Port()
    scoreboard = port.scoreboard
    scoreboard.init_seen = True
    port.misses(2)
    port.ar(10, 0, LINES[0])
    port.ar(11, 1, LINES[1])
    values = [scoreboard.reg_read_value(cycle, REG_SLICE_STATUS_BASE) >> STATUS_IN_FLIGHT_SHIFT
              for cycle in (12, 13, 14)]
    assert values == [0, 1, 2]
    port.beats(20, 0)
    values = [scoreboard.reg_read_value(cycle, REG_SLICE_STATUS_BASE) >> STATUS_IN_FLIGHT_SHIFT
              for cycle in (23, 24)]
    assert values == [2, 1]


def test_depth_from_a_read_issued_twice_is_an_error():
    port = Port()
    port.misses(1)
    port.ar(10, 0, LINES[0])
    port.ar(11, 0, LINES[0])
    with pytest.raises(ScoreboardError, match="memory read with no miss waiting"):
        port.settle()
