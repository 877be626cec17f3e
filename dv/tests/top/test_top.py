# =============================================================================
# test_top.py
# Top-level builds and their cocotb suites
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV / "common"), str(DV / "tb"), str(DV / "model")]

import runner  # noqa: E402

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
CANCEL = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_GROUPS=8, FRAME_INIT=4096, QUANTUM_INIT=4)
OVERRUN = dict(NUM_CHANNELS=16, NUM_TAPS=256, NUM_GROUPS=8, FRAME_INIT=6144, QUANTUM_INIT=4)
REDUCED = dict(NUM_CHANNELS=8, NUM_TAPS=128, NUM_GROUPS=4, TONE_EN=0, CNG_EN=0,
               IPNLMS_EN=0, FRAME_INIT=4096, QUANTUM_INIT=2)


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


# Each build runs in its own directory, because results.xml is written to the
# test directory and the builds run in parallel.
def test_top_cancel():
    runner.run("top_cancel", "slec_top", sources(), "tb_top_cancel",
               parameters=CANCEL, seed=1101)


def test_top_errors():
    runner.run("top_errors", "slec_top", sources(), "tb_top_errors",
               parameters=CANCEL, seed=2203)


def test_top_overrun():
    runner.run("top_overrun", "slec_top", sources(), "tb_top_overrun",
               parameters=OVERRUN, seed=3307)


def test_top_reset():
    runner.run("top_reset", "slec_top", sources(), "tb_top_reset",
               parameters=REDUCED, seed=4409)
