"""Known issues as expected failures"""

import fnmatch
from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).with_name("known_issues.txt")
KINDS = ("test", "four-state", "target", "feature", "check", "weakness")


class KnownIssuesError(Exception):
    pass


def read_entries(path=KNOWN_ISSUES):
    """Entries of the list as (kind, subject, reason, section); a line that does not parse is an error."""
    if not path.is_file():
        raise KnownIssuesError(f"{path} is missing")
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue

        # Split into kind, subject, reason and section
        fields = [part.strip() for part in text.split("|")]
        kind, separator, subject = (part.strip() for part in fields[0].partition("::"))
        if len(fields) != 3 or not separator or not subject or not all(fields[1:]):
            raise KnownIssuesError(f"{path.name}:{number}: expected 'KIND::SUBJECT | reason | section'")
        if kind not in KINDS:
            raise KnownIssuesError(f"{path.name}:{number}: unknown kind {kind!r}, expected one of {', '.join(KINDS)}")
        entries.append((kind, subject, fields[1], fields[2]))
    return entries


def test_patterns(path=KNOWN_ISSUES):
    """Node id patterns of the failing pytest tests, with their reasons."""
    return [(subject, reason) for kind, subject, reason, _ in read_entries(path) if kind == "test"]


def pytest_configure(config):
    try:
        config.known_issues = test_patterns()
    except KnownIssuesError as error:
        raise pytest.UsageError(str(error)) from None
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
