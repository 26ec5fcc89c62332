#!/usr/bin/env python3
# =============================================================================
# accuracy_tail.py
# Worst r3 error by level over the runs of a seed sweep
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 0.125

WINDOW_LINE = re.compile(r"^(\S+): window (\d+) at ([0-9.]+) of full scale, p (\d+), level p (\d+), "
                         r"r3 ([0-9.]+) LSB-equivalent from the fit$")
COUNT_LINE = re.compile(r"^(\S+): (\d+) solved windows measured$")
END_LINE = re.compile(r"^TEST (PASSED|FAILED) ")
LABEL = re.compile(r"^(\S+)_(dpd\d)_s(\d+)$")

# Failures after which a run holds fewer windows than its test asks for
SHORT_RUN = re.compile(r"(closed \d+ of \d+ windows|no double-precision fit|sequence numbers repeat|"
                       r"of \d+ drops ran)")


# -----------------------------------------------------------------------------
# Logs
# -----------------------------------------------------------------------------
def read_run(log):
    """Windows of one run as (level, p, level p, error), or None when the run
    did not end, stopped short, measured nothing or disagrees with its own
    count."""
    windows = []
    counts = []
    ends = 0
    for line in log.read_text(errors="replace").splitlines():
        match = WINDOW_LINE.match(line)
        if match:
            windows.append((match[3], int(match[4]), int(match[5]), float(match[6])))
            continue
        match = COUNT_LINE.match(line)
        if match:
            counts.append(int(match[2]))
        if END_LINE.match(line):
            ends += 1
        if SHORT_RUN.search(line):
            return None
    if ends != 1 or len(counts) != 1 or counts[0] != len(windows) or not windows:
        return None
    return windows


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
class Tally:
    def __init__(self):
        self.runs = set()
        self.windows = 0
        self.coarse = 0
        self.finer = 0
        self.over = 0
        self.worst_own = 0.0
        self.worst_coarse = 0.0

    def add(self, run, p, level_p, error):
        self.runs.add(run)
        self.windows += 1
        self.over += error > TARGET
        if p == level_p - 1:
            self.coarse += 1
            self.worst_coarse = max(self.worst_coarse, error)
        else:
            self.finer += p > level_p
            self.worst_own = max(self.worst_own, error)

    def row(self, key):
        worst = max(self.worst_own, self.worst_coarse)
        return (f"{key:34s} {len(self.runs):5d} {self.windows:8d} {self.coarse:7d} {self.finer:6d} "
                f"{self.over / self.windows * 100:7.1f} {self.worst_own:8.4f} {self.worst_coarse:8.4f} "
                f"{worst:8.4f}")


HEADER = (f"{'':34s} {'runs':>5s} {'windows':>8s} {'p - 1':>7s} {'p + 1':>6s} {'> 1/8 %':>7s} "
          f"{'worst p':>8s} {'p - 1':>8s} {'worst':>8s}")


def main():
    parser = argparse.ArgumentParser(description="worst r3 error by level over a seed sweep")
    parser.add_argument("runs", help="output folder of the sweep, with results.tsv")
    parser.add_argument("--out", help="file for the table, besides standard output")
    parser.add_argument("--seeds", type=int, required=True, help="runs expected of every test and build")
    args = parser.parse_args()

    folder = Path(args.runs)
    results = folder / "results.tsv"
    if not results.is_file():
        sys.exit(f"{results}: missing, so the sweep did not finish")

    by_level = defaultdict(Tally)
    by_test = defaultdict(Tally)
    incomplete = []
    outcomes = defaultdict(int)
    runs_of = defaultdict(set)
    for row in results.read_text().splitlines():
        label, outcome = row.split("\t")[:2]
        match = LABEL.match(label)
        if not match:
            sys.exit(f"{results}: run {label} is not named TEST_BUILD_sSEED")
        test, build = match[1], match[2]
        if label in runs_of[(test, build)]:
            sys.exit(f"{results}: run {label} appears twice")
        runs_of[(test, build)].add(label)
        outcomes[outcome] += 1
        log = folder / label / "sim.log"
        windows = read_run(log) if log.is_file() else None
        if windows is None:
            incomplete.append(label)
            continue
        for level, p, level_p, error in windows:
            by_level[(build, level)].add(label, p, level_p, error)
            by_test[(build, level, test)].add(label, p, level_p, error)

    lines = [f"{sum(outcomes.values())} runs ({', '.join(f'{n} {k}' for k, n in sorted(outcomes.items()))} "
             f"against the tests' own bounds), N = 4,096",
             "p - 1: windows solved one step below the scale of their nominal level; p + 1: one step above",
             "errors in LSB-equivalents from the double-precision fit of each window's own pairs",
             "", "By level", HEADER]
    for (build, level), tally in sorted(by_level.items(), key=lambda item: (item[0][0], -float(item[0][1]))):
        lines.append(tally.row(f"{build} at {level} of full scale"))
    lines += ["", "By level and test", HEADER]
    for (build, level, test), tally in sorted(by_test.items(),
                                              key=lambda item: (item[0][0], -float(item[0][1]), item[0][2])):
        lines.append(tally.row(f"{build} {level} {test}"))
    if incomplete:
        lines += ["", f"{len(incomplete)} runs without a complete measurement: {' '.join(sorted(incomplete))}"]
    short = [f"{test}_{build} ({len(runs)})" for (test, build), runs in sorted(runs_of.items())
             if len(runs) != args.seeds]
    if short:
        lines += ["", f"tests without {args.seeds} runs: {' '.join(short)}"]
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.out:
        Path(args.out).write_text(text)
    if incomplete or short or not by_level:
        sys.exit(1)


if __name__ == "__main__":
    main()
