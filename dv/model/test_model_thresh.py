"""Threshold controllers per partition, scope restarts and the status select."""

import pytest

from model_defs import LINE_ALL, MODE_FORCE_OFF, MODE_FORCE_ON, THRESH_RESET, hist_index
from model_registers import REG_SLICE_STATUS_BASE, REG_THRESH_INIT, REG_THRESH_SCOPE, REG_THRESH_SELECT
from model_testkit import commit, drop, fill, one_slice_model, read, write
from scoreboard import Scoreboard

SNAPSHOT = 1000
PERIOD_LOG2 = 4
PERIOD = 1 << PERIOD_LOG2


class Misses:
    """Core read misses from memory of chosen partitions through one slice, one commit per cycle."""

    def __init__(self, model):
        self.model = model
        self.next_line = 0x4000

    def miss(self, part, issued, cycle, line=None):
        if line is None:
            line = self.next_line
            self.next_line += 1
        drop(self.model, line)
        request = read(line, snapshot=SNAPSHOT, part=part)
        commit(self.model, request, cycle, mshr_index=0)
        return fill(self.model, 0, 0, cycle, now=(SNAPSHOT + issued) & 0xFFFF)

    def run(self, part, issued, count, first_cycle):
        for cycle in range(first_cycle, first_cycle + count):
            self.miss(part, issued, cycle)
        return first_cycle + count - 1


def controllers(model):
    return model.slices[0].cost.controllers


def state(controller):
    return (controller.threshold, controller.period_count, controller.high_count, controller.issued_sum,
            controller.old_avg, controller.cs_auto)


def partition_model(parts=4):
    model = one_slice_model(parts=parts)
    model.set_config({"period_log2": PERIOD_LOG2, "scope": 1})
    return model


