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
    decision = commit(model, reads[4], 5)
    assert decision.outcome == OUT_REPLAY and decision.reason == "fifth read target"

    # Writes still merge while four reads wait
    assert commit(model, write(line, WORD5, 0xAB << 40), 6).outcome == OUT_MERGE
    fill(model, 0, 3, 200, data=MEMORY, now=500)
    assert [request.expect_data for request in reads[:4]] == [MEMORY] * 4
    assert not reads[4].answered
    assert commit(model, reads[4], 201).outcome == OUT_HIT
    assert reads[4].expect_data == merged(MEMORY, WORD5, 0xAB << 40)


def test_read_target_sees_only_earlier_merges():
    model = one_slice_model()
    line = 0x41
    first = read(line)
    commit(model, first, 1, mshr_index=0)
    commit(model, write(line, WORD0, 0x11), 2)
    middle = read(line)
    commit(model, middle, 3)
    commit(model, write(line, WORD0, 0x22), 4)
    fill(model, 0, 0, 100, data=MEMORY)
    assert first.expect_data == MEMORY
    assert middle.expect_data == merged(MEMORY, WORD0, 0x11)
    assert model.slices[0].data[line][0] == merged(MEMORY, WORD0, 0x22)
    way = model.slices[0].set_ways(line)
    assert any(entry.valid and entry.line == line and entry.dirty for entry in way)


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
