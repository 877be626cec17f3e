#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Layout figures and sign-off checks of make pnr
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

VALUE_RE = re.compile(r"^(corner|cells|area|unrouted) (\S+)\s*$")
SLACK_RE = re.compile(r"^(setup|hold) (worst|tns) (-?[\d.]+)\s*$")
RESET_RE = re.compile(r"^(setup|hold) reset (?:(-?[\d.]+) (\S+)|(none))\s*$")
DRC_KEY = "detailedroute__route__drc_errors"

# OpenSTA reports a slack of about 1e30 where no path is constrained.
UNCONSTRAINED = 1e9


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_corner(path, corner):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    head = path.read_text().split("Startpoint: ")[0]
    result = {}
    for line in head.splitlines():
        if not line.strip():
            continue
        match = VALUE_RE.match(line)
        if match:
            result[match.group(1)] = match.group(2)
            continue
        match = SLACK_RE.match(line)
        if match:
            result[f"{match.group(1)}_{match.group(2)}"] = float(match.group(3))
            continue
        match = RESET_RE.match(line)
        if match:
            result[f"{match.group(1)}_reset"] = (None if match.group(4)
                                                 else float(match.group(2)))
            continue
        raise ReportError(f"unparsed line '{line.strip()}' in {path}")
    for key in ("corner", "cells", "area", "unrouted", "setup_worst", "setup_tns",
                "hold_worst", "hold_tns", "setup_reset", "hold_reset"):
        if key not in result:
            raise ReportError(f"no {key} in {path}")
    if result["corner"] != corner:
        raise ReportError(f"{path} is for corner {result['corner']}")
    if (result["setup_reset"] is None) != (result["hold_reset"] is None):
        raise ReportError(f"reset paths for one check only in {path}")
    for key in ("setup_worst", "hold_worst", "setup_reset", "hold_reset"):
        if result[key] is not None and abs(result[key]) >= UNCONSTRAINED:
            raise ReportError(f"no constrained path for {key} in {path}")
    return result


# The router's own count of violations after its last iteration
def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    if DRC_KEY not in metrics:
        raise ReportError(f"no {DRC_KEY} in {path}")
    return int(metrics[DRC_KEY])


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--tops", nargs="+", required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    errors = []
    rows = []
    for top in args.tops:
        row = {"top": top}
        try:
            row["drc"] = read_drc(args.build / "logs" / "asap7" / top / "reduced"
                                  / "5_2_route.json")
        except ReportError as error:
            errors.append(str(error))
        for corner in args.corners:
            try:
                row[corner] = read_corner(args.build / "pnr" / f"{top}_{corner}.rpt", corner)
            except ReportError as error:
                errors.append(str(error))
        rows.append(row)

    print("Routed layouts at 16 channels and 256 taps (ps, square microns)")
    header = f"  {'top':<16} {'cells':>7} {'area':>9} {'DRC':>4} {'open':>4}"
    for corner in args.corners:
        header += f" {'WNS ' + corner:>8} {'WHS ' + corner:>8} {'rst ' + corner:>8}"
    print(header)
    for row in rows:
        first = next((row[c] for c in args.corners if c in row), None)
        line = f"  {row['top']:<16}"
        line += f" {first['cells']:>7} {float(first['area']):>9.1f}" if first else \
            f" {'-':>7} {'-':>9}"
        line += f" {row['drc']:>4}" if "drc" in row else f" {'-':>4}"
        line += f" {first['unrouted']:>4}" if first else f" {'-':>4}"
        for corner in args.corners:
            result = row.get(corner)
            if result:
                reset = ("none" if result["setup_reset"] is None else
                         f"{min(result['setup_reset'], result['hold_reset']):.1f}")
                line += (f" {result['setup_worst']:>8.1f} {result['hold_worst']:>8.1f}"
                         f" {reset:>8}")
            else:
                line += f" {'-':>8} {'-':>8} {'-':>8}"
        print(line)
    print()

    # Sign-off
    for row in rows:
        if row.get("drc"):
            errors.append(f"{row['top']}: {row['drc']} DRC violations")
        for corner in args.corners:
            result = row.get(corner)
            if not result:
                continue
            if int(result["unrouted"]):
                errors.append(f"{row['top']}: {result['unrouted']} unrouted nets")
            for kind in ("setup", "hold"):
                for scope in ("worst", "reset"):
                    slack = result[f"{kind}_{scope}"]
                    if slack is not None and slack < 0:
                        errors.append(f"{row['top']}: {kind} slack {slack} ({scope})"
                                      f" at {corner}")
    for error in errors:
        print(f"ERROR {error}", file=sys.stderr)
    if not errors:
        print("Every layout routed without DRC violations and with positive slack")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
