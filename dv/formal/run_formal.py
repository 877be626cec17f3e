# =============================================================================
# run_formal.py
# Runs every SymbiYosys task under dv/formal
# =============================================================================
"""Run each task of each .sby file, two at a time unless --jobs says otherwise.

A task passes only when sby exits with zero. A task that stops without a
result, or runs past TIMEOUT seconds, is undecided and counts as failed.
"""

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# The bound task alone can take 15 minutes on two cores shared with the tests
TIMEOUT = 1800


def tasks_of(job):
    """(task, mode, depth) for every task of a .sby file."""
    text = job.read_text()
    section = re.search(r"^\[tasks\]\n(.*?)^\[", text, re.M | re.S)
    names = section.group(1).split() if section else [""]
    rows = []
    for name in names:
        def option(key):
            found = re.findall(rf"^(?:{name}: )?{key} (\S+)", text, re.M) if name else \
                re.findall(rf"^{key} (\S+)", text, re.M)
            return found[-1] if found else "-"
        rows.append((name, option("mode"), option("depth")))
    return rows


def run(job, task):
    work = ROOT / "build" / "formal" / f"{job.stem}_{task}"
    work.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", "-d", str(work), job.name] + ([task] if task else []),
                                cwd=job.parent, capture_output=True, text=True, timeout=TIMEOUT)
        log = result.stdout + result.stderr
        done = re.findall(r"DONE \((\w+), rc=\d+\)", log)
        status = done[-1] if done else "ERROR"
        code = result.returncode
    except subprocess.TimeoutExpired:
        log, status, code = "", "TIMEOUT", 1
    return status, code, time.monotonic() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    jobs = [(job, task, mode, depth)
            for job in sorted((ROOT / "dv" / "formal").glob("*/*.sby"))
            for task, mode, depth in tasks_of(job)]
    if not jobs:
        print("no formal tasks found")
        return 1
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        results = list(pool.map(lambda row: run(row[0], row[1]), jobs))

    failed = 0
    for (job, task, mode, depth), (status, code, seconds, log) in zip(jobs, results):
        if code == 0:
            verdict = "pass"
        elif status in ("UNKNOWN", "TIMEOUT"):
            verdict = "undecided"
        else:
            verdict = "fail"
        failed += verdict != "pass"
        if code == 0 and status == "FAIL":
            status = "failed as expected"
        print(f"{job.relative_to(ROOT)} {task or '-'}: {verdict} ({status}, mode {mode}, "
              f"depth {depth}, {seconds:.0f} s)")
        if verdict != "pass" and log:
            print(log[-2000:])
    print(f"formal: {len(jobs) - failed} of {len(jobs)} tasks passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
