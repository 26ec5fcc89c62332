#!/usr/bin/env python3
# =============================================================================
# unit_counts.py
# Cells and registers of each core unit
# =============================================================================
"""Reads a synthesized netlist with its hierarchy kept and prints, for each
instance below the core, the library cells and registers it contains. Exits
with 1 if the netlist has no core or a module cannot be resolved."""

import re
import sys
from collections import Counter

CELL_PREFIX = "sg13g2_"
REGISTER = re.compile(r"^sg13g2_(df|sdf|dl)")
MODULE = re.compile(r"^module\s+(\\?\S+?)\s*[(;]")
INSTANCE = re.compile(r"^\s+(\\?[A-Za-z_][^\s]*)\s+(\\?[^\s(]+)\s*\($")


def read_modules(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                current = modules.setdefault(match.group(1).lstrip("\\"), [])
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = INSTANCE.match(line)
            if match:
                current.append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\")))
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    cells = Counter()
    for kind, _ in modules[name]:
        if kind.startswith(CELL_PREFIX):
            cells["cells"] += 1
            if REGISTER.match(kind):
                cells["registers"] += 1
        elif kind in modules:
            cells.update(totals(modules, kind, memo))
        else:
            raise SystemExit(f"unknown module {kind} in {name}")
    memo[name] = cells
    return cells


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    modules = read_modules(netlist)
    core = next((kind for kind, inst in modules.get(top, []) if inst == "u_core"), None)
    if core is None:
        raise SystemExit(f"no core instance u_core in {top}")

    memo = {}
    rows = []
    glue = Counter()
    for kind, inst in modules[core]:
        if kind.startswith(CELL_PREFIX):
            glue["cells"] += 1
            glue["registers"] += 1 if REGISTER.match(kind) else 0
        else:
            rows.append((inst, kind.split("$")[0], totals(modules, kind, memo)))
    rows.append(("(core)", core, glue))
    whole = totals(modules, top, memo)

    print(f"{'instance':<18} {'module':<18} {'cells':>8} {'registers':>10}")
    for inst, kind, count in sorted(rows, key=lambda row: -row[2]["cells"]):
        print(f"{inst:<18} {kind:<18} {count['cells']:>8} {count['registers']:>10}")
    print(f"{'total':<18} {top:<18} {whole['cells']:>8} {whole['registers']:>10}")


if __name__ == "__main__":
    main()
