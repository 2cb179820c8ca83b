"""Cost learning against the rules of the LACS paper, Section IV.

The cases follow "LACS: A Locality-Aware Cost-Sensitive Cache Replacement
Algorithm", Section IV (Table I steps D, E1, E2 and F, and optimizations 1
and 2), with the limits, clamping and timing of the interface specification.
"""

from model_defs import MODE_FORCE_OFF, MODE_FORCE_ON, hist_index
from model_testkit import commit, drop, fill, one_slice_model, read

SNAPSHOT = 1000


class Trainer:
    """Runs core read misses from memory through one slice."""

    def __init__(self, model):
        self.model = model
        self.next_line = 0x1000

    def miss(self, issued, cycle, line=None, io=0):
        if line is None:
            line = self.next_line
            self.next_line += 1
        drop(self.model, line)
        request = read(line, snapshot=SNAPSHOT, io=io)
        commit(self.model, request, cycle, mshr_index=0)
        return fill(self.model, 0, 0, cycle, now=(SNAPSHOT + issued) & 0xFFFF)

    def period(self, issued_values, first_cycle):
        cycle = first_cycle
        for issued in issued_values:
            self.miss(issued, cycle)
            cycle += 1
        return cycle - 1


def unit(model):
    return model.slices[0].cost


def test_history_counter_steps_and_saturates():
    model = one_slice_model()
    trainer = Trainer(model)
    line = 0x777
    index = hist_index(line, 12)

    # Steps E1 and F count a high-cost line up to 3
    results = [trainer.miss(50, 10 + number, line=line) for number in range(3)]
    assert results == [(2, True), (3, True), (3, True)]

    # Step E2 counts a low-cost line down to 0
    results = [trainer.miss(200, 20 + number, line=line) for number in range(4)]
    assert results == [(2, False), (1, False), (0, False), (0, False)]
    assert unit(model).history[index] == 0
    assert unit(model).high_count == 3 and unit(model).period_count == 7
    assert unit(model).issued_sum == 3 * 50 + 4 * 200


def test_threshold_is_strict_and_count_wraps():
    model = one_slice_model()
    trainer = Trainer(model)
    assert trainer.miss(128, 1)[1] is False
    assert trainer.miss(127, 2)[1] is True

    # Snapshot 0xFFF0 and current 0x0010 are 32 apart
    request = read(0x2000, snapshot=0xFFF0)
    commit(model, request, 3, mshr_index=1)
    cost, high = fill(model, 0, 1, 3, now=0x0010)
    assert high is True and unit(model).issued_sum == 128 + 127 + 32


def test_period_end_steps_up_two_cycles_later():
    model = one_slice_model()
    model.set_config({"period_log2": 4})
    trainer = Trainer(model)
    last = trainer.period([10] * 16, first_cycle=100)
    assert last == 115

    # The fill in the cycle between uses 128 and counts toward the new period
    assert trainer.miss(130, last + 1)[1] is False
    assert unit(model).threshold == 128
    assert trainer.miss(130, last + 2)[1] is True
    assert unit(model).threshold == 136
    assert unit(model).period_count == 2 and unit(model).high_count == 1
    assert unit(model).period_ends == 1


def test_period_end_steps_down_and_holds_inside_band():
    model = one_slice_model()
    model.set_config({"period_log2": 4, "band_lo": 2, "band_hi": 4})
    trainer = Trainer(model)
    last = trainer.period([10] * 16, first_cycle=100)
    model.advance(last + 2)
    assert unit(model).threshold == 120

    model.set_config({"band_lo": 0, "band_hi": 16})
    last = trainer.period([10] * 8 + [500] * 8, first_cycle=200)
    model.advance(last + 2)
    assert unit(model).threshold == 120

    # Each period end keeps its high-cost count, average, stored threshold and CS state
    results = [(result.high_count, result.average, result.threshold, result.cs_auto)
               for result in unit(model).period_results]
    assert results == [(16, 10, 120, False), (8, 255, 120, False)]


def test_step_is_clamped_to_the_limits():
    model = one_slice_model()
    model.set_config({"period_log2": 4, "thresh_lo": 16, "thresh_hi": 130})
    trainer = Trainer(model)
    last = trainer.period([10] * 16, first_cycle=100)
    model.advance(last + 2)
    assert unit(model).threshold == 130

    # A step below zero is clamped, it does not wrap
    model.set_config({"thresh_lo": 0, "thresh_hi": 1024, "thresh_init": 4, "band_lo": 0, "band_hi": 0})
    last = trainer.period([1] * 16, first_cycle=200)
    model.advance(last + 2)
    assert unit(model).threshold == 0


def test_period_end_inside_the_band_stores_the_live_threshold():
    # T below the lower limit, then above the upper one: each end stores the clamped value
    for init, lower, upper, wide, live in ((100, 300, 1024, (16, 1024), 300), (2000, 16, 1024, (16, 4000), 1024)):
        model = one_slice_model()
        model.set_config({"period_log2": 4, "band_lo": 0, "band_hi": 16, "thresh_init": init,
                          "thresh_lo": lower, "thresh_hi": upper})
        trainer = Trainer(model)
        last = trainer.period([10] * 16, first_cycle=100)
        model.advance(last + 1)
        assert unit(model).threshold == init
        model.advance(last + 2)
        assert unit(model).threshold == live
        model.set_config({"thresh_lo": wide[0], "thresh_hi": wide[1]})
        assert model.slices[0].status_at(last + 3)[0] == live


