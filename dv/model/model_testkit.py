"""Helpers for the model's own tests."""

from __future__ import annotations

from llc_model import LlcModel
from model_defs import LINE_ALL


class FakeRequest:
    """A request as the scoreboard would hand it to the model."""

    def __init__(self, line, write=False, mask=LINE_ALL, data=0, requester=0, io=0, part=0, snapshot=0, stash=False,
                 stash_cost=0):
        self.line = line
        self.write = write
        self.mask = mask
        self.data = data
        self.requester = requester
        self.io = io
        self.part = part
        self.snapshot = snapshot
        self.stash = stash
        self.stash_cost = stash_cost
        self.answered = False
        self.expect_data = None
        self.expect_err = None
        self.own_view = None
        self.answer_cycle = None

    def answer(self, data, err, cycle, own_view=None):
        self.answered = True
        self.expect_data = data
        self.expect_err = err
        self.own_view = own_view
        self.answer_cycle = cycle


def read(line, mask=LINE_ALL, **fields):
    return FakeRequest(line, write=False, mask=mask, **fields)


def write(line, mask, data, **fields):
    return FakeRequest(line, write=True, mask=mask, data=data, **fields)


def commit(model, request, cycle, mshr_index=None):
    """Decide and apply one request at its home slice."""
    model.advance(cycle)
    slice_model = model.slices[model.home(request.line)]
    model.ecc.note_commit(slice_model.index)
    decision = slice_model.decide(request, cycle)
    slice_model.apply(decision, request, cycle, mshr_index)
    return decision


def fill(model, slice_index, mshr_index, cycle, data=0, now=0, error_beats=(), depth=0, weight=0):
    """Deliver memory data for a miss entry and commit its fill, with the depth and weight of its read."""
    model.advance(cycle)
    slice_model = model.slices[slice_index]
    mshr = slice_model.mshr_by_index[mshr_index]
    mshr.beats = {
        0: (data & ((1 << 256) - 1), 0 in error_beats),
        1: (data >> 256, 1 in error_beats),
    }
    mshr.fetched = True
    mshr.last_cycle = cycle - 3
    mshr.now = now
    mshr.depth = depth
    mshr.weight = weight
    model.ecc.note_commit(slice_index)
    return slice_model.fill(mshr, cycle)


def install(model, slice_index, set_index, way, line, cost=0, dirty=False, part=0, data=0):
    """Put a valid line straight into a way."""
    slice_model = model.slices[slice_index]
    assert line % model.build.sets == set_index
    ways = slice_model.set_ways(line)
    entry = ways[way]
    entry.line = line
    entry.valid = True
    entry.dirty = dirty
    entry.pending = False
    entry.cost = cost
    entry.part = part
    slice_model.data[line] = [data, 0]
    slice_model.occupancy[part] += 1


def one_slice_model(ways=8, sets=16, parts=1, mshrs=16, hist_entries=4096):
    return LlcModel({"slices": 1, "ways": ways, "sets": sets, "mshrs": mshrs, "parts": parts, "hist_entries": hist_entries})


def drop(model, line):
    """Invalidate a resident line, as if it had been evicted clean."""
    slice_model = model.slices[model.home(line)]
    for way in slice_model.set_ways(line):
        if way.valid and way.line == line:
            way.valid = False
            way.line = None
            slice_model.occupancy[way.part] -= 1
            del slice_model.data[line]


def play(build, stream, end_cycle, **options):
    """Feed (cycle, hook, fields) tuples to a fresh scoreboard and finish it."""
    from scoreboard import Scoreboard

    scoreboard = Scoreboard(build, log=print, **options)
    for cycle, hook, fields in stream:
        scoreboard.issued(cycle, [0] * 32)
        getattr(scoreboard, hook)(cycle, **fields)
    return scoreboard.finish(end_cycle)


def commit_fields(kind, outcome, line, seq=0, port=0, write=0, src=0, evict=0, way=0, mshr=0, stash=0):
    return dict(
        kind=kind,
        outcome=outcome,
        src=src,
        evict=evict,
        line=line,
        tag_port=port,
        tag_write=write,
        tag_entry=seq,
        seq=seq,
        way=way,
        mshr=mshr,
        stash=stash,
    )
