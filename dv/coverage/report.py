#!/usr/bin/env python3
"""Merge the coverage data of a test run and judge it against the targets."""

import argparse
import fnmatch
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
KINDS = ("line", "branch")


class ReportError(Exception):
    pass


def listed(path, count, optional=0):
    """Entries of a list file as field lists, with their line numbers; the last ``optional`` fields may be left out."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if not count - optional <= len(fields) <= count or not all(fields):
            raise ReportError(f"{path.name}:{number}: expected {count} fields separated by '|'")
        entries.append((number, fields + [None] * (count - len(fields))))
    return entries


def read_run(data_dir, partial):
    """What the test run that wrote the data ran, and how it ended."""
    if not data_dir.is_dir():
        raise ReportError(f"{data_dir} is missing: run make test first")
    path = data_dir / "run.txt"
    if not path.is_file():
        raise ReportError(f"{path} is missing, so the data cannot be tied to a test run")
    run = {}
    for text in path.read_text().splitlines():
        key, separator, value = text.partition(": ")
        if not separator or key not in ("tests", "builds", "modules", "exit"):
            raise ReportError(f"{path}: cannot parse {text!r}")
        run[key] = value.strip()
    if "exit" not in run:
        raise ReportError(f"the test run of {data_dir} did not finish")
    whole = run.get("tests") == "dv" and run.get("builds") == "all" and run.get("modules") == "all"
    if not whole and not partial:
        raise ReportError(f"the data comes from a partial run (tests {run.get('tests')}, builds "
                          f"{run.get('builds')}, modules {run.get('modules')}), not the whole suite")
    run["whole"] = whole
    return run


def known_issue_patterns():
    """Test id patterns of the failing tests in dv/known_issues.txt."""
    sys.path.insert(0, str(ROOT / "dv"))
    import known_issues

    try:
        return [pattern for pattern, _ in known_issues.test_patterns()]
    except known_issues.KnownIssuesError as error:
        raise ReportError(str(error)) from None


def read_exclusions(path):
    """Exclusions as (number, file pattern, first line, last line, kind, reason)."""
    exclusions = []
    for number, (place, kind, reason) in listed(path, 3):
        if kind not in KINDS + ("all",):
            raise ReportError(f"{path.name}:{number}: kind must be line, branch or all, not {kind}")
        pattern, _, lines = place.partition(":")
        first, _, last = lines.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ReportError(f"{path.name}:{number}: expected FILE:LINE or FILE:LINE-LINE, got {place}")
        exclusions.append((number, pattern, int(first), int(last or first), kind, reason))
    return exclusions


def parse_dat(path):
    """Points of a Verilator coverage file as (keys, count)."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path} is not a Verilator coverage file")
    points = []
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip():
            continue
        if not text.startswith("C '") or "' " not in text:
            raise ReportError(f"{path}:{number}: cannot parse {text[:80]!r}")
        body, _, count = text[3:].rpartition("' ")
        keys = {}
        for item in body.split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            keys[key] = value
        if not count.strip().isdigit() or "f" not in keys or "t" not in keys:
            raise ReportError(f"{path}:{number}: cannot parse {text[:80]!r}")
        points.append((keys, int(count)))
    return points


def merge(data_dir, out_dir):
    files = sorted(data_dir.glob("*.dat"))
    if not files:
        raise ReportError(f"no coverage data in {data_dir}: run make test first")
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise ReportError("verilator_coverage is not installed")
    merged = out_dir / "merged.dat"
    print(f"coverage: merging {len(files)} data files", flush=True)
    subprocess.run([tool, "--write", str(merged)] + [str(path) for path in files], check=True,
                   stdout=subprocess.DEVNULL)
    annotated = out_dir / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
                   check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
    return merged, len(files)


def judge(points, exclusions, cover_names):
    """Sort points into RTL line and branch totals, cover points and excluded points."""
    totals = {kind: defaultdict(int) for kind in KINDS}
    counts = {}
    covers = defaultdict(int)
    used = set()
    excluded = []
    for keys, count in points:
        kind = keys["t"]
        if kind == "user":
            covers[keys.get("o", "")] += count
            continue
        if kind not in KINDS or not keys["f"].startswith("rtl/"):
            continue
        key = (keys["f"], int(keys.get("l", 0)), keys.get("n", ""), kind, keys.get("o", ""))
        counts[key] = counts.get(key, 0) + count
    for key, count in sorted(counts.items()):
        file, line, _, kind, _ = key
        match = next((entry for entry in exclusions if fnmatch.fnmatchcase(file, entry[1])
                      and entry[2] <= line <= entry[3] and entry[4] in (kind, "all")), None)
        if match:
            used.add(match[0])
            excluded.append((key, count, match))
            continue
        totals[kind][(file, "points")] += 1
        totals[kind][(file, "hit")] += count > 0
    stale = [entry for entry in exclusions if entry[0] not in used]
    missing_covers = [name for name in cover_names if covers.get(name, 0) == 0]
    unlisted = sorted(set(covers) - set(cover_names))
    return totals, covers, excluded, stale, missing_covers, unlisted


