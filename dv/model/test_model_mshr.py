"""Miss entries, merges, self-fills and the write-back window."""

from model_defs import (
    LINE_ALL,
    OUT_HIT,
    OUT_MERGE,
    OUT_MISS,
    OUT_REPLAY,
    OUT_SELF_FILL,
    SRC_FULL,
    SRC_MEM,
    SRC_SELF,
    SRC_WBUF,
    byte_mask_bits,
)
from model_testkit import commit, fill, install, one_slice_model, read, write

MEMORY = int.from_bytes(bytes(range(64)), "little")
WORD0 = 0xFF
WORD5 = 0xFF << 40


def merged(base, mask, data):
    bits = byte_mask_bits(mask)
    return (base & ~bits) | (data & bits)


def test_four_read_targets_then_replay():
    model = one_slice_model()
    line = 0x40
    reads = [read(line, mask=WORD0) for _ in range(5)]
    assert commit(model, reads[0], 1, mshr_index=3).outcome == OUT_MISS
    for number in range(1, 4):
        decision = commit(model, reads[number], 1 + number)
        assert decision.outcome == OUT_MERGE and decision.mshr.index == 3

    # Writes still merge while four reads wait
    assert commit(model, write(line, WORD5, 0xAB << 40), 5).outcome == OUT_MERGE
    decision = commit(model, reads[4], 6)
    assert decision.outcome == OUT_REPLAY and decision.reason == "fifth read target"

    # A later write to the line waits behind the replayed read
    late = write(line, WORD0, 0x5A)
    decision = commit(model, late, 7)
    assert decision.outcome == OUT_REPLAY and decision.reason.startswith("line order")
    fill(model, 0, 3, 200, data=MEMORY, now=500)
    assert [request.expect_data for request in reads[:4]] == [merged(MEMORY, WORD5, 0xAB << 40)] * 4
    assert not reads[4].answered
    assert commit(model, late, 201).outcome == OUT_REPLAY
    assert commit(model, reads[4], 202).outcome == OUT_HIT
    assert reads[4].expect_data == merged(MEMORY, WORD5, 0xAB << 40)


def test_write_target_count_leaves_four_reads():
    model = one_slice_model()
    line = 0x45
    assert commit(model, write(line, WORD0, 0x1), 1, mshr_index=0).outcome == OUT_MISS
    reads = [read(line) for _ in range(5)]
    for number in range(4):
        assert commit(model, reads[number], 2 + number).outcome == OUT_MERGE
    decision = commit(model, reads[4], 6)
    assert decision.outcome == OUT_REPLAY and decision.reason == "fifth read target"


def test_read_targets_see_every_merge_before_the_fill():
    model = one_slice_model()
    line = 0x41
    first = read(line)
    commit(model, first, 1, mshr_index=0)
    commit(model, write(line, WORD0, 0x11), 2)
    middle = read(line)
    commit(model, middle, 3)
    commit(model, write(line, WORD5, 0x22 << 40), 4)
    fill(model, 0, 0, 100, data=MEMORY)
    final = merged(merged(MEMORY, WORD0, 0x11), WORD5, 0x22 << 40)
    assert first.expect_data == final and middle.expect_data == final
    assert first.own_view == MEMORY and middle.own_view == merged(MEMORY, WORD0, 0x11)
    assert model.slices[0].data[line][0] == final
    way = model.slices[0].set_ways(line)
    assert any(entry.valid and entry.line == line and entry.dirty for entry in way)

    # A write after the fill is not seen by the targets
    assert commit(model, write(line, WORD0, 0x33), 101).outcome == OUT_HIT
    assert first.expect_data == final


def test_read_target_error_uses_the_filled_line():
    model = one_slice_model()
    line = 0x46
    target = read(line, mask=WORD0)
    commit(model, target, 1, mshr_index=0)
    commit(model, write(line, WORD0, 0x77), 2)
    fill(model, 0, 0, 100, data=MEMORY, error_beats=(0,))
    assert target.expect_err is False and target.own_view == MEMORY


