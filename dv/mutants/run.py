#!/usr/bin/env python3
# =============================================================================
# run.py
# Applies each mutant to a copy and runs its test
# =============================================================================
"""A mutant is killed only when its test runs and reports a failure: a failed
check, an assertion or the testbench's cycle watchdog. A copy that does not
build, or a wall-clock time-out, is not a kill. The product files are never
changed; each mutant lives in its own copy of the committed sources under the
output folder.
"""

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COPIED = ["rtl", "dv", "sw"]


def find_line(lines, row):
    """Index of the drawn line: at its number, or else its one exact match."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--list", action="append", required=True, help="test list, may be given more than once")
    parser.add_argument("--units", required=True, help="comma-separated units whose mutants run")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--python", default="python3")
    args = parser.parse_args()

    tests = {t["name"]: t for path in args.list for t in run_tests.read_list(path)}
    baseline = {}
    rows = [r for r in csv.DictReader(open(args.table), delimiter="\t") if r["unit"] in args.units.split(",")]
    unassigned = [r["id"] for r in rows if not r["test"] and not r.get("proof")]
    if unassigned:
        sys.exit("mutants without a test: " + " ".join(unassigned))
    survivors = []
    for row in rows:
        if row.get("proof"):
            print(f"{row['id']}  proved    equivalent by the check of make mutant-proofs")
            continue
        copy = Path(args.out).resolve() / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        copy.mkdir(parents=True)
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", "HEAD"] + COPIED, capture_output=True)
        if archive.returncode != 0:
            sys.exit("cannot export the committed sources: " + archive.stderr.decode(errors="replace"))
        subprocess.run(["tar", "-x", "-C", str(copy)], input=archive.stdout, check=True)
        if not apply(row, copy):
            print(f"{row['id']}  line gone      {row['file']}:{row['line']}")
            survivors.append(row["id"])
            continue
        test = dict(tests[row["test"]])

        # The test must pass on the same sources without the fault
        if row["test"] not in baseline:
            clean = Path(args.out).resolve() / ("baseline_" + row["test"])
            shutil.rmtree(clean, ignore_errors=True)
            clean.mkdir(parents=True)
            subprocess.run(["tar", "-x", "-C", str(clean)], input=archive.stdout, check=True)
            clean_args = argparse.Namespace(out=str(clean / "run"), sim=args.sim, python=args.python)
            baseline[row["test"]] = run_tests.run_one(test, clean_args, root=clean)[1]
        if not baseline[row["test"]]:
            print(f"{row['id']}  NO BASELINE {row['test']:28s} the test fails without the fault")
            survivors.append(row["id"])
            continue
        run_args = argparse.Namespace(out=str(copy / "run"), sim=args.sim, python=args.python)
        _, ok, why, _ = run_tests.run_one(test, run_args, root=copy)
        log = (copy / "run" / test["name"] / "sim.log").read_text(errors="replace")
        ran = "TEST PASSED" in log or "TEST FAILED" in log or "Assertion" in log or "assertion" in log
        killed = (not ok) and ran and "time-out" not in why
        verdict = "killed  " if killed else ("waived  " if row.get("waiver") else "SURVIVED")
        print(f"{row['id']}  {verdict}  {row['test']:28s} {why[:80]}")
        if not killed and not row.get("waiver"):
            survivors.append(row["id"])
    waived = sum(1 for r in rows if r.get("waiver"))
    proved = sum(1 for r in rows if r.get("proof"))
    print(f"{len(rows)} mutants, {len(survivors)} surviving, {proved} proved equivalent, {waived} waived as equivalent")
    sys.exit(1 if survivors else 0)


if __name__ == "__main__":
    main()
