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
# The default build, and the build with the three options left out, which
# also runs 16 channels so that one period of send-out outgrows the egress
# FIFO when the overrun tests stall it.
DEFAULT = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_GROUPS=8, FRAME_INIT=4096, QUANTUM_INIT=4)
REDUCED = dict(NUM_CHANNELS=16, NUM_TAPS=128, NUM_GROUPS=4, TONE_EN=0, CNG_EN=0,
               IPNLMS_EN=0, FRAME_INIT=6144, QUANTUM_INIT=2)


FORCEABLE = DV / "tests" / "invariants" / "forceable.vlt"


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


# Each build runs in its own directory because results.xml is written to the
# test directory and the builds run in parallel. Two modules share a build to
# keep the suite within its time budget. The default build carries the
# invariant test's forceable signals, so that both tests use one model.
def test_top_default():
    runner.run("top_default", "slec_top", sources() + [FORCEABLE],
               ["tb_top_cancel", "tb_top_errors"], parameters=DEFAULT, seed=1101)


def test_top_reduced():
    runner.run("top_reduced", "slec_top", sources(), ["tb_top_overrun", "tb_top_reset"],
               parameters=REDUCED, seed=3307)