def test_slice_scope_uses_controller_zero_only():
    model = one_slice_model(parts=4)
    model.set_config({"period_log2": PERIOD_LOG2})
    misses = Misses(model)

    # Fills of every partition count toward controller 0
    for part in range(4):
        misses.run(part, 10, PERIOD // 4, 100 + part * PERIOD)
    model.advance(200)
    units = controllers(model)
    assert units[0].period_ends == 1 and units[0].threshold == 136
    for unit in units[1:]:
        assert state(unit) == (THRESH_RESET, 0, 0, 0, 0, True) and unit.period_ends == 0


def test_partition_scope_counts_each_partition_apart():
    model = partition_model()
    misses = Misses(model)

    # Partition 1 trains with high-cost misses, partition 2 with low-cost ones
    misses.run(1, 10, PERIOD, 100)
    misses.run(2, 500, PERIOD // 2, 200)
    model.advance(300)
    units = controllers(model)
    assert units[1].threshold == 136 and units[1].period_ends == 1
    assert units[2].period_count == PERIOD // 2 and units[2].high_count == 0 and units[2].issued_sum == 500 * PERIOD // 2
    assert state(units[0]) == (THRESH_RESET, 0, 0, 0, 0, True)
    assert state(units[3]) == (THRESH_RESET, 0, 0, 0, 0, True)

    # A fill is classified against its own controller's live threshold
    model.set_config({"thresh_init": 200})
    units[1].threshold = 40
    assert misses.miss(1, 100, 400)[1] is False
    assert misses.miss(2, 100, 401)[1] is True


def test_cs_state_of_own_controller_chooses_the_cost():
    model = partition_model()
    misses = Misses(model)
    controllers(model)[2].cs_auto = False
    assert misses.miss(2, 10, 100) == (1, True)
    assert misses.miss(1, 10, 101) == (2, True)

    # A full-line write miss takes the counter as read only while its controller has CS on
    slice_model = model.slices[0]
    for part, expected in ((2, 1), (1, 3)):
        line = 0x9000 + part
        slice_model.cost.history[hist_index(line, 12)] = 3
        commit(model, write(line, LINE_ALL, 0, part=part), 200 + part, mshr_index=1)
        cost, high = slice_model.fill(slice_model.mshr_by_index[1], 200 + part)
        assert (cost, high) == (expected, None)


def test_partition_of_the_entry_not_of_a_merging_target():
    model = partition_model()
    line = 0x5000
    request = read(line, snapshot=SNAPSHOT, part=3)
    commit(model, request, 100, mshr_index=4)
    target = read(line, snapshot=SNAPSHOT, part=1)
    commit(model, target, 101)
    fill(model, 0, 4, 150, now=SNAPSHOT + 5)
    assert controllers(model)[3].period_count == 1
    assert controllers(model)[1].period_count == 0


def test_restart_in_the_effect_cycle():
    model = partition_model()
    model.set_config({"thresh_init": 300})
    misses = Misses(model)
    misses.run(1, 10, PERIOD, 100)
    model.advance(120)
    units = controllers(model)
    assert units[1].threshold == 308 and units[1].old_avg == 10
    units[1].cs_auto = False
    misses.run(1, 10, 3, 130)

    # The restart loads the THRESH_INIT value that the slices see in its effect cycle
    model.set_config({"thresh_init": 64})
    units[1].threshold = 500
    model.schedule(200, 1, model.set_config, {"scope": 1})

    # The fill of the effect cycle is classified against 64, with CS on, and starts the new period
    assert misses.miss(1, 100, 200) == (0, False)
    model.advance(201)
    assert units[1].threshold == 64 and units[1].old_avg == 0 and units[1].cs_auto is True
    assert (units[1].period_count, units[1].high_count, units[1].issued_sum) == (1, 0, 100)
    for unit in units[:1] + units[2:]:
        assert state(unit) == (64, 0, 0, 0, 0, True)


def test_restart_classifies_against_the_clamped_init_value():
    model = partition_model()
    model.set_config({"thresh_lo": 100, "thresh_hi": 1024})
    model.set_config({"thresh_init": 20})
    misses = Misses(model)
    model.schedule(300, 1, model.set_config, {"scope": 1})
    # Live threshold max(20, 100) = 100 in the effect cycle
    assert misses.miss(2, 99, 300)[1] is True
    assert misses.miss(2, 100, 301)[1] is False
    assert controllers(model)[2].threshold == 20


def test_restart_with_the_same_value_also_restarts():
    model = one_slice_model(parts=2)
    model.set_config({"period_log2": PERIOD_LOG2})
    misses = Misses(model)
    misses.run(0, 10, 5, 100)
    model.schedule(150, 1, model.set_config, {"scope": 0})
    model.advance(150)
    assert state(controllers(model)[0]) == (THRESH_RESET, 0, 0, 0, 0, True)
    # The history table is not touched
    assert model.slices[0].cost.history


@pytest.mark.parametrize("gap,dropped", [(0, None), (1, True), (2, True), (3, False), (4, False)])
def test_period_end_near_a_restart(gap, dropped):
    """A period end whose last miss committed in e - 1 or e - 2 is dropped."""
    model = partition_model()
    misses = Misses(model)
    restart = 500
    last = restart - gap
    units = controllers(model)
    if gap == 0:
        # The fill of the effect cycle is the first of the new period, so it never ends one
        misses.run(2, 10, PERIOD - 1, last - PERIOD + 1)
        model.schedule(restart, 1, model.set_config, {"scope": 1})
        misses.miss(2, 10, restart)
        model.advance(restart + 4)
        assert units[2].period_ends == 0 and units[2].period_count == 1
        return
    misses.run(2, 10, PERIOD, last - PERIOD + 1)
    model.schedule(restart, 1, model.set_config, {"scope": 1})
    model.advance(restart + 4)
    result = units[2].period_results[-1]
    assert result.commit_cycle == last and result.threshold == 136
    assert result.dropped is dropped

    # The step shows before the restart only when it took effect before it
    assert units[2].status_at(restart - 1)[0] == (136 if gap >= 3 else THRESH_RESET)
    assert units[2].status_at(restart + 1) == (THRESH_RESET, True)
    assert state(units[2]) == (THRESH_RESET, 0, 0, 0, 0, True)


def test_thresh_init_loads_every_controller_in_partition_scope():
    model = partition_model(parts=3)
    misses = Misses(model)
    misses.run(1, 10, PERIOD, 100)
    model.advance(200)
    model.set_config({"thresh_init": 500})
    assert [unit.threshold for unit in controllers(model)] == [500, 500, 500]
    assert controllers(model)[1].old_avg == 10


@pytest.mark.parametrize("delay,expected", [(0, 508), (1, 500), (2, 500), (3, 500)])
def test_thresh_init_against_a_period_end_of_one_controller(delay, expected):
    model = partition_model()
    misses = Misses(model)
    last = misses.run(3, 10, PERIOD, 100)
    if delay == 0:
        # A load in the commit cycle gives the live threshold that the step starts from
        model = partition_model()
        misses = Misses(model)
        model.schedule(115, 1, model.set_config, {"thresh_init": 500})
        last = misses.run(3, 10, PERIOD, 100)
        model.advance(last + 3)
        assert controllers(model)[3].threshold == expected
        assert controllers(model)[1].threshold == 500
        return
    model.schedule(last + delay, 1, model.set_config, {"thresh_init": 500})
    model.advance(last + 4)
    assert controllers(model)[3].threshold == expected
    assert controllers(model)[3].period_results[-1].threshold == 136
    assert controllers(model)[0].threshold == 500


def test_period_ends_of_two_controllers_in_adjacent_cycles():
    model = partition_model()
    misses = Misses(model)
    model.set_config({"band_lo": 1, "band_hi": 4})
    # Interleave two partitions so that their periods end on consecutive commits
    cycle = 100
    for index in range(PERIOD):
        misses.miss(1, 10, cycle)
        misses.miss(2, 500, cycle + 1)
        cycle += 2
    units = controllers(model)
    assert [result.commit_cycle for result in units[1].period_results] == [cycle - 2]
    assert [result.commit_cycle for result in units[2].period_results] == [cycle - 1]
    model.advance(cycle - 1)
    assert units[1].threshold == 128 and units[2].threshold == 128
    model.advance(cycle)
    assert units[1].threshold == 120 and units[2].threshold == 128
    model.advance(cycle + 1)
    assert units[1].threshold == 120 and units[2].threshold == 136
    assert state(units[0]) == (THRESH_RESET, 0, 0, 0, 0, True)


def test_limits_and_forced_modes_of_the_commit_cycle():
    model = partition_model()
    misses = Misses(model)
    line = 0x7000

    # A lower limit that takes effect in the commit cycle classifies the fill
    model.schedule(100, 1, model.set_config, {"thresh_lo": 200})
    assert misses.miss(1, 150, 100, line=line)[1] is True
    model.schedule(110, 1, model.set_config, {"thresh_lo": 16})
    assert misses.miss(1, 150, 109, line=line)[1] is True
    assert misses.miss(1, 150, 110, line=line)[1] is False

    # A forced mode that takes effect in the commit cycle chooses the cost
    cost_unit = model.slices[0].cost
    model.schedule(120, 1, model.set_config, {"mode": MODE_FORCE_OFF})
    assert misses.miss(1, 10, 119, line=0x7100)[0] == cost_unit.counter(0x7100) > 1
    assert misses.miss(1, 10, 120, line=0x7100)[0] == 1
    model.schedule(130, 1, model.set_config, {"mode": MODE_FORCE_ON})
    controllers(model)[1].cs_auto = False
    assert misses.miss(1, 10, 129, line=0x7100)[0] == 1
    assert misses.miss(1, 10, 130, line=0x7100)[0] == cost_unit.counter(0x7100) > 1


def test_one_partition_build_gives_the_same_in_both_scopes():
    results = []
    for scope in (0, 1):
        model = one_slice_model(parts=1)
        model.set_config({"period_log2": PERIOD_LOG2})
        model.schedule(50, 1, model.set_config, {"scope": scope})
        misses = Misses(model)
        seen = [misses.miss(0, 10 + 7 * (index % 5), 100 + index) for index in range(3 * PERIOD + 3)]
        model.advance(300)
        results.append((seen, [(r.threshold, r.cs_auto) for r in controllers(model)[0].period_results],
                        model.slices[0].status_at(300)))
    assert results[0] == results[1]


def test_select_is_refused_at_or_above_num_parts():
    scoreboard = Scoreboard("odd")
    assert scoreboard.reg_write(2, REG_THRESH_SELECT, 3) is False
    assert scoreboard.reg_read(4, REG_THRESH_SELECT) == 3
    assert scoreboard.reg_write(6, REG_THRESH_SELECT, 4) is True
    assert scoreboard.reg_write(8, REG_THRESH_SELECT, 0xF) is True
    assert scoreboard.reg_read(10, REG_THRESH_SELECT) == 3
    # Reserved bits are dropped before the check
    assert scoreboard.reg_write(12, REG_THRESH_SELECT, 0x12) is False
    assert scoreboard.reg_read(14, REG_THRESH_SELECT) == 2
    assert scoreboard.reg_write(16, REG_THRESH_SCOPE, 0xFFFF_FFFE) is False
    assert scoreboard.reg_read(18, REG_THRESH_SCOPE) == 0
    assert Scoreboard("min").reg_write(2, REG_THRESH_SELECT, 1) is True
    assert Scoreboard("default").reg_write(2, REG_THRESH_SELECT, 15) is False


def test_status_shows_the_selected_controller_from_a_plus_three():
    scoreboard = Scoreboard("odd")
    scoreboard.init_seen = True
    model = scoreboard.model
    for part, value in enumerate((100, 200, 300, 400)):
        model.slices[1].cost.controllers[part].threshold = value
        model.slices[1].cost.controllers[part].log_status(-1000)
    status = REG_SLICE_STATUS_BASE + 4

    # Slice scope shows controller 0 whatever the select
    assert scoreboard.reg_write(10, REG_THRESH_SELECT, 2) is False
    assert scoreboard.reg_read(20, status) & 0xFFFF == 100

    # A scope write restarts every controller, so give them values again after it
    assert scoreboard.reg_write(30, REG_THRESH_SCOPE, 1) is False
    scoreboard.model.advance(32)
    for part, value in enumerate((100, 200, 300, 400)):
        model.slices[1].cost.controllers[part].threshold = value
        model.slices[1].cost.controllers[part].log_status(33)
    assert scoreboard.reg_read(40, status) & 0xFFFF == 300

    # Access phase a = 50: the transfer right after shows the old choice, setup in a + 3 the new one
    assert scoreboard.reg_write(50, REG_THRESH_SELECT, 3) is False
    assert scoreboard.reg_read(52, status) & 0xFFFF == 300
    assert scoreboard.reg_read(53, status) & 0xFFFF == 300
    assert scoreboard.reg_read(54, status) & 0xFFFF == 400


def test_scope_write_restarts_status_in_its_effect_cycle():
    scoreboard = Scoreboard("odd")
    scoreboard.init_seen = True
    assert scoreboard.reg_write(10, REG_THRESH_INIT, 700) is False
    assert scoreboard.reg_write(20, REG_THRESH_INIT, 40) is False
    unit = scoreboard.model.slices[0].cost.controllers[0]
    scoreboard.model.advance(23)
    unit.threshold, unit.cs_auto = 900, False
    unit.log_status(23)
    assert scoreboard.reg_read(30, REG_SLICE_STATUS_BASE) == 900 | 1 << 17
    # Effect in cycle 42, so a read with its access phase in 44 (status registered in 42) shows it
    assert scoreboard.reg_write(40, REG_THRESH_SCOPE, 0) is False
    assert scoreboard.reg_read(43, REG_SLICE_STATUS_BASE) == 900 | 1 << 17
    assert scoreboard.reg_read(44, REG_SLICE_STATUS_BASE) == 40 | 1 << 16 | 1 << 17


def test_partition_is_taken_at_the_port_and_kept_through_a_map_write():
    from model_defs import OP_FILL, OP_READ, OUT_FILL, OUT_MISS, SRC_MEM, lfsr_start_way
    from model_registers import REG_PART_MAP_BASE
    from model_testkit import commit_fields

    scoreboard = Scoreboard("odd")
    scoreboard.reset(0)
    model = scoreboard.model
    line = 0x12345
    home = model.home(line)
    user = 5

    # Requester 5 is in partition 2 when its read is looked up, and moves to 3 while the miss is in flight
    scoreboard.issued(300, [0] * 32)
    assert scoreboard.reg_write(300, REG_PART_MAP_BASE, 2 << 4 * user) is False
    assert scoreboard.reg_write(310, REG_THRESH_SCOPE, 1) is False
    scoreboard.issued(400, [SNAPSHOT] * 32)
    scoreboard.ar_accepted(400, 0, 1, line << 6, 1, 5, 1, user)
    way = lfsr_start_way(model.slices[home].lfsr, model.build.ways)
    scoreboard.commit(404, home, **commit_fields(OP_READ, OUT_MISS, line, src=SRC_MEM, way=way, mshr=3))
    assert scoreboard.reg_write(405, REG_PART_MAP_BASE, 3 << 4 * user) is False
    scoreboard.mem_ar(408, home, 3, line << 6, 1, 5, 1)
    scoreboard.mem_r(450, home, 3, 0, 0, 0)
    scoreboard.issued(451, [SNAPSHOT + 40] * 32)
    scoreboard.mem_r(451, home, 3, 0, 0, 1)
    scoreboard.commit(455, home, **commit_fields(OP_FILL, OUT_FILL, line, src=SRC_MEM, way=way, mshr=3))
    scoreboard.r_beat(460, 0, 1, 0, 0, 0)
    scoreboard.r_beat(461, 0, 1, 0, 0, 1)
    scoreboard.finish(470)
    units = model.slices[home].cost.controllers
    assert (units[2].period_count, units[2].high_count, units[2].issued_sum) == (1, 1, 40)
    assert [unit.period_count for unit in units] == [0, 0, 1, 0]
    assert model.part_high_fills[2] == 1 and model.part_high_fills[3] == 0


def test_every_fill_kind_takes_the_cs_state_of_its_own_controller():
    model = partition_model()
    slice_model = model.slices[0]
    units = controllers(model)
    units[1].cs_auto = False
    model.set_config({"io_high": 1})

    # An I/O read miss trains the history but counts toward no period, and its cost follows its controller
    line = 0x6100
    commit(model, read(line, io=1, part=1), 100, mshr_index=2)
    assert fill(model, 0, 2, 150) == (1, True)
    assert slice_model.cost.counter(line) == 2
    assert units[1].period_count == 0 and units[1].high_count == 0

    # A stash keeps its own cost with CS off
    line = 0x6200
    commit(model, write(line, LINE_ALL, 0, io=1, part=1, stash=True, stash_cost=3), 160, mshr_index=3)
    assert slice_model.fill(slice_model.mshr_by_index[3], 161)[0] == 3

    # A self-fill takes nothing from a controller and keeps the way's cost and partition
    way = slice_model.set_ways(line)[slice_model.find_way(line)]
    commit(model, write(line, 0x1, 0xAB, part=2), 170, mshr_index=4)
    assert way.cost == 3 and way.part == 1
    slice_model.fill(slice_model.mshr_by_index[4], 180)
    assert way.cost == 3 and way.part == 1
    assert [unit.period_count for unit in units] == [0, 0, 0, 0]
    assert [unit.threshold for unit in units] == [THRESH_RESET] * 4
