# =============================================================================
# test_top.py
# Top-level builds and their cocotb suites
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "common"), str(DV / "tb"), str(DV / "model")]

import top_builds  # noqa: E402

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Each test runs in its own directory because results.xml is written to the
# test directory and the tests run in parallel.
def test_top_default():
    top_builds.run("top_default", ["tb_top_cancel", "tb_top_errors"], top_builds.FORCED,
                   seed=1101)


def test_top_apply():
    top_builds.run("top_apply", "tb_top_apply", top_builds.FORCED, seed=1103)


def test_top_quantum():
    top_builds.run("top_quantum", "tb_top_quantum", top_builds.FORCED, seed=1109)


# The tail changes need more than one block of 64 taps, so this test runs on
# the 256-tap build of the cover tests rather than on the forced one.
def test_top_config():
    top_builds.run("top_config", "tb_top_config", top_builds.TAIL_256, seed=1117,
                   CONFIG_PERIODS=240)


@pytest.mark.slow
def test_top_config_long():
    """The random configuration writes over more periods and another seed."""
    top_builds.run("top_config_long", "tb_top_config", top_builds.TAIL_256, seed=1123,
                   CONFIG_PERIODS=1000)


def test_top_reduced():
    top_builds.run("top_reduced", ["tb_top_overrun", "tb_top_reset"],
                   top_builds.WIDE_REDUCED, seed=3307)


# The 16-channel build is the smallest whose longest COMMIT, 130 lost periods
# written at the shortest period, outlasts the two periods after it. The
# release and the frames left out of the last held period move the deferred
# reception pass against the empty tick. A release of 829 or 830 cycles places
# that tick in the cycle in which the pass finishes, and 829 or 828 cycles with
# one or two channels left out place it on the last channel of the pass.
BACKLOG_SETTINGS = {
    "default": {},
    "release829": {"BACKLOG_RELEASE": 829},
    "release830": {"BACKLOG_RELEASE": 830},
    "release829_missing1": {"BACKLOG_RELEASE": 829, "BACKLOG_MISSING": 1},
    "release828_missing2": {"BACKLOG_RELEASE": 828, "BACKLOG_MISSING": 2},
}


@pytest.mark.parametrize("case", list(BACKLOG_SETTINGS))
def test_top_backlog(case):
    name = "top_backlog" if case == "default" else f"top_backlog_{case}"
    top_builds.run(name, "tb_top_backlog", top_builds.WIDE_REDUCED, seed=3311,
                   **BACKLOG_SETTINGS[case])
