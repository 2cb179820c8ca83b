#!/usr/bin/env python3
"""Prove a surviving mutant equal to the design on the RTL."""

import argparse
import json
import shutil
import subprocess
import sys
from pathlib import Path

import table

# The proof front end lacks $onehot, so spell it out in both copies, as the formal make fragment does
FRONT_END_REWRITES = {
    "rtl/common/bw_secded_dec.sv": ("$onehot(syndrome)",
                                    "(syndrome != '0 && (syndrome & (syndrome - 1'b1)) == '0)"),
}

# Both copies of the module, the mutant's with the row applied
READ = """\
read_slang -Wno-range-oob {params} --top {top} {golden}
rename {top} golden
design -stash golden
read_slang -Wno-range-oob {params} --top {top} {mutant}
rename {top} mutant
design -stash mutant
design -copy-from golden -as golden golden
design -copy-from mutant -as mutant mutant
"""

# Cut both copies at their registers and compare next values and outputs for every state. This
# is stronger than equality from reset, so it suits mutants that keep every register by name.
CUT = """\
proc
opt_clean
expose -evert-dff
miter -equiv -flatten -make_assert golden mutant miter
hierarchy -top miter
opt -full
sat -verify -prove-asserts miter
"""

# Both copies side by side behind one reset cycle, outputs compared in every later cycle. Registers
# that the reset leaves alone start at zero in both copies. RAM contents start free in each copy.
SBY = """\
[options]
mode prove

[engines]
{engine}

[script]
{read}read_verilog -formal pair.sv
prep -top pair
flatten
setundef -zero -init
prep -top pair

[files]
golden/
mutant/
pair.sv
"""


def ports(out, params, top, golden):
    """Name, direction and width of every port of the unchanged module."""
    listing = out / "ports.json"
    command = f"read_slang -Wno-range-oob {params} --top {top} {golden}; write_json {listing}"
    subprocess.run(["yosys", "-m", "slang", "-q", "-p", command], cwd=out, check=True,
                   stdout=subprocess.DEVNULL)
    modules = json.loads(listing.read_text())["modules"]
    module = next(value for name, value in modules.items() if name.split("$")[0] == top)
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def write_pair(out, port_list, reset):
    """Wrapper that holds reset low in the first cycle and asserts equal outputs after it."""
    inputs = [f"    input wire [{width - 1}:0] {name}" for name, direction, width in port_list if direction == "input"]
    lines = ["module pair (", ",\n".join(inputs), ");",
             "  reg first = 1'b1;",
             "  always @(posedge clk) first <= 1'b0;",
             f"  wire reset_in = first ? 1'b0 : {reset};"]
    for copy in ("golden", "mutant"):
        connections = []
        for name, direction, width in port_list:
            if direction == "input":
                connections.append(f".{name}({'reset_in' if name == reset else name})")
            else:
                lines.append(f"  wire [{width - 1}:0] {copy}_{name};")
                connections.append(f".{name}({copy}_{name})")
        lines.append(f"  {copy} u_{copy} ({', '.join(connections)});")
    lines.append("  always @* if (!first) begin")
    lines += [f"    assert (golden_{name} == mutant_{name});" for name, direction, _ in port_list
              if direction == "output"]
    lines += ["  end", "endmodule"]
    (out / "pair.sv").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of dv/tests/cases/mutants/mutants.tsv")
    parser.add_argument("--top", required=True, help="module that holds the mutated line")
    parser.add_argument("--sources", nargs="+", required=True, help="RTL files in order, the mutated one among them")
    parser.add_argument("--param", nargs="*", default=[], help="NAME=VALUE")
    parser.add_argument("--from-reset", action="store_true",
                        help="compare the outputs from reset with a PDR proof instead of cutting at the registers")
    parser.add_argument("--merge", action="store_true",
                        help="with --from-reset, merge the registers that induction proves equal in both copies "
                        "before PDR")
    parser.add_argument("--wall", type=int, default=900, help="wall-clock budget of the proof, s")
    parser.add_argument("--out", type=Path, default=table.ROOT / "build" / "equiv_rtl")
    args = parser.parse_args()

    rows = {row.id: row for row in table.read_table(table.ROOT)}
    if args.id not in rows:
        sys.exit(f"equiv_rtl: {args.id} is not in the table")
    row = rows[args.id]
    if args.merge and not args.from_reset:
        sys.exit("equiv_rtl: --merge needs --from-reset")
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
        if source in FRONT_END_REWRITES:
            before, after = FRONT_END_REWRITES[source]
            if not any(before in line for line in golden):
                sys.exit(f"equiv_rtl: {source} no longer holds '{before}'")
            golden = [line.replace(before, after) for line in golden]
            mutant = [line.replace(before, after) for line in mutant]
        for folder, lines in (("golden", golden), ("mutant", mutant)):
            target = out / folder / source
            target.parent.mkdir(parents=True, exist_ok=True)
            target.write_text("".join(lines))
            copies[folder].append(str(target))

    params = " ".join(f"-G {item}" for item in args.param)
    golden = " ".join(str(Path(path).relative_to(out)) for path in copies["golden"])
    mutant = " ".join(str(Path(path).relative_to(out)) for path in copies["mutant"])
    how = "from reset" if args.from_reset else "cut at the registers"
    if args.merge:
        how += ", equal registers merged first"
    print(f"equiv_rtl: {row.id} {args.top} {args.param and ' '.join(args.param) or 'default parameters'}, {how}",
          flush=True)

    # Prove the outputs equal from reset, or every paired signal equal in any state
    if args.from_reset:
        write_pair(out, ports(out, params, args.top, golden), "rst_n")
        read = READ.format(params=params, top=args.top, golden=golden, mutant=mutant)
        # Merge with ABC's scorr where PDR alone would have to learn every pair of equal RAM bits
        engine = "abc scorr; pdr" if args.merge else "abc pdr"
        (out / "pair.sby").write_text(SBY.format(read=read, engine=engine))
        command = ["sby", "-f", "pair.sby"]
        passed = "DONE (PASS"
    else:
        (out / "equiv.ys").write_text(READ.format(params=params, top=args.top, golden=golden, mutant=mutant) + CUT)
        command = ["yosys", "-m", "slang", "equiv.ys"]
        passed = "SAT proof finished - no model found: SUCCESS!"
    log = out / "equiv.log"
    try:
        with open(log, "w") as output:
            status = subprocess.run(command, cwd=out, stdout=output, stderr=subprocess.STDOUT,
                                    timeout=args.wall).returncode
    except subprocess.TimeoutExpired:
        print(f"equiv_rtl: {row.id} undecided after {args.wall} s, see {log}")
        return 1
    proved = status == 0 and passed in log.read_text()
    print(f"equiv_rtl: {row.id} {'equal' if proved else 'not proved'} (exit {status}, {log})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