def test_live_threshold_follows_limit_writes_at_once():
    model = one_slice_model()
    trainer = Trainer(model)
    model.set_config({"thresh_lo": 200, "thresh_hi": 300})
    assert trainer.miss(150, 1)[1] is True
    assert unit(model).threshold == 128
    model.set_config({"thresh_lo": 16, "thresh_hi": 100})
    assert trainer.miss(110, 2)[1] is False


def test_cs_turns_off_on_a_jump_and_back_on():
    model = one_slice_model()
    model.set_config({"period_log2": 4})
    trainer = Trainer(model)
    line = 0x3333

    # Average 100 against the reset average 0 turns CS off
    last = trainer.period([100] * 16, first_cycle=100)
    model.advance(last + 2)
    assert unit(model).cs_auto is False and unit(model).old_avg == 100
    cost, high = trainer.miss(10, last + 3, line=line)
    assert high and cost == 1
    assert unit(model).history[hist_index(line, 12)] == 2

    # The rest of the second period brings its average back to 100, so CS turns on
    last = trainer.period([106] * 15, first_cycle=last + 4)
    model.advance(last + 2)
    assert unit(model).cs_auto is True
    assert trainer.miss(10, last + 3, line=line) == (3, True)


def test_forced_modes_override_and_learning_continues():
    model = one_slice_model()
    trainer = Trainer(model)
    line = 0x4444
    model.set_config({"mode": MODE_FORCE_OFF})
    assert trainer.miss(10, 1, line=line) == (1, True)
    assert trainer.miss(10, 2, line=line) == (1, True)
    model.set_config({"mode": MODE_FORCE_ON})
    unit(model).cs_auto = False
    assert trainer.miss(200, 3, line=line) == (2, False)


def test_io_misses_use_the_register_class():
    model = one_slice_model()
    trainer = Trainer(model)
    line = 0x5555
    model.set_config({"io_high": 1})
    assert trainer.miss(5000, 1, line=line, io=1) == (2, True)
    model.set_config({"io_high": 0})
    assert trainer.miss(1, 2, line=line, io=1) == (1, False)
    assert unit(model).period_count == 0 and unit(model).issued_sum == 0


def test_threshold_write_wins_over_a_period_end_in_the_same_cycle():
    model = one_slice_model()
    model.set_config({"period_log2": 4})
    trainer = Trainer(model)
    last = trainer.period([10] * 16, first_cycle=100)
    model.schedule(last + 2, 1, model.set_config, {"thresh_init": 500})
    model.advance(last + 2)
    assert unit(model).threshold == 500


def test_threshold_write_right_after_a_period_end_replaces_the_step():
    model = one_slice_model()
    model.set_config({"period_log2": 4})
    trainer = Trainer(model)
    last = trainer.period([10] * 16, first_cycle=100)
    model.schedule(last + 1, 1, model.set_config, {"thresh_init": 300})
    model.advance(last + 3)
    assert unit(model).threshold == 300


def test_period_end_uses_the_settings_of_its_commit_cycle():
    model = one_slice_model()
    model.set_config({"period_log2": 4})
    trainer = Trainer(model)
    last = trainer.period([10] * 15, first_cycle=100)

    # A threshold load in the commit cycle is the base of the step, a band change a cycle later is not used
    model.schedule(last + 1, 1, model.set_config, {"thresh_init": 200})
    model.schedule(last + 2, 1, model.set_config, {"band_lo": 0, "band_hi": 0})
    trainer.miss(10, last + 1)
    model.advance(last + 3)
    assert unit(model).threshold == 208



def test_line_lives_count_set_allocations_per_requester():
    model = one_slice_model()
    lines = model.lines
    stall, cover = 3, 4
    set_lines = [0x100 + 16 * number for number in range(10)]

    # Fill one set with a high-cost line of one core and seven low-cost lines of another
    for mshr_index, line in enumerate(set_lines[:8]):
        core = stall if mshr_index == 0 else cover
        commit(model, read(line, requester=core, snapshot=SNAPSHOT), 10 + mshr_index, mshr_index=mshr_index)
    assert fill(model, 0, 0, 20, now=SNAPSHOT) == (2, True)
    for mshr_index in range(1, 8):
        assert fill(model, 0, mshr_index, 20 + mshr_index, now=SNAPSHOT + 500) == (0, False)
    commit(model, read(set_lines[0], requester=stall), 30)
    assert lines.hits[stall] == 1 and lines.misses[stall] == 1 and model.resident(cover) == 7

    # Two more misses take cost-0 ways, one and two allocations after those lines were filled
    commit(model, read(set_lines[8], requester=cover, snapshot=SNAPSHOT), 40, mshr_index=8)
    commit(model, read(set_lines[9], requester=cover, snapshot=SNAPSHOT), 41, mshr_index=9)
    assert lines.lives[(cover, True)] == [1, 2]
    assert lines.lives[(stall, True)] == []
    assert lines.mean_life([cover]) == 1.5
    assert lines.hit_rate(stall) == 0.5
    assert lines.hit_rate(cover) == 0.0
    assert lines.mean_issued(stall) == 0 and lines.mean_issued(cover) == 500
