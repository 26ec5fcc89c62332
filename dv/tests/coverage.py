#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Line, branch and cover-point figures of the Verilator runs
# =============================================================================
"""Reads the coverage.dat of every test folder under --runs, adds the counts
of each RTL coverage point over all tests, instances and builds, and reports
line and branch coverage per file and in total, and the hit count of every
cover point (covergroup bins and cover properties of the testbench).

Line points are Verilator's line points, one per block of statements. Branch
points are Verilator's branch points and the line points that stand for an
arm of an if, else or case item. A point is counted once per source position, so it is hit when any
instance in any build hit it.

The exclusions file holds tab-separated rows:

    line    FILE-GLOB   SOURCE-TEXT   REASON
    cover   NAME-GLOB   -             REASON

A line row takes out every line and branch point that starts on a line whose
stripped text equals SOURCE-TEXT, in any file that matches the glob, so it
follows its line when the RTL moves or is split. A cover row allows the named
cover points to stay at zero. Every row needs a reason, and a row that no
longer matches anything fails the check, as do a missing or unreadable data
file and a figure under --min. A test that failed in the run (--results) may
lack its data, because Verilator writes none when a test stops on $fatal, and
the report names every such test.
"""

import argparse
import fnmatch
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BRANCH_ARMS = {"if", "else", "elsif", "case", "branch"}


def read_data(path):
    points = []
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if not line.startswith("C '"):
            continue
        try:
            body, count = line[3:].rsplit("' ", 1)
            fields = dict(field.split("\x02", 1) for field in body.split("\x01") if field)
            points.append((fields, int(count)))
        except ValueError:
            sys.exit(f"{path}:{number}: unparsed coverage line")
    return points


def rtl_name(file_name):
    """Path under rtl/ of a source file, or None for testbench files."""
    parts = Path(file_name).parts
    if "rtl" not in parts:
        return None
    return "/".join(parts[len(parts) - 1 - parts[::-1].index("rtl"):])


def read_exclusions(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("\t") if f.strip()]
        if len(fields) != 4 or fields[0] not in ("line", "cover"):
            sys.exit(f"{path}:{number}: expected KIND, GLOB, TEXT and REASON separated by tabs")
        rows.append({"kind": fields[0], "glob": fields[1], "text": fields[2], "reason": fields[3],
                     "where": f"{path}:{number}", "used": 0})
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="folder with one sub-folder per test")
    parser.add_argument("--results", required=True, help="results.tsv of the run")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, required=True, help="least line and branch percentage")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    files = sorted(Path(args.runs).glob("*/coverage.dat"))
    tests = sorted(p.name for p in Path(args.runs).iterdir() if p.is_dir()) if Path(args.runs).is_dir() else []
    if not files:
        sys.exit(f"no coverage data under {args.runs}")
    failed = set()
    for number, line in enumerate(Path(args.results).read_text().splitlines(), 1):
        fields = line.split("\t")
        if len(fields) < 2 or fields[1] not in ("pass", "fail"):
            sys.exit(f"{args.results}:{number}: unreadable result line")
        if fields[1] == "fail":
            failed.add(fields[0])
    missing = sorted(set(tests) - {f.parent.name for f in files})
    if set(missing) - failed:
        sys.exit("passed tests without coverage data: " + " ".join(sorted(set(missing) - failed)))
    exclusions = read_exclusions(args.exclude)

    # Counts per source position
    code = defaultdict(int)
    covers = defaultdict(int)
    for path in files:
        for fields, count in read_data(path):
            kind = fields.get("t", "")
            if kind in ("covergroup", "user"):
                # One name per bin or property, summed over instances and builds
                if kind == "user":
                    module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
                    name = module + "." + fields.get("o", "?")
                    if fields.get("o", "cover") == "cover":
                        name += "@" + fields.get("l", "?")
                else:
                    name = fields.get("h", "?")
                covers[name] += count
                continue
            if kind not in ("line", "branch"):
                continue
            name = rtl_name(fields.get("f", ""))
            if name is None:
                continue
            arm = fields.get("o", "")
            position = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), arm)
            if kind == "line":
                code[("line",) + position] += count
            if kind == "branch" or arm in BRANCH_ARMS:
                code[("branch",) + position] += count

    # Exclusions by source text
    text_cache = {}

    def source_line(name, number):
        if name not in text_cache:
            path = ROOT / name
            text_cache[name] = path.read_text().splitlines() if path.exists() else []
        lines = text_cache[name]
        return lines[number - 1].strip() if 0 < number <= len(lines) else ""

    excluded = {}
    for key in code:
        _, name, number, _, _ = key
        for row in exclusions:
            if row["kind"] == "line" and fnmatch.fnmatch(name, row["glob"]) \
                    and source_line(name, number) == row["text"]:
                excluded[key] = row
                row["used"] += 1
                break

    # Figures per file and in total
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    report = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for key, count in sorted(code.items()):
        metric, name, number, column, arm = key
        if key in excluded:
            continue
        per_file[name][metric][1] += 1
        totals[metric][1] += 1
        if count > 0:
            per_file[name][metric][0] += 1
            totals[metric][0] += 1
        else:
            missed.append(f"{metric:6s} {name}:{number}:{column} {arm:6s} {source_line(name, number)}")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    report.append(f"{len(files)} tests read from {args.runs}")
    if missing:
        report.append(f"{len(missing)} failed tests left no coverage data: " + " ".join(missing))
    report.append("")
    report.append(f"{'File':32s} {'Lines':>16s} {'Branches':>16s}")
    for name in sorted(per_file):
        line, branch = per_file[name]["line"], per_file[name]["branch"]
        report.append(f"{name:32s} {line[0]:5d}/{line[1]:5d} {percent(line):5.1f}% "
                      f"{branch[0]:5d}/{branch[1]:5d} {percent(branch):5.1f}%")
    report.append(f"{'Total':32s} {totals['line'][0]:5d}/{totals['line'][1]:5d} {percent(totals['line']):5.1f}% "
                  f"{totals['branch'][0]:5d}/{totals['branch'][1]:5d} {percent(totals['branch']):5.1f}%")
    report.append(f"Excluded points: {len(excluded)}")
    report.append("")
    report.append("Cover points")
    uncovered = []
    for name, count in sorted(covers.items()):
        waiver = next((r for r in exclusions if r["kind"] == "cover" and fnmatch.fnmatch(name, r["glob"])), None)
        note = ""
        if count == 0 and waiver:
            waiver["used"] += 1
            note = "  (allowed: " + waiver["reason"] + ")"
        elif count == 0:
            uncovered.append(name)
            note = "  NOT HIT"
        report.append(f"{count:12d}  {name}{note}")
    report.append("")
    report.append("Points not hit")
    report.extend(missed)

    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report[:report.index("Points not hit")]))
    print(f"Report with the {len(missed)} points not hit: {out / 'report.txt'}")

    failures = []
    for metric in ("line", "branch"):
        if percent(totals[metric]) < args.min:
            failures.append(f"{metric} coverage {percent(totals[metric]):.1f}% is below {args.min:g}%")
    if not totals["line"][1] or not totals["branch"][1]:
        failures.append("no line or branch points of the RTL in the coverage data")
    if not covers:
        failures.append("no cover points in the coverage data")
    failures += [f"cover point {name} not hit" for name in uncovered]
    failures += [f"{row['where']}: exclusion matches nothing" for row in exclusions
                 if row["kind"] == "line" and not row["used"]]
    for failure in failures:
        print("FAIL " + failure)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
