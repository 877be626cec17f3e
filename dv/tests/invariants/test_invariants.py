# =============================================================================
# test_invariants.py
# Invariant checker: clean echo run and forced faults
# =============================================================================

import json
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV / "common"), str(DV / "model")]

import runner  # noqa: E402
import top_builds  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

PARAMETERS = top_builds.FORCED
SEED = 2203
CHECKER = runner.ROOT / "dv" / "checkers" / "slec_top_invariants.sv"
FORCEABLE = HERE / "forceable.vlt"
TESTS = ("test_clean_echo_run", "test_forced_faults")

LABEL = re.compile(r"^\s*(a_\w+)\s*:", re.MULTILINE)
FAILURE = re.compile(r"^\[(\d+)\] %Error: \S+ Assertion failed in (\S+?):", re.MULTILINE)


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
# The simulation keeps running past a failed assertion, so that every forced
# fault reports in one run, and Verilator then exits with an error code. The
# outcome is judged from the log and the fault windows instead. The model is
# the one the default top-level test uses.
def simulate(work_dir):
    sources = runner.read_filelist(runner.ROOT / "rtl" / "slec.f")
    sources += sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    sources = [runner.redirect(source) for source in sources] + [top_builds.PUBLIC, FORCEABLE]
    build_dir = runner.model("invariants", "slec_top", sources, PARAMETERS, None)
    work_dir.mkdir(parents=True, exist_ok=True)
    simulator = get_runner("verilator")

    log = work_dir / "sim.log"
    windows = work_dir / "windows.json"
    results = work_dir / "results.xml"
    for stale in (log, windows, results):
        stale.unlink(missing_ok=True)
    try:
        simulator.test(test_module="tb_invariants", hdl_toplevel="slec_top",
                       hdl_toplevel_lang="verilog", build_dir=build_dir, test_dir=work_dir,
                       seed=SEED, results_xml=str(results), log_file=str(log),
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}",
                                 "+verilator+error+limit+1000000"],
                       # Python's output must not be buffered, or its chunks can land
                       # inside the simulator's assertion lines in the shared log.
                       extra_env={"SLEC_WINDOWS": str(windows), "PYTHONUNBUFFERED": "1"})
    except RuntimeError:
        pass
    for path in (log, windows, results):
        assert path.exists(), f"invariants: {path.name} was not written"
    return log.read_text(), json.loads(windows.read_text()), results.read_text()


# -----------------------------------------------------------------------------
# Judgement
# -----------------------------------------------------------------------------
def test_invariants():
    log, windows, results = simulate(runner.BUILD / "invariants")

    for name in TESTS:
        match = re.search(rf'<testcase [^>]*name="{name}"[^>]*?(/>|>(.*?)</testcase>)', results,
                          re.S)
        assert match, f"{name} did not run"
        assert "<failure" not in (match.group(2) or ""), f"{name} failed, see sim.log"

    labels = set(LABEL.findall(CHECKER.read_text()))
    expected = {label for window in windows for label in window["expect"]}
    assert labels <= expected, f"no fault makes {sorted(labels - expected)} fire"
    assert len(windows) > 0, "no fault window was recorded"

    fired = {window["name"]: set() for window in windows}
    stray = []
    for time, where in FAILURE.findall(log):
        label = where.split(".")[-1]
        owner = [w for w in windows if w["start"] <= int(time) <= w["end"]]
        if owner:
            fired[owner[0]["name"]].add(label)
        else:
            stray.append(f"{label} at {time} ps")
    assert not stray, f"assertions failed outside any forced fault: {stray[:10]}"

    silent = {w["name"]: sorted(set(w["expect"]) - fired[w["name"]])
              for w in windows if not set(w["expect"]) <= fired[w["name"]]}
    assert not silent, f"forced faults that did not fire their property: {silent}"
