"""Victim choice, cost ageing and partition masks."""

from model_defs import OUT_HIT, OUT_MISS, OUT_REPLAY, OUT_SELF_FILL, SRC_FULL, SRC_MEM, lfsr_next, lfsr_start_way
from model_testkit import commit, fill, install, one_slice_model, read, write


def line_in_set(set_index, number, sets=16):
    return number * sets + set_index


def costs(model, set_index):
    return [way.cost for way in model.slices[0].sets[set_index]]


def test_invalid_ways_first_from_the_lfsr_start():
    model = one_slice_model()
    # Seed 0xACE1 starts at way 7, then 0x59C3 at 6, then 0xB387 at 4
    victims = []
    for number in range(3):
        decision = commit(model, read(line_in_set(0, number)), cycle=10 + number, mshr_index=number)
        assert decision.outcome == OUT_MISS and decision.src == SRC_MEM
        victims.append(decision.way)
    print(f"victims {victims}")
    assert victims == [7, 6, 4]
    assert model.slices[0].lfsr == lfsr_next(lfsr_next(lfsr_next(0xACE1)))


def test_all_at_cost_three_while_a_hit_raises_one():
    model = one_slice_model()
    for way in range(8):
        install(model, 0, 0, way, line_in_set(0, way), cost=2 if way == 2 else 3)

    # Raise way 2 to 3 with a hit
    decision = commit(model, read(line_in_set(0, 2)), cycle=5)
    assert decision.outcome == OUT_HIT and decision.way == 2
    assert costs(model, 0) == [3] * 8
    assert model.slices[0].lfsr == 0xACE1

    # Every eligible way drops by 3 and the start way wins
    decision = commit(model, read(line_in_set(0, 9)), cycle=6, mshr_index=0)
    assert decision.outcome == OUT_MISS and decision.decrement == 3
    assert decision.way == lfsr_start_way(0xACE1, 8) == 7
    assert costs(model, 0) == [0] * 8
    assert model.slices[0].sets[0][7].pending


def test_decrement_by_the_eligible_minimum():
    model = one_slice_model()
    start_costs = [3, 2, 3, 3, 3, 1, 2, 3]
    for way, cost in enumerate(start_costs):
        install(model, 0, 0, way, line_in_set(0, way), cost=cost)
    decision = commit(model, read(line_in_set(0, 9)), cycle=6, mshr_index=0)
    assert decision.way == 5 and decision.decrement == 1
    remaining = costs(model, 0)
    assert remaining[:5] == [2, 1, 2, 2, 2] and remaining[6:] == [1, 2]


def test_dirty_victim_goes_to_the_write_back_buffer():
    model = one_slice_model()
    for way in range(8):
        install(model, 0, 0, way, line_in_set(0, way), cost=1, dirty=way == 7, data=0x1234 + way)
    decision = commit(model, read(line_in_set(0, 9)), cycle=6, mshr_index=0)
    assert decision.way == 7 and decision.evict == 1
    entries = model.slices[0].write_backs[line_in_set(0, 7)]
    assert len(entries) == 1 and entries[0].data == 0x1234 + 7
    assert line_in_set(0, 7) not in model.slices[0].data


def test_shrunk_mask_keeps_lines_resident():
    model = one_slice_model(parts=2)
    model.set_config({"way_mask": (0, 0x0F)})
    model.set_config({"way_mask": (1, 0xF0)})
    for way in range(8):
        install(model, 0, 0, way, line_in_set(0, way), cost=2, part=way // 4)

    # Shrink partition 1 to ways 4 and 5
    model.set_config({"way_mask": (1, 0x30)})
    for way in (6, 7):
        decision = commit(model, read(line_in_set(0, way), part=1), cycle=10 + way)
        assert decision.outcome == OUT_HIT and decision.way == way
    assert costs(model, 0)[6:] == [3, 3]

    # A miss of partition 1 picks and ages only ways 4 and 5
    decision = commit(model, read(line_in_set(0, 12), part=1), cycle=20, mshr_index=0)
    assert decision.outcome == OUT_MISS and decision.way in (4, 5) and decision.decrement == 2
    assert costs(model, 0)[:4] == [2, 2, 2, 2] and costs(model, 0)[6:] == [3, 3]

    # Partition 0 lines still hit in their ways
    decision = commit(model, read(line_in_set(0, 1), part=1), cycle=21)
    assert decision.outcome == OUT_HIT and decision.way == 1


def test_no_eligible_way_replays_without_advancing():
    model = one_slice_model(parts=2)
    model.set_config({"way_mask": (1, 0x03)})
    commit(model, read(line_in_set(0, 20), part=1), cycle=1, mshr_index=0)
    commit(model, read(line_in_set(0, 21), part=1), cycle=2, mshr_index=1)
    lfsr = model.slices[0].lfsr
    decision = commit(model, read(line_in_set(0, 22), part=1), cycle=3, mshr_index=2)
    assert decision.outcome == OUT_REPLAY and decision.reason == "no eligible way"
    assert model.slices[0].lfsr == lfsr
    assert 2 not in model.slices[0].mshr_by_index


def test_lfsr_moves_only_on_allocation():
    model = one_slice_model()
    install(model, 0, 0, 0, line_in_set(0, 0), cost=1)
    commit(model, read(line_in_set(0, 0)), cycle=1)
    commit(model, write(line_in_set(0, 0), mask=0xFF, data=5), cycle=2)
    decision = commit(model, write(line_in_set(0, 0), mask=0x0F, data=5), cycle=3, mshr_index=0)
    assert decision.outcome == OUT_SELF_FILL
    assert model.slices[0].lfsr == 0xACE1
    decision = commit(model, write(line_in_set(1, 0), mask=(1 << 64) - 1, data=7), cycle=4, mshr_index=1)
    assert decision.outcome == OUT_MISS and decision.src == SRC_FULL
    assert model.slices[0].lfsr == lfsr_next(0xACE1)


def test_fill_sets_cost_from_history_and_keeps_partition():
    model = one_slice_model(parts=2)
    request = read(line_in_set(3, 1), part=1, snapshot=0)
    decision = commit(model, request, cycle=1, mshr_index=4)
    cost, high = fill(model, 0, 4, cycle=120, data=0xABCD, now=50)
    way = model.slices[0].sets[3][decision.way]
    # 50 issued instructions is below the threshold of 128, so the counter goes 1 -> 2
    assert high and cost == 2
    assert way.valid and way.cost == 2 and way.part == 1 and not way.dirty
    assert request.expect_data == 0xABCD and request.expect_err is False
