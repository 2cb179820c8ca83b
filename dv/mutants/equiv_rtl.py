#!/usr/bin/env python3
"""Prove a surviving mutant equal to the design on the RTL with Yosys, cut at its registers."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

import table

# Cut both copies at their registers and compare next values and outputs for every state. This
# is stronger than equality from reset, so it suits mutants that keep every register by name.
SCRIPT = """\
read_slang -Wno-range-oob {params} --top {top} {golden}
rename {top} golden
design -stash golden
read_slang -Wno-range-oob {params} --top {top} {mutant}
rename {top} mutant
design -stash mutant
design -copy-from golden -as golden golden
design -copy-from mutant -as mutant mutant
proc
opt_clean
expose -evert-dff
miter -equiv -flatten -make_assert golden mutant miter
hierarchy -top miter
opt -full
sat -verify -prove-asserts miter
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of dv/mutants/mutants.tsv")
    parser.add_argument("--top", required=True, help="module that holds the mutated line")
    parser.add_argument("--sources", nargs="+", required=True, help="RTL files in order, the mutated one among them")
    parser.add_argument("--param", nargs="*", default=[], help="NAME=VALUE")
    parser.add_argument("--wall", type=int, default=900, help="wall-clock budget of the proof, s")
    parser.add_argument("--out", type=Path, default=table.ROOT / "build" / "equiv_rtl")
    args = parser.parse_args()

    rows = {row.id: row for row in table.read_table(table.ROOT)}
    if args.id not in rows:
        sys.exit(f"equiv_rtl: {args.id} is not in the table")
    row = rows[args.id]
    if row.file not in args.sources:
        sys.exit(f"equiv_rtl: {row.file} is not among the sources")
    out = (args.out / row.id).resolve()
    shutil.rmtree(out, ignore_errors=True)

    # Copy the sources, with the row applied to the mutant's copy
    copies = {"golden": [], "mutant": []}
    for source in args.sources:
        golden = (table.ROOT / source).read_text().splitlines(keepends=True)
        mutant = list(golden)
        if source == row.file:
            if row.line > len(golden) or golden[row.line - 1].strip() != row.old:
                sys.exit(f"equiv_rtl: line {row.line} of {row.file} no longer reads '{row.old}'")
            text = golden[row.line - 1]
            mutant[row.line - 1] = text[:len(text) - len(text.lstrip())] + row.new + "\n"
        for folder, lines in (("golden", golden), ("mutant", mutant)):
            target = out / folder / source
            target.parent.mkdir(parents=True, exist_ok=True)
            target.write_text("".join(lines))
            copies[folder].append(str(target))

    # Prove every paired signal equal
    script = out / "equiv.ys"
    script.write_text(SCRIPT.format(params=" ".join(f"-G {item}" for item in args.param), top=args.top,
                                    golden=" ".join(copies["golden"]), mutant=" ".join(copies["mutant"])))
    log = out / "equiv.log"
    print(f"equiv_rtl: {row.id} {args.top} {' '.join(args.param) or 'default parameters'}", flush=True)
    try:
        status = subprocess.run(["yosys", "-m", "slang", "-q", "-l", str(log), str(script)], cwd=out,
                                stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, timeout=args.wall).returncode
    except subprocess.TimeoutExpired:
        print(f"equiv_rtl: {row.id} undecided after {args.wall} s, see {log}")
        return 1
    text = log.read_text() if log.is_file() else ""
    proved = status == 0 and "SAT proof finished - no model found: SUCCESS!" in text
    print(f"equiv_rtl: {row.id} {'equal' if proved else 'not proved'} (exit {status}, {log})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
