"""Pytest plugin: marks the tests listed in known_issues.txt as expected failures."""

import fnmatch
from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).with_name("known_issues.txt")


def read_known_issues():
    entries = []
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        pattern, separator, reason = (part.strip() for part in text.partition("|"))
        if not separator or not pattern or not reason:
            raise pytest.UsageError(f"{KNOWN_ISSUES.name}:{number}: expected 'test id | reason'")
        entries.append((pattern, reason))
    return entries


def pytest_configure(config):
    if not KNOWN_ISSUES.is_file():
        raise pytest.UsageError(f"{KNOWN_ISSUES} is missing")
    config.known_issues = read_known_issues()
    config.known_issues_used = set()


def pytest_collection_modifyitems(config, items):
    for item in items:
        for pattern, reason in config.known_issues:
            if fnmatch.fnmatchcase(item.nodeid, pattern):
                # strict: a listed test that passes fails the run, so that its line gets removed
                item.add_marker(pytest.mark.xfail(reason=f"known issue: {reason}", strict=True))
                config.known_issues_used.add(pattern)
                break


def pytest_terminal_summary(terminalreporter, config):
    if not hasattr(config, "known_issues"):
        return
    unused = [pattern for pattern, _ in config.known_issues
              if pattern not in config.known_issues_used]
    if unused and not hasattr(config, "workerinput"):
        terminalreporter.write_line("known issues that matched no collected test:", yellow=True)
        for pattern in unused:
            terminalreporter.write_line(f"  {pattern}", yellow=True)
