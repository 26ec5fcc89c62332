#!/usr/bin/env python3
# =============================================================================
# check_plan.py
# Plan and review record name every test and proof
# =============================================================================
"""A first-column cell of a plan table headed Test, Tests or Proof holds names
separated by commas. A part in braces stands for every choice of it, so that
reject2_{clip_both,idle}_1k_{dpd1,dpd4} names four tests. The review record
promises its findings by the sentence "The record holds findings 1 to N".
"""

import itertools
import re
import shlex
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PLAN = ROOT / "doc/verification.rst"
RECORD = ROOT / "doc/design_review.rst"

# Lists in dv/tests that hold no tests
OTHER_LISTS = {"known_failures.list", "coverage_exclusions.list", "coverage_tests.list"}

NAME = re.compile(r"(?:[a-z0-9_./]|\{[a-z0-9_./]+(?:,[a-z0-9_./]+)+\})+")
BUILD_SUFFIX = re.compile(r"_dpd\d+r?$")
TARGET = re.compile(r"^([a-z][a-z0-9-]*)\s*:(?!=)")

failures = []


def fail(text):
    failures.append(text)


def expand(name):
    parts = re.split(r"\{([^}]*)\}", name)
    choices = [[part] if i % 2 == 0 else part.split(",") for i, part in enumerate(parts)]
    return ["".join(combo) for combo in itertools.product(*choices)]


def split_names(cell):
    items, depth, current = [], 0, ""
    for char in cell:
        depth += {"{": 1, "}": -1}.get(char, 0)
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    items.append(current.strip())
    return items


# -----------------------------------------------------------------------------
# Tests, proofs and make targets
# -----------------------------------------------------------------------------
def read_tests():
    tests = {}
    lists = sorted(p for p in (ROOT / "dv/tests").glob("*.list") if p.name not in OTHER_LISTS)
    if not lists:
        fail("dv/tests: no test list found")
    for path in lists:
        count = 0
        for lineno, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{path.relative_to(ROOT)}:{lineno}"
            try:
                words = shlex.split(line)
            except ValueError as err:
                fail(f"{where}: unparsed line ({err})")
                continue
            if len(words) < 4 or not re.fullmatch(r"[a-z][a-z0-9_]*", words[0]) \
                    or not words[3].isdigit():
                fail(f"{where}: unparsed line")
                continue
            if words[0] in tests:
                fail(f"{where}: {words[0]} is also in {tests[words[0]]}")
            tests[words[0]] = path.name
            count += 1
        if count == 0:
            fail(f"{path.relative_to(ROOT)}: names no test")
    return tests


def read_proofs():
    proofs = {str(p.relative_to(ROOT)) for p in (ROOT / "formal").glob("*/*.sby")}
    if not proofs:
        fail("formal: no proof file found")
    return proofs


def read_targets():
    targets = set()
    for path in [ROOT / "Makefile"] + sorted((ROOT / "tools").glob("*.mk")):
        for line in path.read_text().splitlines():
            match = TARGET.match(line)
            if match:
                targets.add(match.group(1))
    return targets


# -----------------------------------------------------------------------------
# List tables of a document
# -----------------------------------------------------------------------------
def list_tables(path):
    """Yields (title, rows) per list-table, each row a list of cell texts."""
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines):
        match = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", lines[index])
        index += 1
        if not match:
            continue
        indent, title = len(match.group(1)), match.group(2)
        rows = []
        while index < len(lines):
            line = lines[index]
            depth = len(line) - len(line.lstrip())
            if line.strip() and depth <= indent:
                break
            where = f"{path.relative_to(ROOT)}:{index + 1}"
            row = re.match(r"^(\s+)\* - (.*)$", line)
            cell = re.match(r"^(\s+)- (.*)$", line)
            if not line.strip() or re.match(r"^\s+:[a-z-]+:", line) and not rows:
                pass
            elif row:
                rows.append([row.group(2)])
                row_indent = len(row.group(1))
            elif rows and cell and len(cell.group(1)) == row_indent + 2:
                rows[-1].append(cell.group(2))
            elif rows and depth >= row_indent + 4:
                rows[-1][-1] += " " + line.strip()
            else:
                fail(f"{where}: unparsed line in {title or 'a list table'}")
            index += 1
        widths = {len(r) for r in rows}
        if len(widths) > 1:
            fail(f"{path.relative_to(ROOT)}: rows of {title} differ in their number of cells")
        yield title, rows


