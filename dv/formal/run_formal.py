# =============================================================================
# run_formal.py
# Runs every SymbiYosys job under dv/formal
# =============================================================================
"""Run each .sby file with all of its tasks.

A job passes only when sby exits with zero and every task reports PASS. A
bounded task passes only to its stated depth, which the summary repeats.
"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def main():
    jobs = sorted((ROOT / "dv" / "formal").glob("*/*.sby"))
    if not jobs:
        print("no formal jobs found")
        return 1
    failed = 0
    for job in jobs:
        work = ROOT / "build" / "formal" / job.stem
        work.parent.mkdir(parents=True, exist_ok=True)
        result = subprocess.run(
            ["sby", "-f", "-d", str(work), job.name],
            cwd=job.parent, capture_output=True, text=True)
        log = result.stdout + result.stderr
        statuses = re.findall(r"DONE \((\w+), rc=\d+\)", log)
        depths = re.findall(r"^\s*(\w+): depth (\d+)", job.read_text(), re.M)
        ok = result.returncode == 0 and statuses and all(s == "PASS" for s in statuses)
        failed += not ok
        print(f"{job.relative_to(ROOT)}: {'pass' if ok else 'FAIL'} "
              f"tasks {statuses or 'none'} depths {dict(depths)}")
        if not ok:
            print(log[-3000:])
    print(f"formal: {len(jobs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
