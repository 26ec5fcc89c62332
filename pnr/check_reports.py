#!/usr/bin/env python3
# =============================================================================
# check_reports.py
# Sign-off judgement of one layout run
# =============================================================================
"""Reads the reports of one layout run and fails on a missing file or
section, a line it cannot parse, or any violation: negative setup or hold
slack at a corner, an SPI input path over or under its delay bound or timed
against the clock, a broken slew, load or fan-out limit, an unrouted net or
a router DRC violation."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SPI_PINS = ("spi_sclk", "spi_cs_n", "spi_mosi")
SLACK = re.compile(r"^slack (\w+) +(setup|hold) +(-?\d+\.\d+) tns +(-?\d+\.\d+)$")
SPI = re.compile(r"^spi (\w+) +(max|min) (\w+) +(?:(clocked|none)|"
                 r"arrival +(-?\d+\.\d+) slack +(-?\d+\.\d+) end (\S+))$")
SPI_END = re.compile(r"u_pins_sync/meta_q\\?\[\d+\\?\]")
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


def check_spi(match, problems, spi):
    corner, delay, pin, missing, arrival, slack, end = match.groups()
    key = (corner, delay, pin)
    bound = f"SPI {delay} bound of {pin} at the {corner} corner"
    if key in spi:
        problems.append(f"{bound} reported twice")
    spi[key] = None
    if missing == "clocked":
        problems.append(f"{bound} not applied, the path is timed against clk")
    elif missing == "none":
        problems.append(f"{bound} has no path")
    else:
        spi[key] = float(slack)
        if float(slack) < 0:
            problems.append(f"{bound} missed, arrival {float(arrival):.3f} ns, slack {float(slack):.3f} ns")
        if not SPI_END.search(end):
            problems.append(f"{bound} ends at {end}, not at a first synchronizer flop")


def check_signoff(lines, problems, figures):
    slacks = {}
    spi = {}
    for number, line in enumerate(lines, 1):
        if match := SLACK.match(line):
            corner, check, worst, tns = match.group(1), match.group(2), float(match.group(3)), float(match.group(4))
            slacks[(corner, check)] = worst
            figures[f"{check} {corner}"] = f"{worst:.3f}"
            if worst < 0 or tns < 0:
                problems.append(f"{check} slack {worst:.3f} ns (total {tns:.3f}) at the {corner} corner")
        elif match := SPI.match(line):
            check_spi(match, problems, spi)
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
    for corner in CORNERS:
        for delay in ("max", "min"):
            worst = []
            for pin in SPI_PINS:
                if (corner, delay, pin) not in spi:
                    problems.append(f"no SPI {delay} bound of {pin} for the {corner} corner")
                elif spi[(corner, delay, pin)] is not None:
                    worst.append(spi[(corner, delay, pin)])
            if len(worst) == len(SPI_PINS):
                figures[f"spi {delay} {corner}"] = f"{min(worst):.3f}"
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
