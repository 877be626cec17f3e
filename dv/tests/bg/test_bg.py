# =============================================================================
# test_bg.py
# slec_bg unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [ROOT / "rtl" / "common" / "slec_ram_sp.v",
           ROOT / "rtl" / "common" / "slec_reset_stage.v"] + runner.read_filelist(
    ROOT / "rtl" / "slec_bg" / "slec_bg.f") + [ROOT / "dv" / "checkers" / "slec_bg_checker.sv"]


@pytest.mark.parametrize("ipnlms_en", [1, 0])
def test_bg_modes(ipnlms_en):
    runner.run(
        f"bg_modes_{ipnlms_en}",
        "slec_bg",
        SOURCES,
        "tb_bg",
        parameters={"NUM_CHANNELS": 8, "NUM_TAPS": 128, "IPNLMS_EN": ipnlms_en},
        seed=20 + ipnlms_en,
        test_dir=HERE,
        extra_env={"BG_SEED": str(40 + ipnlms_en)},
        testcase=["random_modes", "empty_period", "reset_mid_period", "coefficient_errors",
                  "history_errors", "sweep_timing"] + (["convergence"] if ipnlms_en else []),
    )


def test_bg_capacity():
    runner.run(
        "bg_capacity",
        "slec_bg",
        SOURCES,
        "tb_bg",
        parameters={"NUM_CHANNELS": 8, "NUM_TAPS": 1024, "IPNLMS_EN": 1},
        seed=31,
        test_dir=HERE,
        testcase="capacity",
    )


def test_bg_burst():
    runner.run(
        "bg_burst",
        "slec_bg",
        SOURCES,
        "tb_bg",
        parameters={"NUM_CHANNELS": 8, "NUM_TAPS": 1024, "IPNLMS_EN": 1},
        seed=33,
        test_dir=HERE,
        testcase="ipnlms_burst",
    )