def user_counts(path):
    """Cover point hits of one data file by label."""
    counts = defaultdict(int)
    for keys, count in parse_dat(path):
        if keys["t"] == "user":
            counts[keys.get("o", "")] += count
    return counts


def reach(data_dir, cover_list, known):
    """Hits of each cover point in the runs of the test that must reach it, one row per build.

    A point that names builds is judged on those builds only, because its case needs a build
    parameter (two partitions, or fewer than 16).
    """
    rows = []
    for _, (name, _, test, _, builds) in cover_list:
        files = sorted(data_dir.glob(f"top-*-{test}-seed*.dat"))
        if builds is not None:
            wanted = set(builds.split(","))
            files = [path for path in files if path.name[len("top-"):].split("-")[0] in wanted]
        for path in files:
            build = path.name[len("top-"):].split("-")[0]
            node = f"dv/tests/test_top.py::test_top[{build}-{test.replace('.', '-')}]"
            listed_issue = any(fnmatch.fnmatchcase(node, pattern) for pattern in known)
            rows.append((name, test, build, user_counts(path).get(name, 0), listed_issue))
        if not files:
            rows.append((name, test, None, 0, False))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=ROOT / "build" / "coverage" / "data")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--partial", action="store_true",
                        help="judge the data of a run narrowed by TESTS, BW_TB_BUILDS or BW_TB_MODULES")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    try:
        run = read_run(args.data.resolve(), args.partial)
        exclusions = read_exclusions(HERE / "exclusions.txt")
        cover_list = listed(HERE / "cover_points.txt", 5, optional=1)
        cover_names = [fields[0] for _, fields in cover_list]
        merged, runs = merge(args.data.resolve(), args.out.resolve())
        totals, covers, excluded, stale, missing_covers, unlisted = judge(
            parse_dat(merged), exclusions, cover_names)
        print("coverage: reading the runs of the corner-case tests", flush=True)
        rows = reach(args.data.resolve(), cover_list, known_issue_patterns())
    except (ReportError, subprocess.CalledProcessError) as error:
        print(f"coverage: FAILED: {error}", flush=True)
        return 1

    # Write the report
    failures = []
    scope = "make test" if run["whole"] else \
        f"a partial run: tests {run['tests']}, builds {run['builds']}, modules {run['modules']}"
    report = [f"Coverage of {runs} simulation runs ({scope})"]
    if run["exit"] != "0":
        report.append(f"The test run failed (exit {run['exit']}), so failed runs count as far as they got.")
    report.append("")
    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        files = sorted({file for file, _ in totals[kind]})
        points = sum(totals[kind][(file, "points")] for file in files)
        hit = sum(totals[kind][(file, "hit")] for file in files)
        if points == 0:
            failures.append(f"no RTL {kind} points in the data")
            continue
        percent = 100.0 * hit / points
        verdict = "met" if percent >= target else "MISSED"
        report.append(f"{kind} coverage: {hit} of {points} points, {percent:.1f}% (target {target:.0f}%, {verdict})")
        if percent < target:
            failures.append(f"{kind} coverage {percent:.1f}% is below {target:.0f}%")
        for file in sorted(files, key=lambda name: totals[kind][(name, "hit")] - totals[kind][(name, "points")]):
            file_points = totals[kind][(file, "points")]
            file_hit = totals[kind][(file, "hit")]
            if file_hit < file_points:
                report.append(f"  {file}: {file_hit} of {file_points}, {file_points - file_hit} missed")
        report.append("")
    report.append("Cover points:")
    for _, (name, where, test, case, _) in cover_list:
        report.append(f"  {name}: {'hit ' + str(covers[name]) + ' times' if covers.get(name) else 'MISSED'} ({case})")
    for name in missing_covers:
        failures.append(f"cover point {name} missed")
    report.append("")

    # A corner-case test must reach its own point on every build it runs on
    report.append("Cover points in the runs of their own tests:")
    for name, test, build, count, listed_issue in rows:
        if build is None:
            report.append(f"  {name} in {test}: no run")
            if run["whole"]:
                failures.append(f"{test} has no coverage data, so {name} cannot be judged in it")
            continue
        verdict = f"hit {count} times" if count else "MISSED"
        if not count and listed_issue:
            verdict += ", the run is a listed known issue"
        report.append(f"  {name} in {test} on {build}: {verdict}")
        if not count:
            failures.append(f"{test} on {build} did not reach {name}")
    for name in unlisted:
        failures.append(f"cover point {name} is not listed in cover_points.txt")
    report.append("")
    report.append(f"Excluded points: {len(excluded)}")
    for (file, line, _, kind, label), count, entry in excluded:
        report.append(f"  {file}:{line} {kind} {label} (count {count}): {entry[5]}")
    for entry in stale:
        failures.append(f"exclusion on line {entry[0]} ({entry[1]}:{entry[2]}) matches no point")
    report.append("")
    report += [f"FAILED: {failure}" for failure in failures] or ["passed"]
    text = "\n".join(report) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text, end="")
    print(f"coverage: report in {args.out / 'report.txt'}, annotated sources in {args.out / 'annotated'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
