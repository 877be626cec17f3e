# =============================================================================
# test_dtd.py
# Detector unit test entry points
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_dtd" / "slec_dtd.f")
           + [ROOT / "dv" / "checkers" / "slec_dtd_checker.sv"])


def run(name, channels, testcase, seed=1):
    runner.run(
        f"dtd_{name}",
        "slec_dtd",
        SOURCES,
        "tb_dtd",
        parameters={"NUM_CHANNELS": channels},
        seed=seed,
        test_dir=HERE,
        extra_env={"DTD_CHANNELS": str(channels)},
        testcase=testcase,
    )


DIRECTED = ["path_change", "double_talk", "new_call_reset", "class_retry",
            "class_retry_next_period", "stat_backpressure", "reset_mid_traffic"]

def test_dtd_directed():
    run("directed", 8, DIRECTED)


def test_dtd_onset_and_release():
    run("onset", 8, "onset_and_release")


def test_dtd_echo_alone():
    run("echo_alone", 8, "echo_alone")


def test_dtd_random():
    run("random", 16, "random_traffic", seed=7)