# -----------------------------------------------------------------------------
# Verification plan
# -----------------------------------------------------------------------------
def check_plan(tests, proofs):
    named_tests, named_proofs = set(), set()
    for title, rows in list_tables(PLAN):
        if not rows or rows[0][0] not in ("Test", "Tests", "Proof"):
            continue
        known, named = (proofs, named_proofs) if rows[0][0] == "Proof" else (tests, named_tests)
        for row in rows[1:]:
            if len(row) < 2 or not row[1].strip():
                fail(f"{title}: row {row[0]} says nothing of what it covers")
            for item in split_names(row[0]):
                if not NAME.fullmatch(item):
                    fail(f"{title}: unparsed name '{item}'")
                    continue
                for name in expand(item):
                    if name not in known:
                        fail(f"{title}: {name} is neither a listed test nor a proof file")
                    named.add(name)
    for name in sorted(set(tests) - named_tests):
        fail(f"doc/verification.rst: no entry for {name} of dv/tests/{tests[name]}")
    for name in sorted(proofs - named_proofs):
        fail(f"doc/verification.rst: no entry for {name}")


# -----------------------------------------------------------------------------
# Design review record
# -----------------------------------------------------------------------------
def reference_ok(word, tests, proofs, title, number):
    if word.startswith("formal/"):
        if word in proofs or any(p.startswith(word.rstrip("/") + "/") for p in proofs):
            return True
        fail(f"{title}: finding {number} names {word}, which holds no proof")
        return False
    names = expand(word)
    if all(name in tests for name in names):
        return True
    if any(name in tests or BUILD_SUFFIX.search(name) for name in names):
        fail(f"{title}: finding {number} names {word}, which is not a listed test")
    return False


def check_record(tests, proofs, targets):
    promise = re.findall(r"The record holds findings 1 to (\d+)", RECORD.read_text())
    if len(promise) != 1:
        fail("doc/design_review.rst: no single sentence 'The record holds findings 1 to N'")
        return 0
    expected = int(promise[0])
    seen = {}
    for title, rows in list_tables(RECORD):
        if not rows or rows[0][0] != "No.":
            continue
        for row in rows[1:]:
            if not row[0].isdigit():
                fail(f"{title}: unparsed row '{row[0]}'")
                continue
            number = int(row[0])
            if number in seen:
                fail(f"{title}: finding {number} is also in {seen[number]}")
            seen[number] = title
            covered = row[-1]
            words = [w.rstrip(".") for w in NAME.findall(covered)]
            found = [w for w in words if reference_ok(w, tests, proofs, title, number)]
            for target in re.findall(r"\bmake ([a-z][a-z0-9-]*)", covered):
                if target in targets:
                    found.append(target)
                else:
                    fail(f"{title}: finding {number} names make {target}, which is no target")
            if not found:
                fail(f"{title}: finding {number} names no existing test, proof or make target")
    for number in range(1, expected + 1):
        if number not in seen:
            fail(f"doc/design_review.rst: no row for finding {number}")
    for number in sorted(set(seen) - set(range(1, expected + 1))):
        fail(f"doc/design_review.rst: finding {number} is beyond the promised 1 to {expected}")
    return len(seen)


def main():
    for path in (PLAN, RECORD):
        if not path.is_file():
            print(f"check_plan: FAILED, {path.relative_to(ROOT)} is missing")
            return 1
    tests = read_tests()
    proofs = read_proofs()
    check_plan(tests, proofs)
    findings = check_record(tests, proofs, read_targets())
    for text in failures:
        print(f"check_plan: {text}")
    if failures:
        print(f"check_plan: FAILED, {len(failures)} faults")
        return 1
    lists = len(set(tests.values()))
    print(f"check_plan: {len(tests)} tests of {lists} lists, {len(proofs)} proof files and "
          f"{findings} review findings named")
    return 0


if __name__ == "__main__":
    sys.exit(main())