def test_full_line_write_needs_no_fetch():
    model = one_slice_model()
    line = 0x42
    decision = commit(model, write(line, LINE_ALL, MEMORY), 1, mshr_index=1)
    assert decision.outcome == OUT_MISS and decision.src == SRC_FULL
    later = read(line, mask=WORD5)
    assert commit(model, later, 2).outcome == OUT_MERGE
    model.advance(10)
    model.slices[0].fill(model.slices[0].mshr_by_index[1], 10)
    assert later.expect_data == MEMORY


def test_write_miss_from_memory_is_dirty_and_keeps_counter():
    model = one_slice_model()
    line = 0x43
    commit(model, write(line, WORD0, 0x5A), 1, mshr_index=2)
    cost, high = fill(model, 0, 2, 100, data=MEMORY)
    assert high is None and cost == 1
    assert model.slices[0].cost.history == {}
    assert model.slices[0].data[line][0] == merged(MEMORY, WORD0, 0x5A)


def test_partial_word_write_hit_self_fills():
    model = one_slice_model(parts=2)
    line = 0x10
    install(model, 0, 0, 3, line, cost=1, part=1, data=MEMORY)
    request = write(line, 0x0F, 0xDDCCBBAA)
    decision = commit(model, request, 1, mshr_index=5)
    assert decision.outcome == OUT_SELF_FILL and decision.src == SRC_SELF and decision.way == 3
    assert request.answered
    way = model.slices[0].sets[0][3]
    assert way.valid and way.pending and way.cost == 2

    # Another write and a read merge into the self-fill
    assert commit(model, write(line, WORD5, 0x77 << 40), 2).outcome == OUT_MERGE
    target = read(line)
    assert commit(model, target, 3).outcome == OUT_MERGE
    model.advance(9)
    model.slices[0].fill(model.slices[0].mshr_by_index[5], 9)
    expected = merged(merged(MEMORY, 0x0F, 0xDDCCBBAA), WORD5, 0x77 << 40)
    assert target.expect_data == expected
    assert way.cost == 2 and way.part == 1 and way.dirty and not way.pending
    assert model.slices[0].lfsr == 0xACE1


def test_whole_word_write_hit():
    model = one_slice_model()
    line = 0x11
    install(model, 0, 1, 0, line, cost=3, data=MEMORY)
    decision = commit(model, write(line, WORD0 | WORD5, 0x99 << 40 | 0x88), 1)
    assert decision.outcome == OUT_HIT
    assert model.slices[0].data[line][0] == merged(MEMORY, WORD0 | WORD5, 0x99 << 40 | 0x88)
    assert model.slices[0].sets[1][0].dirty and model.slices[0].sets[1][0].cost == 3


def test_write_back_window():
    model = one_slice_model(ways=8)
    evicted = 0x20
    for way in range(8):
        install(model, 0, 0, way, 0x20 + 16 * way, cost=0, dirty=True, data=way + 1)
    # Seed start way is 7, so make way 0 the only cost-0 way holding the line to evict
    for way in range(1, 8):
        model.slices[0].sets[0][way].cost = 1
    decision = commit(model, read(0x400), 10, mshr_index=0)
    assert decision.way == 0 and decision.evict == 1
    entry = model.slices[0].write_backs[evicted][0]

    # A miss in the eviction's own cycle reads memory
    slice_model = model.slices[0]
    assert slice_model.matching_write_back(evicted, 10) is None
    assert slice_model.matching_write_back(evicted, 11) is entry
    entry.b_cycle = 30
    assert slice_model.matching_write_back(evicted, 31) is entry
    assert slice_model.matching_write_back(evicted, 32) is None


def test_miss_takes_the_newest_write_back():
    model = one_slice_model(ways=8)
    slice_model = model.slices[0]
    line = 0x30
    slice_model._evict(line, [0x111, 0], 5)
    slice_model._evict(line, [0x222, 0], 8)
    decision = commit(model, read(line), 9, mshr_index=1)
    assert decision.outcome == OUT_MISS and decision.src == SRC_WBUF
    model.advance(12)
    slice_model.fill(slice_model.mshr_by_index[1], 12)
    assert slice_model.data[line][0] == 0x222
    # The buffer fill only reads the history counter
    assert slice_model.cost.history == {}


