#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws mutant lines across the units and picks their faults
# =============================================================================
"""Adds rows to the mutant table. Candidate lines are RTL statements that hold
an operator of the fixed list below. Each unit gets its share of the total in
proportion to its candidate lines, half of them in control logic (lines that
assign or test a state, flag, valid, enable, count or pointer) and half in the
datapath. The lines are drawn with shuf from a fixed random source, so a draw
is repeatable. Rows already in the table are kept, and a line is never drawn
twice.

With --live N the script instead tops the table up to N live rows, those that
a test is meant to kill (no proof and no waiver). Each added row goes to the
unit furthest below its share of N, and to control or datapath, whichever
has fewer live rows, so that the live rows come as close to half in control
logic as rows that are only added allow.
"""

import argparse
import csv
import hashlib
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    ("&&", "||"), ("||", "&&"), (" + ", " - "), (" - ", " + "), ("<<<", "<<"), (">>>", ">>"),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("!", ""), ("~", ""), (" & ", " | "), (" | ", " & "),
]

UNITS = {
    "frontend": ["rtl/nsd_obs_frontend.sv", "rtl/nsd_fe_*.sv"],
    "qualifier": ["rtl/nsd_qualifier.sv", "rtl/nsd_qual_*.sv"],
    "correlation": ["rtl/nsd_corr.sv"],
    "solver": ["rtl/nsd_solver.sv", "rtl/nsd_solver_*.sv", "rtl/nsd_mul24.sv", "rtl/nsd_div_radix4.sv"],
    "controller": ["rtl/nsd_coef_ctrl.sv", "rtl/nsd_coef_update.sv", "rtl/nsd_ctrl_*.sv"],
    "sequencer": ["rtl/nsd_sequencer.sv", "rtl/nsd_seq_*.sv"],
    "skew_search": ["rtl/nsd_skew_search.sv"],
    "registers": ["rtl/nsd_regs.sv", "rtl/nsd_regs_*.sv", "rtl/nsd_spi_slave.sv"],
}

CONTROL = re.compile(r"(state|valid|_en\b|enable|busy|pending|count|cnt|ptr|open|abort|first|last|"
                     r"grant|mode|load|hold|accept|start|done|ready|flag)", re.IGNORECASE)
STATEMENT = re.compile(r"(<=|=|\?|\bif\b|\bcase\b)")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "proof", "waiver"]


def candidates(files):
    rows = []
    for path in files:
        in_comment = False
        in_reset = False
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if "/*" in code:
                in_comment = True
            if in_comment:
                in_comment = "*/" not in code
                continue
            # Reset branches only load constants, so their lines are passed over
            if re.search(r"if\s*\(\s*!\s*rst_n\s*\)", code):
                in_reset = True
                continue
            if in_reset:
                in_reset = "end else" not in code
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith(("logic", "input", "output", "localparam", "parameter",
                                                    "typedef", "import", "module", "assert", "`")):
                continue
            if not STATEMENT.search(code):
                continue
            nba = re.match(r"\s*(\w+'?\w*\s*:\s*)?[\w\[\]\.+\-]+\s*<=", code)
            head, body = (code[:nba.end()], code[nba.end():]) if nba else ("", code)
            for old, new in OPERATORS:
                if old in body:
                    kind = "control" if CONTROL.search(code) else "data"
                    mutated = head + body.replace(old, new, 1) + text[len(code):]
                    rows.append((path, number, text, mutated, kind))
                    break
    return rows


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096)))
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=lines,
                         capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def next_id(rows):
    """Row ids are never reused, so a new row takes the number after the highest"""
    return f"M{max((int(r['id'][1:]) for r in rows), default=0) + 1:02d}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--units", default=",".join(UNITS), help="units to draw for")
    parser.add_argument("--seed", default="nisida")
    parser.add_argument("--live", type=int, default=0, help="top up to this many live rows")
    args = parser.parse_args()

    table = Path(args.table)
    rows = list(csv.DictReader(table.open(), delimiter="\t")) if table.exists() else []
    taken = {(r["file"], r["line"]) for r in rows}

    per_unit = {}
    for unit, patterns in UNITS.items():
        files = sorted({str(p.relative_to(ROOT)) for pat in patterns for p in ROOT.glob(pat)})
        per_unit[unit] = candidates(files)
    total_lines = sum(len(v) for v in per_unit.values()) or 1

    # Shares by largest remainder, so that they add up to the total
    quota = {u: args.total * len(c) / total_lines for u, c in per_unit.items()}
    shares = {u: int(q) for u, q in quota.items()}
    for unit in sorted(quota, key=lambda u: quota[u] - shares[u], reverse=True)[:args.total - sum(shares.values())]:
        shares[unit] += 1

    for unit in ([] if args.live else args.units.split(",")):
        pool = [c for c in per_unit[unit] if (c[0], str(c[1])) not in taken]
        share = shares[unit] - sum(1 for r in rows if r["unit"] == unit)
        if share <= 0:
            continue
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        drawn = shuf(control, (share + 1) // 2, f"{args.seed}:{unit}:control") + \
            shuf(data, share // 2, f"{args.seed}:{unit}:data")
        for path, number, text, mutated, kind in drawn:
            rows.append({"id": next_id(rows), "unit": unit, "kind": kind, "file": path,
                         "line": str(number), "old": text.strip(), "new": mutated.strip(), "test": "",
                         "proof": "", "waiver": ""})

    # Top-up of the live rows, one row at a time
    units = args.units.split(",")
    while args.live:
        live = [r for r in rows if not r["proof"] and not r["waiver"]]
        if len(live) >= args.live:
            break
        control = sum(1 for r in live if r["kind"] == "control")
        kind = "control" if control < len(live) - control else "data"
        taken = {(r["file"], r["line"]) for r in rows}
        pools = {u: [c for c in per_unit[u] if c[4] == kind and (c[0], str(c[1])) not in taken] for u in units}
        open_units = [u for u in units if pools[u]]
        if not open_units:
            raise SystemExit(f"no {kind} line left to draw")
        unit = max(open_units, key=lambda u: (args.live * len(per_unit[u]) / total_lines
                                              - sum(1 for r in live if r["unit"] == u), -units.index(u)))
        path, number, text, mutated, _ = shuf(pools[unit], 1, f"{args.seed}:{unit}:{kind}:live{len(rows) + 1}")[0]
        rows.append({"id": next_id(rows), "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "old": text.strip(), "new": mutated.strip(), "test": "",
                     "proof": "", "waiver": ""})

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
