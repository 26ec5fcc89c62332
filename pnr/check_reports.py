#!/usr/bin/env python3
# =============================================================================
# check_reports.py
# Sign-off judgement of one layout run
# =============================================================================
"""Reads the reports of one layout run and fails on a missing file or
section, a line it cannot parse, or any violation: negative setup or hold
slack at a corner, a broken slew, load or fan-out limit, an unrouted net or
a router DRC violation."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SLACK = re.compile(r"^slack (\w+) +(setup|hold) +(-?\d+\.\d+) tns +(-?\d+\.\d+)$")
LIMITS = re.compile(r"^limits slew (\d+) capacitance (\d+) fanout (\d+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
FINISH_SECTIONS = ("finish report_tns", "finish report_wns", "finish report_worst_slack",
                   "finish report_checks -path_delay min", "finish report_checks -path_delay max")

# Router DRC report: each violation opens with its type, then sources,
# optional congestion notes and one box
DRC_TYPE = re.compile(r"^violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs:.*|congestion information:.*|comment:.*|"
                        r"bbox = \( -?[\d.]+, -?[\d.]+ \) - \( -?[\d.]+, -?[\d.]+ \) on Layer \S+)$")


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing {path}")
        return None
    return path.read_text().splitlines()


def check_signoff(lines, problems, figures):
    slacks = {}
    for number, line in enumerate(lines, 1):
        if match := SLACK.match(line):
            corner, check, worst, tns = match.group(1), match.group(2), float(match.group(3)), float(match.group(4))
            slacks[(corner, check)] = worst
            figures[f"{check} {corner}"] = f"{worst:.3f}"
            if worst < 0 or tns < 0:
                problems.append(f"{check} slack {worst:.3f} ns (total {tns:.3f}) at the {corner} corner")
        elif match := LIMITS.match(line):
            figures["limits"] = "slew {} capacitance {} fanout {}".format(*match.groups())
            for name, count in zip(("slew", "capacitance", "fanout"), match.groups()):
                if int(count):
                    problems.append(f"{count} nets over the {name} limit")
        elif match := NETS.match(line):
            figures["nets"] = match.group(1)
            figures["unrouted"] = match.group(2)
            if int(match.group(2)):
                problems.append(f"{match.group(2)} of {match.group(1)} nets unrouted")
        elif line == "end":
            figures["end"] = "yes"
        else:
            problems.append(f"sign-off report line {number} not parsed: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                problems.append(f"no {check} slack for the {corner} corner")
    for key in ("limits", "nets", "end"):
        if key not in figures:
            problems.append(f"sign-off report has no '{key}' line")


def check_drc(lines, problems, figures):
    count = 0
    for number, line in enumerate(lines, 1):
        if DRC_TYPE.match(line):
            count += 1
        elif not DRC_DETAIL.match(line) and line.strip():
            problems.append(f"router DRC report line {number} not parsed: {line!r}")
    figures["drc"] = str(count)
    if count:
        problems.append(f"{count} router DRC violations")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="work folder of the layout run")
    parser.add_argument("--design", required=True, help="design nickname of the run")
    parser.add_argument("--platform", default="ihp-sg13g2")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    tail = Path(args.platform) / args.design / args.variant
    reports = Path(args.work) / "reports" / tail
    results = Path(args.work) / "results" / tail
    problems = []
    figures = {}

    for name in ("6_final.v", "6_final.def", "6_final.gds"):
        if not (results / name).is_file() or (results / name).stat().st_size == 0:
            problems.append(f"missing result {results / name}")

    finish = read(reports / "6_finish.rpt", problems)
    if finish is not None:
        for section in FINISH_SECTIONS:
            if section not in finish:
                problems.append(f"final report has no section '{section}'")

    signoff = read(reports / "6_signoff.rpt", problems)
    if signoff is not None:
        check_signoff(signoff, problems, figures)

    drc = read(reports / "5_route_drc.rpt", problems)
    if drc is not None:
        check_drc(drc, problems, figures)

    print(f"{args.design}: " + ", ".join(f"{key} {value}" for key, value in figures.items() if key != "end"))
    for problem in problems:
        print(f"{args.design}: FAIL {problem}")
    if problems:
        return 1
    print(f"{args.design}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
