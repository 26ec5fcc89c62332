#!/usr/bin/env python3
# =============================================================================
# prove.py
# Proves a mutant equivalent to the original with eqy
# =============================================================================
"""Writes the original and the mutated file of one row of the mutant table,
with the package files, into a work folder, and runs an eqy equivalence
check of the named module at each given parameter set. The row counts as
equivalent only when every check ends with exit code 0.
"""

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import find_line  # noqa: E402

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
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    row = next((r for r in csv.DictReader(open(args.table), delimiter="\t") if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"no row {args.id}")
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = find_line(source, row)
    if index is None:
        sys.exit(f"{args.id}: the drawn line is gone")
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
        (work / "gold.sv").write_text("".join(source))
        (work / "gate.sv").write_text("".join(mutated))
        flags = " ".join(f"-G {p}" for p in params.split(",") if p)
        (work / "check.eqy").write_text(EQY.format(packages=" ".join(Path(p).name for p in PACKAGES + args.extra),
                                                   top=args.top, params=flags, depth=args.depth))
        run = subprocess.run(["eqy", "-f", "check.eqy"], cwd=work, capture_output=True, text=True)
        (work / "eqy.log").write_text(run.stdout + run.stderr)
        verdict = "equivalent" if run.returncode == 0 else f"NOT PROVED (exit {run.returncode})"
        print(f"{args.id}  {params or 'default parameters':24s} {verdict}")
        failed = failed or run.returncode != 0
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
