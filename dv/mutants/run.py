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
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import run_tests  # noqa: E402
from draw import UNITS  # noqa: E402

COPIED = ["rtl", "dv", "sw"]


def find_line(lines, row):
    """Index of the drawn line: at its number, or else its one exact match."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def locate(row, root):
    """File and line index of a row under root. The drawn file comes first;
    when the line has left it, the row follows its text to the one file of
    the same unit that holds it exactly once."""
    path = root / row["file"]
    if path.exists():
        index = find_line(path.read_text().splitlines(), row)
        if index is not None:
            return path, index
    found = []
    for pattern in UNITS.get(row["unit"], []):
        for other in sorted(root.glob(pattern)):
            if other == path:
                continue
            lines = other.read_text().splitlines()
            hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            found += [(other, i) for i in hits]
    return found[0] if len(found) == 1 else (None, None)


def apply(row, copy):
    path, index = locate(row, copy)
    if path is None:
        return False
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def export(archive, folder):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    subprocess.run(["tar", "-x", "-C", str(folder)], input=archive, check=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--list", action="append", required=True, help="test list, may be given more than once")
    parser.add_argument("--units", required=True, help="comma-separated units whose mutants run")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--python", default="python3")
    args = parser.parse_args()

    tests = {t["name"]: t for path in args.list for t in run_tests.read_list(path)}
    rows = [r for r in csv.DictReader(open(args.table), delimiter="\t") if r["unit"] in args.units.split(",")]
    unassigned = [r["id"] for r in rows if not r["test"] and not r.get("proof")]
    if unassigned:
        sys.exit("mutants without a test: " + " ".join(unassigned))
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", "HEAD"] + COPIED, capture_output=True)
    if archive.returncode != 0:
        sys.exit("cannot export the committed sources: " + archive.stderr.decode(errors="replace"))
    out = Path(args.out).resolve()

    # Every test must pass on the same sources without a fault
    def baseline(name):
        clean = out / ("baseline_" + name)
        export(archive.stdout, clean)
        clean_args = argparse.Namespace(out=str(clean / "run"), sim=args.sim, python=args.python, timeout_scale=1.0)
        return name, run_tests.run_one(dict(tests[name]), clean_args, {}, root=clean)[1] == "pass"

    needed = sorted({r["test"] for r in rows if not r.get("proof")})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        passing = dict(pool.map(baseline, needed))

    def mutant(row):
        if row.get("proof"):
            return row, "proved", "equivalent by the check of make mutant-proofs"
        if not passing[row["test"]]:
            return row, "NO BASELINE", "the test fails without the fault"
        copy = out / row["id"]
        export(archive.stdout, copy)
        if not apply(row, copy):
            return row, "LINE GONE", f"{row['file']}:{row['line']}"
        run_args = argparse.Namespace(out=str(copy / "run"), sim=args.sim, python=args.python, timeout_scale=1.0)
        _, result, why, _, _ = run_tests.run_one(dict(tests[row["test"]]), run_args, {}, root=copy)
        ok = result == "pass"
        log = (copy / "run" / row["test"] / "sim.log").read_text(errors="replace")
        ran = "TEST PASSED" in log or "TEST FAILED" in log or "Assertion" in log or "assertion" in log
        if (not ok) and ran and "time-out" not in why:
            return row, "killed", why
        return row, "waived" if row.get("waiver") else "SURVIVED", why

    survivors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, why in pool.map(mutant, rows):
            print(f"{row['id']}  {verdict:11s} {row['test']:28s} {why[:80]}", flush=True)
            if verdict not in ("killed", "proved", "waived"):
                survivors.append(row["id"])

    waived = sum(1 for r in rows if r.get("waiver"))
    proved = sum(1 for r in rows if r.get("proof"))
    print(f"{len(rows)} mutants, {len(survivors)} surviving, {proved} proved equivalent, {waived} waived as equivalent")
    sys.exit(1 if survivors else 0)


if __name__ == "__main__":
    main()
