#!/usr/bin/env python3
# =============================================================================
# prove.py
# Proves a mutant equivalent to the original with eqy
# =============================================================================
"""Writes the original and the mutated file of one row of the mutant table,
with the package files, into a work folder, and checks the named module for
equivalence at each given parameter set. The row counts as equivalent only
when every check ends with exit code 0.

By default eqy compares the two designs partition by partition, with every
unmatched register free at the start. A mutant that differs only in states
that reset cannot reach (a flag left set where nothing reads it) fails that
check, so --from-reset instead proves a miter of the two whole modules with
PDR, both started from the state one reset cycle leaves and with the
registers that have no reset at zero in both.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import locate  # noqa: E402

PACKAGES = ["rtl/nsd_pkg.sv", "rtl/nsd_reg_pkg.sv"]

EQY = """[gold]
read_slang {packages} gold.sv --top {top} {params}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang {packages} gate.sv --top {top} {params} -Wno-error=index-oob
prep -top {top}
memory_map
opt_clean

[script]
async2sync

[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""

MITER = """[options]
mode prove

[engines]
abc pdr

[script]
read_slang {params} --top nsd_gold --top nsd_gate {packages} gold.sv gate.sv
proc
memory_map
opt_clean
miter -equiv -flatten -make_assert nsd_gold nsd_gate miter
hierarchy -top miter
sim -clock in_{clock} -resetn in_{reset} -rstlen 1 -n 1 -w miter
setundef -init -zero

[files]
{files}
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--id", required=True)
    parser.add_argument("--top", required=True, help="module of the mutated file")
    parser.add_argument("--params", action="append", default=[""],
                        help="parameter set such as 'NUM_ELEMENTS=4'; may be given more than once")
    parser.add_argument("--with", dest="extra", action="append", default=[],
                        help="another RTL file that the module instantiates")
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--from-reset", action="store_true", help="prove a miter from reset with PDR")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n", help="active-low reset of the module")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    row = next((r for r in csv.DictReader(open(args.table), delimiter="\t") if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"no row {args.id}")
    path, index = locate(row, ROOT)
    if path is None:
        sys.exit(f"{args.id}: the drawn line is gone")
    source = path.read_text().splitlines(keepends=True)
    indent = source[index][:len(source[index]) - len(source[index].lstrip())]
    mutated = source[:index] + [indent + row["new"] + "\n"] + source[index + 1:]

    failed = False
    sets = [p for p in args.params if p] or [""]
    for number, params in enumerate(sets):
        work = Path(args.out).resolve() / f"{args.id}_{number}"
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        for package in PACKAGES + args.extra:
            shutil.copy(ROOT / package, work)
        names = [Path(p).name for p in PACKAGES + args.extra]
        flags = " ".join(f"-G {p}" for p in params.split(",") if p)
        if args.from_reset:
            top = re.compile(rf"^module\s+{args.top}\b", re.M)
            (work / "gold.sv").write_text(top.sub("module nsd_gold", "".join(source), count=1))
            (work / "gate.sv").write_text(top.sub("module nsd_gate", "".join(mutated), count=1))
            (work / "check.sby").write_text(MITER.format(
                params=flags, packages=" ".join(names), clock=args.clock, reset=args.reset,
                files="\n".join(names + ["gold.sv", "gate.sv"])))
            command = ["sby", "-f", "check.sby"]
        else:
            (work / "gold.sv").write_text("".join(source))
            (work / "gate.sv").write_text("".join(mutated))
            (work / "check.eqy").write_text(EQY.format(packages=" ".join(names), top=args.top, params=flags,
                                                       depth=args.depth))
            command = ["eqy", "-f", "check.eqy"]
        run = subprocess.run(command, cwd=work, capture_output=True, text=True)
        (work / "check.log").write_text(run.stdout + run.stderr)
        verdict = "equivalent" if run.returncode == 0 else f"NOT PROVED (exit {run.returncode})"
        print(f"{args.id}  {params or 'default parameters':24s} {verdict}")
        failed = failed or run.returncode != 0
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
