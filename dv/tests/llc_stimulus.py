"""Random and directed stimulus for the slave ports."""

import os

from llc_agents import Txn, make_write
from llc_defs import BURST_FIXED, BURST_INCR, BURST_WRAP, LINE_BYTES, burst_supported


def scaled(count):
    """A transaction or round count multiplied by BW_TB_SCALE, at least one."""
    return max(1, int(count * float(os.environ.get("BW_TB_SCALE", "1"))))


def supported_shapes():
    """Every supported (offset, length, size, burst) inside one line."""
    shapes = []
    for size in range(6):
        number = 1 << size
        for offset in range(LINE_BYTES):
            shapes.append((offset, 0, size, BURST_FIXED))
            for beats in range(1, LINE_BYTES // number + 1):
                if burst_supported(offset, beats - 1, size, BURST_INCR):
                    shapes.append((offset, beats - 1, size, BURST_INCR))
            if offset % number == 0:
                for beats in (2, 4, 8, 16):
                    if beats * number <= LINE_BYTES:
                        shapes.append((offset, beats - 1, size, BURST_WRAP))
    return shapes


def unsupported_shapes(rng=None, count=None):
    """Bursts that leave the line or have an illegal shape: every size, burst type and a few lengths."""
    shapes = []
    for size in range(8):
        for burst in range(4):
            for length in (0, 1, 2, 3, 5, 7, 15, 255):
                for offset in (0, 1, 4, 32, 63):
                    if not burst_supported(offset, length, size, burst):
                        shapes.append((offset, length, size, burst))
    if rng is not None and count is not None and count < len(shapes):
        shapes = rng.sample(shapes, count)
    return shapes


class Stimulus:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.shapes = supported_shapes()

    def values(self, txn, density=1.0):
        values = {}
        for lanes in txn.lanes:
            for byte in lanes:
                if density >= 1.0 or self.rng.random() < density:
                    values[byte] = self.rng.randrange(256)
        return values

    def burst(self, line, write, shape=None, ident=0, user=0, density=1.0):
        offset, length, size, burst = shape or self.rng.choice(self.shapes)
        addr = line * LINE_BYTES + offset
        if not write:
            return Txn(False, addr, length, size, burst, id=ident, user=user)
        probe = Txn(True, addr, length, size, burst)
        return make_write(addr, self.values(probe, density), length, size, burst, id=ident, user=user)

    def full_line_read(self, line, ident=0, user=0):
        return Txn(False, line * LINE_BYTES, 1, 5, BURST_INCR, id=ident, user=user)

    def full_line_write(self, line, ident=0, user=0):
        return self.burst(line, True, (0, 1, 5, BURST_INCR), ident, user)
