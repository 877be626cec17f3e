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


HEADER = "# SystemC::Coverage-3"
PAGES = ("v_line", "v_branch", "v_user", "v_toggle", "v_expr")
LCOV = ("TN:", "SF:", "DA:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN:", "FNDA:", "FNF:", "FNH:",
        "end_of_record")


class Unparsed(Exception):
    pass


def read_points(merged):
    """Each coverage point as (file, line, column, page, arm) with its count,
    and the cover properties as (file, label) with their counts summed over
    the instances. A line of any other form stops the run."""
    points = defaultdict(int)
    covers = defaultdict(int)
    lines = merged.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        raise Unparsed(f"{merged.name}:1: expected '{HEADER}'")
    for number, text in enumerate(lines[1:], 2):
        match = POINT.match(text)
        if not match:
            raise Unparsed(f"{merged.name}:{number}: {text[:80]!r}")
        found = FIELD.findall(match.group(1))
        if "".join(f"\x01{key}\x02{value}" for key, value in found) != match.group(1):
            raise Unparsed(f"{merged.name}:{number}: malformed fields {text[:80]!r}")
        fields = dict(found)
        page = fields.get("page", "").split("/")[0]
        if page not in PAGES or "f" not in fields or "l" not in fields:
            raise Unparsed(f"{merged.name}:{number}: unknown point {text[:80]!r}")
        name = relative(fields["f"])
        if name is None:
            continue
        count = int(match.group(2))
        if page == "v_user":
            covers[(name, fields.get("o", ""))] += count
            continue
        key = (name, int(fields["l"]), int(fields.get("n", 0)), page, fields.get("o", ""))
        points[key] += count
    return points, covers


def read_lines(info):
    """Line counts from the lcov file, keyed by (file, line)."""
    lines = defaultdict(int)
    name = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        if not text.startswith(LCOV):
            raise Unparsed(f"{info.name}:{number}: {text[:80]!r}")
        if text.startswith("SF:"):
            name = relative(text[3:])
        elif text.startswith("DA:") and name is not None:
            number_text, count = text[3:].split(",")[:2]
            lines[(name, int(number_text))] += int(count)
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


def declared_covers():
    """Labels of the cover properties in the bound checkers, keyed by
    (file, label). An unlabeled cover property cannot be reported by name."""
    declared = []
    for path in sorted(CHECKERS.glob("*.sv")):
        text = path.read_text()
        name = path.relative_to(ROOT).as_posix()
        total = len(re.findall(r"\bcover\s+property\b", text))
        labels = re.findall(r"\b(\w+)\s*:\s*cover\s+property\b", text)
        if len(labels) != total:
            raise Unparsed(f"{name}: {total - len(labels)} cover properties without a label")
        declared += [(name, label) for label in labels]
    return declared


def cover_report(covers, out):
    """Hit count of every declared cover property. Returns the failures."""
    declared = declared_covers()
    problems = []
    if not declared:
        problems.append("no cover properties are declared in the checkers")
    rows = [f"{'cover point':32s} {'checker':38s} {'hits':>10s}"]
    for name, label in declared:
        count = covers.get((name, label))
        shown = "absent" if count is None else str(count)
        rows.append(f"{label:32s} {Path(name).name:38s} {shown:>10s}")
        if count is None:
            problems.append(f"cover point {label} ({name}) is absent from the data")
        elif not count:
            problems.append(f"cover point {label} ({name}) is never hit")
    for name, label in sorted(set(covers) - set(declared)):
        problems.append(f"cover point {label} ({name}) is in the data but not declared")
    hit = sum(1 for key in declared if covers.get(key))
    rows.append(f"cover points: {len(declared)} declared, {hit} hit")
    (out / "covers.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    return problems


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
    try:
        points, covers = read_points(merged)
        lines = read_lines(out / "merged.info")
        rows = read_exclusions()
        line_hit, line_all, arm_hit, arm_all = report(points, lines, rows, out)
        problems = cover_report(covers, out)
    except Unparsed as error:
        print(f"coverage data not understood: {error}")
        return 1

    failed = bool(problems)
    for text in problems:
        print(text)
    for row in rows:
        if not row["used"]:
            print(f"exclusion at line {row['number']} matches nothing: {row['path']} {row['text']}")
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
