"""Scoreboard against synthetic design streams."""

import pytest

from model_defs import BUILDS
from model_stream import FAULTS, SyntheticDesign
from scoreboard import Scoreboard, ScoreboardError

FAULT_MESSAGES = {
    "r_data": "R data mismatch",
    "victim_way": r"commit mismatch \(way\)",
    "drop_b": "B response missing|BRESP mismatch|B before the",
    "wb_data": "write-back data mismatch",
    "early_b": "B before the write committed",
    "spurious_replay": "replay without a cause",
    "stale_fetch": r"commit mismatch \(src\)",
    "fill_order": "memory fills committed out of last-beat order",
    "wb_order": "write-back issued before an older one of its line got B",
    "merge_view": "R data mismatch",
    "skip_line_order": "missing replay",
    "core_stash_flag": r"commit mismatch \(stash\)",
}


@pytest.mark.parametrize("seed", [1, 2])
@pytest.mark.parametrize("build", sorted(BUILDS))
def test_clean_stream_passes(build, seed):
    scoreboard = Scoreboard(build)
    design = SyntheticDesign(scoreboard, build=build, seed=seed)
    end = design.run(ops_per_port=250)
    stats = scoreboard.finish(end + 1)
    print(f"{build} seed {seed}: {end} cycles, {dict(stats)}")
    assert stats["reads_accepted"] + stats["writes_accepted"] == 1000
    assert stats["commit_hit"] and stats["commit_miss_mem"] and stats["commit_self_fill_self"]


def test_clean_stream_reaches_every_source():
    scoreboard = Scoreboard("min")
    design = SyntheticDesign(scoreboard, build="min", seed=7)
    end = design.run(ops_per_port=400)
    stats = scoreboard.finish(end + 1)
    for name in ("commit_merge", "commit_miss_wbuf", "commit_miss_full", "replays", "mem_writes", "stashes_accepted"):
        assert stats[name] > 0, name
    assert scoreboard.model.stats["stash_allocations"] > 0


@pytest.mark.parametrize("build", ["min", "odd"])
def test_hot_lines_reach_every_replay_cause(build):
    scoreboard = Scoreboard(build)
    design = SyntheticDesign(scoreboard, build=build, seed=3, memory_latency=(30, 80))
    end = design.run(ops_per_port=400, line_count=3, offer=0.6)
    stats = scoreboard.finish(end + 1)
    print(f"{build}: {end} cycles, {dict(stats)}")
    for name in ("replays_fifth_read_target", "replays_line_order", "replays_line_order_ahead"):
        assert stats[name] > 0, name


@pytest.mark.parametrize("build", ["min", "odd", "mid"])
def test_stream_with_register_writes(build):
    scoreboard = Scoreboard(build)
    design = SyntheticDesign(scoreboard, build=build, seed=4)
    end = design.run(ops_per_port=400, config_every=40)
    stats = scoreboard.finish(end + 1)
    ends = sum(slice_model.cost.period_ends for slice_model in scoreboard.model.slices)
    print(f"{build}: {design.register_writes} register writes, {ends} period ends, {dict(stats)}")
    assert design.register_writes > 10 and ends > 0


def test_long_stream_is_fast():
    scoreboard = Scoreboard("default", log=print)
    design = SyntheticDesign(scoreboard, build="default", seed=11)
    end = design.run(ops_per_port=2500, offer=0.5)
    stats = scoreboard.finish(end + 1)
    assert stats["commits"] >= 10000


@pytest.mark.parametrize("fault", FAULTS)
def test_deliberate_stream_bugs_are_caught(fault):
    """Deliberate test bugs: each run injects one fault into a copy of the synthetic stream."""
    scoreboard = Scoreboard("min")
    design = SyntheticDesign(scoreboard, build="min", seed=5, fault=fault)
    with pytest.raises(ScoreboardError, match=FAULT_MESSAGES[fault]):
        end = design.run(ops_per_port=300)
        scoreboard.finish(end + 1)
    assert design.fault_done


def test_recorded_mode_collects_errors():
    scoreboard = Scoreboard("odd", raise_on_error=False)
    design = SyntheticDesign(scoreboard, build="odd", seed=5, fault="r_data")
    end = design.run(ops_per_port=200)
    with pytest.raises(ScoreboardError):
        scoreboard.finish(end + 1)
    assert len(scoreboard.errors) == 1
