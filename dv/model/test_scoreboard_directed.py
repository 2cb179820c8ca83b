"""Directed streams for memory errors."""

import pytest

from model_defs import OP_FILL, OP_READ, OUT_FILL, OUT_MERGE, OUT_MISS, SRC_MEM
from model_testkit import commit_fields, play
from scoreboard import ScoreboardError

LINE = 0x4C5
BASE = LINE << 6
BEAT0 = int.from_bytes(bytes(range(32)), "little")
BEAT1 = int.from_bytes(bytes(range(32, 64)), "little")


def error_stream(word_read_resp):
    return [
        (1, "ar_accepted", dict(port=0, id=1, addr=BASE, len=1, size=5, burst=1, user=0)),
        (2, "ar_accepted", dict(port=0, id=2, addr=BASE, len=0, size=3, burst=0, user=0)),
        (4, "commit", dict(slice=0, **commit_fields(OP_READ, OUT_MISS, LINE, seq=0, src=SRC_MEM, way=7, mshr=0))),
        (5, "commit", dict(slice=0, **commit_fields(OP_READ, OUT_MERGE, LINE, seq=1, mshr=0))),
        (6, "mem_ar", dict(slice=0, id=0, addr=BASE, len=1, size=5, burst=1, cache=0b0011)),
        (30, "mem_r", dict(slice=0, id=0, data=BEAT0, resp=0, last=0)),
        (31, "mem_r", dict(slice=0, id=0, data=BEAT1, resp=2, last=1)),
        (34, "commit", dict(slice=0, **commit_fields(OP_FILL, OUT_FILL, LINE, src=SRC_MEM, way=7, mshr=0))),
        (38, "r_beat", dict(port=0, id=1, data=0, resp=2, last=0)),
        (39, "r_beat", dict(port=0, id=1, data=0, resp=2, last=1)),
        (40, "r_beat", dict(port=0, id=2, data=BEAT0, resp=word_read_resp, last=1)),
    ]


def test_memory_error_gives_slverr_only_to_covering_reads():
    stats = play("min", error_stream(0), 50)
    assert stats["r_beats"] == 3


def test_memory_error_on_an_uncovered_word_is_caught():
    with pytest.raises(ScoreboardError, match="RRESP mismatch"):
        play("min", error_stream(2), 50)


def write_back_scoreboard(strobe_beat1):
    from scoreboard import Scoreboard

    scoreboard = Scoreboard("min")
    data = BEAT0 | BEAT1 << 256
    scoreboard.model.slices[0]._evict(LINE, [data, 0x30], 3)
    scoreboard.mem_aw(5, 0, 9, BASE, 1, 5, 1, cache=0b0011)
    scoreboard.mem_w(6, 0, BEAT0, 0xFFFFFFFF, 0)
    scoreboard.mem_w(7, 0, BEAT1 ^ (0xFF << 8), strobe_beat1, 1)
    scoreboard.mem_b(12, 0, 9, 0)
    return scoreboard.finish(20)


def test_poisoned_words_are_written_back_with_strobes_low():
    # Words 4 and 5 are poisoned, so the first 16 bytes of beat 1 are not written
    stats = write_back_scoreboard(0xFFFF0000)
    assert stats["mem_writes"] == 1


def test_poisoned_word_with_strobes_high_is_caught():
    with pytest.raises(ScoreboardError, match="memory WSTRB mismatch"):
        write_back_scoreboard(0xFFFFFFFF)


def test_acceptance_during_initialization_is_caught():
    from scoreboard import Scoreboard

    scoreboard = Scoreboard("min")
    scoreboard.reset(0)
    scoreboard.issued(100, [0] * 32)
    scoreboard.ar_accepted(100, 0, 1, BASE, 0, 5, 1, 0)
    with pytest.raises(ScoreboardError, match="AR accepted during initialization"):
        scoreboard.finish(101)
