#!/usr/bin/env python3
"""Draw RTL lines with shuf and add one-line mutants for them to the mutant table."""

import argparse
import fnmatch
import re
import subprocess
import sys
import tempfile
from pathlib import Path

import table

# Lines that steer control: state machines, handshakes, counters and comparisons
CONTROL = re.compile(
    r"(state|valid|ready|count|ptr|full|empty|grant|busy|pending|done)|==|!=|<|>|\bif\b|\bcase\b")
SKIP = re.compile(r"^\s*(//|`|import\b|module\b|endmodule|input\b|output\b|inout\b|parameter\b|"
                  r"localparam\b|logic\b|typedef\b|function\b|endfunction|begin\b|end\b|else\b|"
                  r"genvar\b|for\b|always|assign\s+\w+\s*=\s*\w+\s*;|\.|\)|\(|case\b|endcase|default\b)")
NONBLOCKING = re.compile(r"^(\s*[\w.\[\]:+\-' ]+?)\s<=\s")
LITERAL = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'])'([01])(?!\w)|(?<![\w'.\[])(\d+)(?![\w'.])")


def code_part(text):
    return text.split("//")[0].rstrip()


def split_target(code):
    """Return the assignment target with its operator, and the expression after it."""
    match = NONBLOCKING.match(code)
    if match:
        return code[:match.end()], code[match.end():]
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+\-' ]+?\s=\s)", code)
    if match:
        return code[:match.end()], code[match.end():]
    match = re.match(r"^(\s*(if|else if)\s*\()", code)
    if match:
        return code[:match.end()], code[match.end():]
    return "", code


def op_equality(code):
    head, tail = split_target(code)
    for old, new in (("==", "!="), ("!=", "==")):
        if old in tail:
            return head + tail.replace(old, new, 1)
    return None


def op_compare(code):
    head, tail = split_target(code)
    for pattern, new in ((r"\s<=\s", " < "), (r"\s<\s", " <= "), (r"\s>=\s", " > "), (r"\s>\s", " >= ")):
        if re.search(pattern, tail):
            return head + re.sub(pattern, new, tail, count=1)
    return None


def op_constant_bit(code):
    head, tail = split_target(code)
    match = LITERAL.search(tail)
    if not match:
        return None
    if match.group(1):
        width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "X")}[base]
        replacement = f"{width}'{base}{text}"
    elif match.group(4):
        replacement = "'1" if match.group(4) == "0" else "'0"
    else:
        replacement = str(int(match.group(5)) ^ 1)
    return head + tail[:match.start()] + replacement + tail[match.end():]


def op_invert_condition(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
    if not match:
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def op_and_or(code):
    head, tail = split_target(code)
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in tail:
            return head + tail.replace(old, new, 1)
    match = re.search(r"(?<![&|])([&|])(?![&|=])", tail)
    if not match:
        return None
    new = "|" if match.group(1) == "&" else "&"
    return head + tail[:match.start()] + new + tail[match.end():]


def op_plus_minus(code):
    head, tail = split_target(code)
    for old, new in ((" + ", " - "), (" - ", " + ")):
        if old in tail:
            return head + tail.replace(old, new, 1)
    return None


def op_drop_term(code):
    head, tail = split_target(code)
    match = re.search(r"\s(&&|\|\||[&|^+])\s+(!?~?[\w.\[\]':]+(\([^()]*\))?)", tail)
    if not match:
        return None
    return head + tail[:match.start()] + tail[match.end():]


def op_stuck(code, value):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s(?:<=|=)\s)(.+);\s*$", code)
    if not match or re.fullmatch(r"\d*'?[bdh]?[0-9a-fA-F_]+|'[01]", match.group(2).strip()):
        return None
    return f"{match.group(1)}{value};"


OPERATORS = [
    ("swap ==/!=", op_equality),
    ("swap </<=", op_compare),
    ("flip constant bit", op_constant_bit),
    ("invert condition", op_invert_condition),
    ("swap &/|", op_and_or),
    ("swap +/-", op_plus_minus),
    ("drop term", op_drop_term),
    ("stuck at 0", lambda code: op_stuck(code, "'0")),
    ("stuck at 1", lambda code: op_stuck(code, "'1")),
]