def test_memory_error_poisons_its_beat():
    model = one_slice_model()
    line = 0x44
    low = read(line, mask=WORD0)
    high = read(line, mask=WORD5)
    commit(model, low, 1, mshr_index=0)
    commit(model, high, 2)
    commit(model, write(line, 0xFF << 48, 0x66 << 48), 3)
    fill(model, 0, 0, 100, data=MEMORY, error_beats=(1,))
    assert low.expect_err is False and high.expect_err is True
    assert model.slices[0].data[line][1] == 0xB0

    # Evict it dirty and check the entry keeps the poison
    slice_model = model.slices[0]
    for way in slice_model.set_ways(line):
        if way.line == line:
            way.cost = 0
    for number in range(1, 9):
        commit(model, read(line + 16 * number), 100 + number, mshr_index=number)
        fill(model, 0, number, 200 + number, data=0)
        if line in slice_model.write_backs:
            break
    entry = slice_model.write_backs[line][0]
    assert entry.poison == 0xB0


def test_miss_after_write_back_window_reads_memory():
    model = one_slice_model()
    slice_model = model.slices[0]
    slice_model._evict(0x50, [0x1, 0], 3)
    slice_model.write_backs[0x50][0].b_cycle = 4
    decision = commit(model, read(0x50), 6, mshr_index=0)
    assert decision.src == SRC_MEM
    assert 0x50 not in slice_model.write_backs


def test_empty_strobe_write_miss_allocates_and_fetches():
    model = one_slice_model()
    line = 0x47
    request = write(line, 0, 0)
    decision = commit(model, request, 1, mshr_index=4)
    assert decision.outcome == OUT_MISS and decision.src == SRC_MEM and request.answered
    assert model.slices[0].lfsr != 0xACE1
    fill(model, 0, 4, 60, data=MEMORY)
    assert model.slices[0].data[line][0] == MEMORY
    assert any(way.valid and way.line == line and way.dirty for way in model.slices[0].set_ways(line))


def test_empty_strobe_write_hit_raises_cost_and_dirties():
    model = one_slice_model()
    line = 0x12
    install(model, 0, 2, 4, line, cost=1, data=MEMORY)
    decision = commit(model, write(line, 0, 0), 1)
    assert decision.outcome == OUT_HIT and decision.way == 4
    way = model.slices[0].sets[2][4]
    assert way.dirty and way.cost == 2 and not way.pending
    assert model.slices[0].data[line][0] == MEMORY
    assert model.part_hits[0] == 1


def test_empty_strobe_write_merges_and_dirties():
    model = one_slice_model()
    line = 0x48
    target = read(line)
    commit(model, target, 1, mshr_index=0)
    assert commit(model, write(line, 0, 0), 2).outcome == OUT_MERGE
    fill(model, 0, 0, 50, data=MEMORY)
    assert target.expect_data == MEMORY
    assert any(way.valid and way.line == line and way.dirty for way in model.slices[0].set_ways(line))


def test_full_line_write_ignores_a_matching_write_back():
    model = one_slice_model()
    slice_model = model.slices[0]
    line = 0x49
    slice_model._evict(line, [0x333, 0], 5)
    assert slice_model.matching_write_back(line, 8) is not None
    decision = commit(model, write(line, LINE_ALL, MEMORY), 8, mshr_index=2)
    assert decision.outcome == OUT_MISS and decision.src == SRC_FULL and decision.wb_entry is None
    model.advance(12)
    slice_model.fill(slice_model.mshr_by_index[2], 12)
    assert slice_model.data[line][0] == MEMORY


def test_counters_take_self_fills_as_hits_and_merges_as_misses():
    model = one_slice_model(parts=2)
    resident = 0x13
    install(model, 0, 3, 0, resident, part=1, data=MEMORY)
    commit(model, write(resident, 0x0F, 0x1, part=1), 1, mshr_index=0)
    assert model.part_hits[1] == 1
    commit(model, write(resident, WORD5, 0x2 << 40, part=1), 2)
    assert model.part_misses[1] == 1

    # Count the miss and three merges but not the replay
    line = 0x4A
    commit(model, read(line, part=1), 3, mshr_index=1)
    for cycle in range(4, 7):
        commit(model, read(line, part=1), cycle)
    fifth = read(line, part=1)
    assert commit(model, fifth, 7).outcome == OUT_REPLAY
    assert model.part_misses[1] == 5 and model.part_hits[1] == 1
