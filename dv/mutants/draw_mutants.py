# =============================================================================
# draw_mutants.py
# Draws mutation lines with shuf and picks each fault
# =============================================================================
"""Append one unit's share of mutants to the table.

Lines are drawn with shuf from a seeded random source, half from control
logic and half from datapath lines, and each line gets the first operator of
the fixed list that applies to it. Existing rows are never changed.
"""

import argparse
import re
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]

# Fixed operator list: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\w)\]]) \+ ", " - "),
    (r"(?<=[\w)\]]) - ", " + "),
    (r"(?<=[\w)\]]) & ", " | "),
    (r"(?<=[\w)\]]) \| ", " & "),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|done|start|last|busy|pending|enable|"
    r"phase|count|full|empty|tick|grant|release)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|inout|parameter|"
                  r"localparam|wire|reg|integer|genvar|assert|assume|cover|"
                  r"\$)")


def changed_lines(path, since):
    """Numbers of the lines of path added or changed after revision since."""
    diff = subprocess.run(
        ["git", "diff", "-U0", since, "--", path.relative_to(ROOT).as_posix()],
        cwd=ROOT, capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        length = 1 if length == "" else int(length)
        numbers.update(range(int(start), int(start) + length))
    return numbers


def candidates(unit, files, since=None):
    rows = []
    paths = [ROOT / f for f in files] if files else \
        sorted((ROOT / "rtl" / unit).glob("*.v"))
    for path in paths:
        changed = changed_lines(path, since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if changed is not None and number not in changed:
                continue
            if mutate(code) is not None:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((kind, path.relative_to(ROOT).as_posix(), number,
                             code.rstrip()))
    return rows


def shuf(lines, count, seed):
    with tempfile.NamedTemporaryFile("w+b") as source:
        source.write((str(seed) * 4096).encode())
        source.flush()
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(lines), capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


ASSIGN = re.compile(r"^\s*(assign\s+)?[\w\[\]:.{}, ]+?\s*(<=|=)(?!=)")


def region(code):
    """Start of the mutable text: after the assignment operator, if any."""
    if re.match(r"^\s*(if|else|case|end)\b", code):
        return 0
    match = ASSIGN.match(code)
    return match.end() if match else 0


def mutate(code):
    start = region(code)
    for pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(code, start)
        if match:
            return code[:match.start()] + replacement + code[match.end():]
    return None


NOTE = "# Deliberate test bugs. make mutants applies each row to a copy of rtl/, never to the product."


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--test", required=True)
    parser.add_argument("--files", nargs="*", default=[],
                        help="draw from these files of the unit only")
    parser.add_argument("--since",
                        help="draw only lines added or changed after this revision")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    args = parser.parse_args()

    table = Path(args.table)
    notes = [NOTE]
    rows = []
    if table.exists():
        lines = table.read_text().splitlines()
        comments = [line for line in lines if line.startswith("#")]
        notes = comments or notes
        rows = [line.split("\t") for line in lines[len(comments) + 1:] if line]
    taken = {(r[3], r[4]) for r in rows}
    next_id = 1 + max([int(r[0][1:]) for r in rows] or [0])

    pool = [c for c in candidates(args.unit, args.files, args.since)
            if (c[1], str(c[2])) not in taken]
    control = [c for c in pool if c[0] == "control"]
    data = [c for c in pool if c[0] == "data"]
    want_control = (args.count + 1) // 2
    picks = []
    for group, count in ((control, want_control),
                         (data, args.count - want_control)):
        keys = [f"{c[1]}:{c[2]}" for c in group]
        picks += [group[keys.index(k)] for k in shuf(keys, count, args.seed)]

    for kind, file, number, code in picks:
        new = mutate(code)
        rows.append([f"M{next_id:02d}", args.unit, kind, file, str(number),
                     code.strip(), new.strip(), args.test, ""])
        next_id += 1

    lines = notes + ["\t".join(COLUMNS)] + ["\t".join(r) for r in rows]
    table.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
