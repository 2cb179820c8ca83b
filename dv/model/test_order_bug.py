"""Commit order checked against port facts.

The second test is a deliberate test bug: it takes a copy of a correct
stream and swaps the commits of two same-ID writes to one line, which the
model alone would accept because it follows the commit order. The
scoreboard must reject it.
"""

import pytest

from model_defs import OP_FILL, OP_WRITE, OUT_FILL, OUT_MERGE, OUT_MISS, SRC_MEM
from scoreboard import Scoreboard, ScoreboardError

ADDRESS = 0x12340
LINE = ADDRESS >> 6
WAY = 7


def record(kind, outcome, seq, mshr=0, src=SRC_MEM):
    return dict(
        kind=kind,
        outcome=outcome,
        src=src,
        evict=0,
        line=LINE,
        tag_port=0,
        tag_write=1,
        tag_entry=seq,
        seq=seq,
        way=WAY,
        mshr=mshr,
    )


def correct_stream():
    stream = [
        (1, "aw_accepted", dict(port=0, id=5, addr=ADDRESS, len=0, size=5, burst=1, user=0)),
        (2, "w_beat", dict(port=0, data=0xAAAA, strb=0xFFFFFFFF, last=1)),
        (3, "aw_accepted", dict(port=0, id=5, addr=ADDRESS, len=0, size=5, burst=1, user=0)),
        (4, "w_beat", dict(port=0, data=0xBBBB, strb=0xFFFFFFFF, last=1)),
        (6, "commit", dict(slice=0, **record(OP_WRITE, OUT_MISS, 0))),
        (7, "commit", dict(slice=0, **record(OP_WRITE, OUT_MERGE, 1))),
        (9, "mem_ar", dict(slice=0, id=0, addr=LINE << 6, len=1, size=5, burst=1)),
        (10, "b_resp", dict(port=0, id=5, resp=0)),
        (11, "b_resp", dict(port=0, id=5, resp=0)),
        (40, "mem_r", dict(slice=0, id=0, data=0x1111, resp=0, last=0)),
        (41, "mem_r", dict(slice=0, id=0, data=0x2222, resp=0, last=1)),
        (44, "commit", dict(slice=0, **record(OP_FILL, OUT_FILL, 0))),
    ]
    return stream


def play(stream):
    scoreboard = Scoreboard("min", log=print)
    for cycle, hook, fields in stream:
        scoreboard.issued(cycle, [0] * 32)
        getattr(scoreboard, hook)(cycle, **fields)
    return scoreboard.finish(60)


def test_same_id_writes_in_order_pass():
    stats = play(correct_stream())
    assert stats["commits"] == 3 and stats["b_responses"] == 2


def test_deliberate_bug_swapped_same_id_writes_fail():
    """Deliberate test bug: two same-ID writes to one line commit swapped."""
    stream = list(correct_stream())
    stream[4] = (6, "commit", dict(slice=0, **record(OP_WRITE, OUT_MISS, 1)))
    stream[5] = (7, "commit", dict(slice=0, **record(OP_WRITE, OUT_MERGE, 0)))
    with pytest.raises(ScoreboardError, match="same-ID requests to one line committed out of acceptance order"):
        play(stream)
