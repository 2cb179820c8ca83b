"""Hash, LFSR, history index and burst shape checks."""

import random

import pytest

from model_bursts import burst_shape
from model_defs import (
    BUILDS,
    CommitRecord,
    decode_commit,
    encode_commit,
    hist_index,
    home_slice,
    lfsr_next,
    lfsr_start_way,
)


def fold8(line):
    pieces = [(line >> shift) & 0xFF for shift in (0, 8, 16, 24, 32, 40)]
    result = 0
    for piece in pieces:
        result ^= piece
    return result


# Hand-worked home slices as (line, slices, slice)
HOME_CASES = [
    (0x000_0000_0102, 8, 0),  # fold 0x03
    (0x000_0000_00FF, 8, 7),  # fold 0xFF
    (0x000_0000_00FF, 3, 2),  # 255 * 3 = 765
    (0x000_0000_00FF, 1, 0),
    (0x000_0000_0080, 5, 2),  # 128 * 5 = 640
    (0x300_0000_0000, 8, 0),  # top piece has two bits, fold 0x03
    (0x2AA_5555_AAAA, 7, 4),  # fold 0xAA ^ 0xAA ^ 0x55 ^ 0x55 ^ 0xAA ^ 0x02 = 0xA8, 168 * 7 = 1176
]


@pytest.mark.parametrize("line, slices, expected", HOME_CASES)
def test_home_slice_cases(line, slices, expected):
    assert home_slice(line, slices) == expected


@pytest.mark.parametrize("slices", range(1, 9))
def test_home_slice_spread(slices):
    generator = random.Random(slices)
    counts = [0] * slices
    for _ in range(8000):
        line = generator.getrandbits(42)
        slice_index = home_slice(line, slices)
        assert slice_index == (fold8(line) * slices) >> 8
        counts[slice_index] += 1
    print(f"slices {slices}: lines per slice {counts}")
    assert all(count > 8000 / slices * 0.8 for count in counts)


def test_history_index_cases():
    assert hist_index((1 << 14) | 5, 14) == 4
    assert hist_index((0x3F << 36) | 0xABC, 12) == 0xABC ^ 0x3F
    assert hist_index((0x3FF << 32) | (0x1234 << 16) | 0x00FF, 16) == 0x3FF ^ 0x1234 ^ 0x00FF
    assert hist_index((1 << 42) - 1, 13) == 0x1FFF ^ 0x1FFF ^ 0x1FFF ^ 0x7


@pytest.mark.parametrize("bits", [12, 13, 14, 15, 16])
def test_history_index_range(bits):
    generator = random.Random(bits)
    for _ in range(2000):
        assert 0 <= hist_index(generator.getrandbits(42), bits) < 1 << bits


def test_lfsr_first_steps():
    assert lfsr_next(0xACE1) == 0x59C3
    assert lfsr_next(0x8000) == 0x0001
    assert lfsr_next(0x0001) == 0x0002
    assert lfsr_next(0x2000) == 0x4001


def test_lfsr_is_maximal():
    value = 0xACE1
    seen = 1
    value = lfsr_next(value)
    while value != 0xACE1:
        seen += 1
        value = lfsr_next(value)
        assert seen <= 65535
    print(f"LFSR period {seen}")
    assert seen == 65535


def test_lfsr_start_way():
    assert lfsr_start_way(0xACE1, 16) == 14
    assert lfsr_start_way(0xACE1, 12) == 10
    assert lfsr_start_way(0xACE1, 8) == 7
    assert lfsr_start_way(0xACE2, 10) == 8
    assert lfsr_start_way(0x0000, 16) == 0
    assert lfsr_start_way(0x00FF, 16) == 15
    for ways in range(8, 17):
        assert {lfsr_start_way(value, ways) for value in range(256)} == set(range(ways))


def test_builds():
    assert BUILDS["default"].set_bits == 11
    assert BUILDS["min"].hist_bits == 12
    assert BUILDS["odd"].slices == 3 and BUILDS["odd"].ways == 12


def test_commit_pack_round_trip():
    record = CommitRecord(2, 5, 1, 1, 0x2AB_CDEF_0123, 3, 1, 0x55, 0xABC, 9, 47, 1)
    value = encode_commit(record)
    assert value >> 81 == 2
    assert value >> 1 & 0x3F == 47
    assert value & 1 == 1
    assert decode_commit(value) == record
    assert decode_commit(value & ~1).stash == 0


BURST_CASES = [
    # address, len, size, burst, supported, beat spans
    (0x1000, 1, 5, 1, True, ((0, 31), (32, 63))),
    (0x1020, 0, 5, 1, True, ((32, 63),)),
    (0x1005, 2, 2, 1, True, ((5, 7), (8, 11), (12, 15))),
    (0x1030, 3, 3, 2, True, ((48, 55), (56, 63), (32, 39), (40, 47))),
    (0x1008, 0, 3, 0, True, ((8, 15),)),
    (0x1008, 1, 3, 0, False, ()),
    (0x1020, 1, 5, 1, False, ()),
    (0x1000, 2, 5, 2, False, ()),
    (0x1004, 1, 3, 2, False, ()),
    (0x1000, 0, 6, 1, False, ()),
    (0x1000, 0, 0, 3, False, ()),
]


@pytest.mark.parametrize("address, length, size, burst, supported, beats", BURST_CASES)
def test_burst_shapes(address, length, size, burst, supported, beats):
    shape = burst_shape(address, length, size, burst)
    assert shape.supported == supported
    assert shape.count == length + 1
    assert shape.beats == beats
