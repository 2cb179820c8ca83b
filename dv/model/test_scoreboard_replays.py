"""Line-order replays against the exact rule."""

import pytest

from model_defs import OP_FILL, OP_READ, OUT_FILL, OUT_HIT, OUT_MERGE, OUT_MISS, OUT_REPLAY, SRC_MEM
from model_testkit import commit_fields, play
from scoreboard import ScoreboardError

LINE = 0x2A7
BASE = LINE << 6
BEAT0 = int.from_bytes(bytes(range(32)), "little")
BEAT1 = int.from_bytes(bytes(range(32, 64)), "little")
WAY = 7


def read_commit(outcome, seq, port=0, **fields):
    return commit_fields(OP_READ, outcome, LINE, seq=seq, port=port, **fields)


def stream(late_commits):
    """Four reads fill an entry, a fifth replays and a sixth waits behind it by line order.

    late_commits lists (cycle, port, seq, outcome) for the fifth read (port 0
    seq 4) and the sixth (port 1 seq 0) after the fill commits in cycle 34.
    """
    events = []
    for seq in range(5):
        events.append((1 + seq, "ar_accepted", dict(port=0, id=seq, addr=BASE, len=0, size=5, burst=1, user=0)))
    events.append((6, "ar_accepted", dict(port=1, id=0, addr=BASE, len=0, size=5, burst=1, user=0)))
    events.append((10, "commit", dict(slice=0, **read_commit(OUT_MISS, 0, src=SRC_MEM, way=WAY))))
    for seq in range(1, 4):
        events.append((10 + seq, "commit", dict(slice=0, **read_commit(OUT_MERGE, seq))))
    events.append((14, "commit", dict(slice=0, **read_commit(OUT_REPLAY, 4))))
    events.append((15, "commit", dict(slice=0, **read_commit(OUT_REPLAY, 0, port=1))))
    events.append((16, "mem_ar", dict(slice=0, id=0, addr=BASE, len=1, size=5, burst=1)))
    events.append((30, "mem_r", dict(slice=0, id=0, data=BEAT0, resp=0, last=0)))
    events.append((31, "mem_r", dict(slice=0, id=0, data=BEAT1, resp=0, last=1)))
    events.append((34, "commit", dict(slice=0, **commit_fields(OP_FILL, OUT_FILL, LINE, src=SRC_MEM, way=WAY))))
    for cycle, port, seq, outcome in late_commits:
        fields = dict(way=WAY) if outcome == OUT_HIT else {}
        events.append((cycle, "commit", dict(slice=0, **read_commit(outcome, seq, port=port, **fields))))
    for seq in range(5):
        events.append((50 + seq, "r_beat", dict(port=0, id=seq, data=BEAT0, resp=0, last=1)))
    events.append((56, "r_beat", dict(port=1, id=0, data=BEAT0, resp=0, last=1)))
    return events


def test_commit_in_the_cycle_ahead_still_orders():
    late = [(36, 0, 4, OUT_HIT), (37, 1, 0, OUT_REPLAY), (39, 1, 0, OUT_HIT)]
    stats = play("min", stream(late), 60)
    assert stats["replays"] == 3 and stats["commit_hit"] == 2


def test_commit_two_cycles_ahead_releases_the_line():
    late = [(36, 0, 4, OUT_HIT), (38, 1, 0, OUT_HIT)]
    stats = play("min", stream(late), 60)
    assert stats["replays"] == 2


def test_missing_line_order_replay_is_caught():
    late = [(36, 0, 4, OUT_HIT), (37, 1, 0, OUT_HIT)]
    with pytest.raises(ScoreboardError, match="missing replay"):
        play("min", stream(late), 60)


def test_replay_after_the_release_is_caught():
    late = [(36, 0, 4, OUT_HIT), (38, 1, 0, OUT_REPLAY), (40, 1, 0, OUT_HIT)]
    with pytest.raises(ScoreboardError, match="replay without a cause"):
        play("min", stream(late), 60)


def test_commit_against_first_replay_order_is_caught():
    late = [(35, 1, 0, OUT_HIT), (36, 0, 4, OUT_HIT)]
    with pytest.raises(ScoreboardError, match="missing replay"):
        play("min", stream(late), 60)


def test_older_replay_is_not_held_by_a_younger_one():
    late = [(35, 0, 4, OUT_HIT), (37, 1, 0, OUT_HIT)]
    stats = play("min", stream(late), 60)
    assert stats["commit_hit"] == 2


@pytest.mark.parametrize(
    "late",
    [
        [(36, 0, 4, OUT_HIT), (37, 1, 0, OUT_HIT)],
        [(36, 0, 4, OUT_HIT), (38, 1, 0, OUT_REPLAY), (40, 1, 0, OUT_HIT)],
    ],
)
def test_tolerant_mode_accepts_both_neighbours(late):
    stats = play("min", stream(late), 60, strict_replays=False)
    assert stats["commit_hit"] == 2
