"""Mutant table, unit list, proofs and waivers."""

import dataclasses
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FOLDER = Path("dv/tests/cases/mutants")
TABLE_FILE = FOLDER / "mutants.tsv"
UNITS_FILE = FOLDER / "units.txt"
WAIVERS_FILE = FOLDER / "waivers.txt"
EQUIVALENT_FILE = FOLDER / "equivalent.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "kill", "build"]
NONE = "-"
TABLE_HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a copy of\n"
    "# the tree, never to the design itself. Rows are only added by draw.py. A row leaves the table only\n"
    "# if its mutant does not build or its line is gone. Column test is the row's own test list, kill the\n"
    "# pytest node id of the test that kills the row and build the simulation build of that test (a\n"
    "# top-level build, or unit:FOLDER for a unit testbench), both - where no test kills it.\n"
    "# dv/mutants/run.py --record writes the last two columns.\n")


@dataclasses.dataclass
class Row:
    id: str
    unit: str
    file: str
    line: int
    old: str
    new: str
    test: str
    kill: str = NONE
    build: str = NONE


@dataclasses.dataclass
class Unit:
    name: str
    test: str
    patterns: list

    def files(self, root):
        found = []
        for pattern in self.patterns:
            found += sorted(path for path in root.glob(pattern) if path.is_file())
        return found


def listed_lines(path):
    """Lines of a list file without comments and blanks, with their numbers."""
    if not path.is_file():
        return []
    lines = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if text and not text.startswith("#"):
            lines.append((number, text))
    return lines


def split_fields(path, number, text, count):
    fields = [field.strip() for field in text.split("|")]
    if len(fields) != count or not all(fields):
        raise SystemExit(f"{path}:{number}: expected {count} fields separated by '|'")
    return fields


def read_units(root):
    units = {}
    for number, text in listed_lines(root / UNITS_FILE):
        name, test, patterns = split_fields(UNITS_FILE, number, text, 3)
        units[name] = Unit(name, test, patterns.split())
    return units


def read_waivers(root):
    waivers = {}
    for number, text in listed_lines(root / WAIVERS_FILE):
        mutant, reason = split_fields(WAIVERS_FILE, number, text, 2)
        waivers[mutant] = reason
    if len(waivers) > 2:
        raise SystemExit(f"{WAIVERS_FILE}: at most two survivors may be waived")
    return waivers


METHODS = ("netlist", "rtl", "reset", "merged")


@dataclasses.dataclass
class Proof:
    method: str
    top: str
    sources: list
    parameter_sets: list


def read_equivalent(root):
    """Survivors proved equal to the design: id, method, top module, sources and the parameter sets proved."""
    proofs = {}
    for number, text in listed_lines(root / EQUIVALENT_FILE):
        mutant, method, top, sources, parameters = split_fields(EQUIVALENT_FILE, number, text, 5)
        if method not in METHODS:
            raise SystemExit(f"{EQUIVALENT_FILE}:{number}: method must be one of {', '.join(METHODS)}")
        sets = [] if parameters == "-" else [part.split() for part in parameters.split(";")]
        proofs[mutant] = Proof(method, top, sources.split(), sets or [[]])
    return proofs


def read_table(root):
    path = root / TABLE_FILE
    if not path.is_file():
        return []
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE_FILE}:{number}: expected {len(COLUMNS)} tab-separated columns")
        values = dict(zip(COLUMNS, fields))
        values["line"] = int(values["line"])
        if (values["kill"] == NONE) != (values["build"] == NONE):
            raise SystemExit(f"{TABLE_FILE}:{number}: kill and build must both be given or both be {NONE}")
        rows.append(Row(**values))
    return rows


def write_table(root, rows):
    lines = [TABLE_HEADER + "\t".join(COLUMNS)]
    for row in rows:
        values = dataclasses.asdict(row)
        lines.append("\t".join(str(values[column]) for column in COLUMNS))
    (root / TABLE_FILE).write_text("\n".join(lines) + "\n")


def append_rows(root, rows):
    write_table(root, read_table(root) + rows)
