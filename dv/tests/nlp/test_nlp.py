# =============================================================================
# test_nlp.py
# slec_nlp unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_nlp" / "slec_nlp.f")
           + [ROOT / "dv" / "checkers" / "slec_nlp_checker.sv"])


BASE_CASES = [
    "pass_when_off", "bypass_mute_tone", "attack_and_release", "near_end_passes",
    "comfort_noise_level", "throughput", "writes_meet_frames", "reset_in_traffic",
    "random_traffic", "stall_at_stream_end", "state_order_across_periods",
    "done_without_frames",
]


def run(name, channels, cng, testcase):
    runner.run(
        f"nlp_{name}_{channels}_{cng}",
        "slec_nlp",
        SOURCES,
        "tb_nlp",
        parameters={"NUM_CHANNELS": channels, "CNG_EN": cng},
        seed=channels * 10 + cng,
        test_dir=HERE,
        extra_env={"NLP_CNG_EN": str(cng)},
        testcase=testcase,
    )


@pytest.mark.parametrize("channels,cng", [(16, 1), (8, 0)])
def test_nlp(channels, cng):
    run("base", channels, cng, BASE_CASES)


def test_nlp_line_noise():
    run("line_noise", 16, 1, "line_noise_on_receive_in")


def test_nlp_far_end_hold():
    run("far_end_hold", 16, 1, "hold_after_far_end")


def test_nlp_residual_echo():
    run("residual_echo", 16, 1, "residual_echo_leaves_noise")
