# =============================================================================
# test_tone.py
# slec_tone unit test entry points
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_tone" / "slec_tone.f")
           + [ROOT / "dv" / "checkers" / "slec_tone_checker.sv"])


def run(name, channels, seed, testcase=None):
    runner.run(
        f"tone_{name}",
        "slec_tone",
        SOURCES,
        "tb_tone",
        parameters={"NUM_CHANNELS": channels},
        seed=seed,
        test_dir=HERE,
        extra_env={"TONE_CHANNELS": str(channels), "TONE_SEED": str(seed)},
        testcase=testcase,
    )


def test_tone_detection():
    run("detection", 16, 11, testcase="detection_and_rejection")


def test_tone_frequency():
    run("frequency", 8, 12, testcase="second_frequency")


def test_tone_new_call_reset():
    run("new_call_reset", 8, 13, testcase="new_call_and_reset_in_tone")


def test_tone_queue_retry():
    run("queue_retry", 16, 14, testcase="queue_retry_many_channels")


def test_tone_off_frequency():
    run("off_frequency", 16, 15, testcase="steady_tones_off_frequency")


def test_tone_lost_period():
    run("lost_period", 16, 16, testcase="reversal_across_lost_period")