def mutations(text):
    code = code_part(text)
    found = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new.strip() != code.strip():
            found.append((name, new))
    return found


def added_lines(root, since):
    """Line numbers of each file that were added or changed after a git revision."""
    result = subprocess.run(["git", "-C", str(root), "diff", "-U0", "--no-color", since, "--", "rtl"],
                            capture_output=True, text=True, check=True)
    added = {}
    path = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            path = None if text == "+++ /dev/null" else text[len("+++ b/"):]
        elif text.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            if not match:
                sys.exit(f"draw: cannot read the diff line {text!r}")
            start, count = int(match.group(1)), int(match.group(2) or 1)
            added.setdefault(path, set()).update(range(start, start + count))
    return added


def candidates(root, unit, added=None, patterns=None):
    """Lines of a unit that some operator can change, split into control and other lines."""
    control, other = [], []
    for path in unit.files(root):
        if patterns and not any(fnmatch.fnmatch(str(path.relative_to(root)), pattern) for pattern in patterns):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if added is not None and number not in added.get(str(path.relative_to(root)), ()):
                continue
            code = code_part(text)
            if not code.strip() or SKIP.match(code) or '"' in code or not mutations(text):
                continue
            entry = f"{path.relative_to(root)}:{number}"
            (control if CONTROL.search(code) else other).append(entry)
    return control, other


def shuffled(lines, seed):
    """Order lines with shuf, its random bytes drawn from the seed so that a draw repeats."""
    with tempfile.NamedTemporaryFile("w") as source:
        source.write((f"basswood-mutants-{seed}\n") * 200000)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(lines) + "\n",
                                capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=table.ROOT, help="tree to draw from")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--seed", default="1", help="seed of the shuf random source")
    parser.add_argument("--since", help="draw only from lines added or changed after this git revision")
    parser.add_argument("--files", nargs="+", help="draw only from files that match these globs")
    args = parser.parse_args()

    units = table.read_units(args.root)
    if not units:
        sys.exit(f"draw: {table.UNITS_FILE} lists no unit")
    rows = table.read_table(args.root)
    taken = {(row.file, row.line) for row in rows}
    added = added_lines(args.root, args.since) if args.since else None
    if added is not None:
        print(f"draw: {sum(len(lines) for lines in added.values())} lines added or changed in "
              f"{len(added)} files since {args.since}")
    next_id = max((int(row.id[1:]) for row in rows), default=0) + 1

    # Pool the lines of all units, control and other apart
    pools = {"control": [], "other": []}
    owner = {}
    for unit in units.values():
        control, other = candidates(args.root, unit, added, args.files)
        pools["control"] += control
        pools["other"] += other
        for entry in control + other:
            owner[entry] = unit
    print(f"draw: {len(pools['control'])} control and {len(pools['other'])} other lines in "
          f"{len(units)} units")

    # Take half from each pool, skipping lines already in the table
    added = []
    orders = {name: iter(shuffled(lines, f"{args.seed}-{name}")) for name, lines in pools.items()}
    wanted = {"control": (args.count + 1) // 2, "other": args.count // 2}
    for kind in ("control", "other"):
        for entry in orders[kind]:
            if wanted[kind] == 0:
                break
            file, number = entry.rsplit(":", 1)
            if (file, int(number)) in taken:
                continue
            text = (args.root / file).read_text().splitlines()[int(number) - 1]
            choices = mutations(text)
            name, new = choices[next_id % len(choices)]
            unit = owner[entry]
            row = table.Row(f"M{next_id:03d}", unit.name, file, int(number), text.strip(), new.strip(),
                            unit.test)
            added.append(row)
            taken.add((file, int(number)))
            wanted[kind] -= 1
            print(f"draw: {row.id} {kind:7} {file}:{number} {name}: {row.old} -> {row.new}")
            next_id += 1
    if any(wanted.values()):
        print(f"draw: not enough lines, short by {sum(wanted.values())}")
    table.append_rows(args.root, added)
    print(f"draw: added {len(added)} rows to {table.TABLE_FILE}")


if __name__ == "__main__":
    main()
