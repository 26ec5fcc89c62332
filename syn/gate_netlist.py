#!/usr/bin/env python3
# =============================================================================
# gate_netlist.py
# Netlist copy with prefixed module names
# =============================================================================
"""Writes a copy of a synthesized netlist in which every module it defines
carries a prefix, so that the netlist and the RTL can be simulated together."""

import re
import sys

PREFIX = "gates_"
MODULE = re.compile(r"^module\s+\\?([^\s(;]+)")
INSTANCE = re.compile(r"^(\s+)\\?([^\s(]+)(\s+\\?[^\s(]+\s*\()$")


def main():
    source, target = sys.argv[1], sys.argv[2]
    lines = open(source).read().splitlines()
    names = {match.group(1) for match in map(MODULE.match, lines) if match}
    if not names:
        raise SystemExit(f"no module in {source}")

    out = []
    for line in lines:
        match = MODULE.match(line)
        if match:
            line = f"module {PREFIX}{match.group(1)} " + line[match.end():].lstrip()
        else:
            match = INSTANCE.match(line)
            if match and match.group(2) in names:
                line = f"{match.group(1)}{PREFIX}{match.group(2)}{match.group(3)}"
        out.append(line)
    open(target, "w").write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
