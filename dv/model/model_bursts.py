"""Slave-port burst shapes."""

from __future__ import annotations

from dataclasses import dataclass
from functools import lru_cache

from model_defs import BURST_FIXED, BURST_INCR, BURST_WRAP, BUS_BYTES, LINE_BYTES


@dataclass(frozen=True)
class BurstShape:
    """Bytes of one line that a burst touches, beat by beat.

    beats holds, for every beat, the first and last line offset of its
    active byte lanes. mask is the union as a 64-bit byte mask. An
    unsupported burst has no beats list, only its beat count.
    """

    supported: bool
    count: int
    beats: tuple
    mask: int


def _beat_span(address, size_bytes):
    aligned = address & ~(size_bytes - 1)
    return address % LINE_BYTES, (aligned + size_bytes - 1) % LINE_BYTES


@lru_cache(maxsize=65536)
def _shape(offset, length, size, burst):
    count = length + 1
    unsupported = BurstShape(False, count, (), 0)
    if size > 5 or burst not in (BURST_FIXED, BURST_INCR, BURST_WRAP):
        return unsupported
    if burst == BURST_FIXED and length != 0:
        return unsupported
    size_bytes = 1 << size
    total = count * size_bytes

    # Work out every beat address
    if burst == BURST_WRAP:
        if count not in (2, 4, 8, 16) or total > LINE_BYTES:
            return unsupported
        # Refuse a WRAP start not aligned to the size
        if offset % size_bytes:
            return unsupported
        base = offset & ~(total - 1)
        addresses = [base + (offset - base + beat * size_bytes) % total for beat in range(count)]
    else:
        aligned = offset & ~(size_bytes - 1)
        if aligned + total > LINE_BYTES:
            return unsupported
        addresses = [offset] + [aligned + beat * size_bytes for beat in range(1, count)]

    # Collect active lanes as line offsets
    beats = []
    mask = 0
    for address in addresses:
        low, high = _beat_span(address, size_bytes)
        beats.append((low, high))
        mask |= ((1 << (high - low + 1)) - 1) << low
    return BurstShape(True, count, tuple(beats), mask)


def burst_shape(address, length, size, burst):
    """Shape of an AXI burst against the one-line rule of the slave ports."""
    return _shape(address % LINE_BYTES, length, size, burst)


def beat_lane_base(low):
    """Line offset of byte lane 0 for a beat whose first active byte is ``low``."""
    return low & ~(BUS_BYTES - 1)
