# =============================================================================
# coverage.py
# Merged line and branch coverage of the RTL per unit
# =============================================================================

import argparse
import math
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
CHECKERS = ROOT / "dv" / "checkers"
GOAL = 90.0

# The invariant test forces faults into the design, so its hits are not traffic
# the design can see. Mutant runs use altered copies of rtl/.
SKIPPED = ("invariants", "mutants", "coverage")

BRANCH_ARMS = ("if", "elsif", "else", "case")

POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
def data_files():
    files = []
    for path in sorted(BUILD.rglob("coverage.dat")):
        parts = path.relative_to(BUILD).parts
        if parts[0] not in SKIPPED:
            files.append(path)
    return files


def merge(files, out):
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"),
                    str(merged)], check=True)
    return merged


def relative(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return None
    return path.as_posix()


def read_points(merged):
    """Each coverage point as (file, line, column, page, arm) with its count."""
    points = defaultdict(int)
    for text in merged.read_text().splitlines():
        match = POINT.match(text)
        if not match:
            continue
        fields = dict(FIELD.findall(match.group(1)))
        name = relative(fields.get("f", ""))
        if name is None:
            continue
        page = fields.get("page", "").split("/")[0]
        key = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), page, fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def read_lines(info):
    """Line counts from the lcov file, keyed by (file, line)."""
    lines = defaultdict(int)
    name = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            name = relative(text[3:])
        elif text.startswith("DA:") and name is not None:
            number, count = text[3:].split(",")[:2]
            lines[(name, int(number))] += int(count)
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions():
    """Rows of path pattern, selector and reason."""
    rows = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{EXCLUSIONS.name}:{number}: expected path | selector | reason")
        rows.append(dict(number=number, path=fields[0], text=fields[1], reason=fields[2],
                         lines={}, used=0))
    return rows


def selected_lines(row, name):
    """Line numbers of one file that an exclusion row selects."""
    if name not in row["lines"]:
        body = (ROOT / name).read_text().splitlines()
        chosen = set()
        if row["text"] == "*":
            chosen = set(range(1, len(body) + 1))
        elif row["text"].startswith("function "):
            header = re.compile(rf"\bfunction\b.*\b{row['text'].split()[1]}\b")
            inside = False
            for number, text in enumerate(body, 1):
                inside = inside or bool(header.search(text))
                if inside:
                    chosen.add(number)
                    inside = "endfunction" not in text
        else:
            chosen = {number for number, text in enumerate(body, 1) if row["text"] in text}
        row["lines"][name] = chosen
    return row["lines"][name]


def excluded(rows, name, line):
    for row in rows:
        if Path(name).match(row["path"]) and line in selected_lines(row, name):
            row["used"] += 1
            return True
    return False


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 else parts[0]


def percent(hit, total):
    """Percentage rounded down, so that a missed point never shows as 100.0."""
    return math.floor(1000.0 * hit / total) / 10.0 if total else 100.0


def report(points, lines, rows, out):
    tally = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (name, line), count in sorted(lines.items()):
        if not name.startswith("rtl/") or excluded(rows, name, line):
            continue
        tally[unit_of(name)][0] += count > 0
        tally[unit_of(name)][1] += 1
        if not count:
            missed.append(f"line    {name}:{line}")
    for (name, line, column, page, arm), count in sorted(points.items()):
        if not name.startswith("rtl/"):
            continue
        if page != "v_branch" and arm not in BRANCH_ARMS:
            continue
        if excluded(rows, name, line):
            continue
        tally[unit_of(name)][2] += count > 0
        tally[unit_of(name)][3] += 1
        if not count:
            missed.append(f"branch  {name}:{line}:{column} {arm}")

    total = [sum(column) for column in zip(*tally.values())] if tally else [0, 0, 0, 0]
    table = [f"{'unit':18s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}"]
    for unit, (line_hit, line_all, arm_hit, arm_all) in sorted(tally.items()) + [("total", total)]:
        table.append(f"{unit:18s} {line_hit:6d}/{line_all:<6d} {percent(line_hit, line_all):6.1f}"
                     f" {arm_hit:6d}/{arm_all:<6d} {percent(arm_hit, arm_all):6.1f}")
    (out / "missed.txt").write_text("\n".join(missed) + "\n")
    (out / "summary.txt").write_text("\n".join(table) + "\n")
    print("\n".join(table))
    return total


def cover_points(points):
    """Cover properties of the bound checkers and their hit counts."""
    declared = 0
    for path in sorted(CHECKERS.glob("*.sv")):
        declared += len(re.findall(r"\bcover\s+property\b", path.read_text()))
    user = {key: count for key, count in points.items() if key[3] == "v_user"}
    print(f"cover properties: {declared} declared in the checkers, "
          f"{sum(1 for c in user.values() if c)} of {len(user)} hit")
    for key, count in sorted(user.items()):
        if not count:
            print(f"cover point not hit: {key[0]}:{key[1]}")
    return declared, user


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(BUILD / "coverage"))
    args = parser.parse_args()
    out = Path(args.out)

    files = data_files()
    if not files:
        print("no coverage data under build/, so make test did not run with coverage")
        return 1
    print(f"merging {len(files)} coverage files")
    merged = merge(files, out)
    points = read_points(merged)
    lines = read_lines(out / "merged.info")

    rows = read_exclusions()
    line_hit, line_all, arm_hit, arm_all = report(points, lines, rows, out)
    failed = False
    for row in rows:
        if not row["used"]:
            print(f"exclusion at line {row['number']} matches nothing: {row['path']} {row['text']}")
            failed = True

    declared, user = cover_points(points)
    if declared and len(user) < declared:
        print("cover properties are missing from the data, so the builds lack --coverage-user")
        failed = True
    if any(not count for count in user.values()):
        failed = True

    for label, hit, total in (("lines", line_hit, line_all), ("branches", arm_hit, arm_all)):
        if not total:
            print(f"no RTL {label} in the coverage data")
            failed = True
        elif percent(hit, total) < GOAL:
            print(f"RTL {label} {percent(hit, total):.1f}% is below {GOAL:.0f}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
