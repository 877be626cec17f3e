# =============================================================================
# test_xfer.py
# Transfer control unit test entry points
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_xfer" / "slec_xfer.f")
           + [ROOT / "dv" / "checkers" / "slec_xfer_checker.sv"])


def run(name, channels, testcase=None, seeds=(1,), frames=600):
    runner.run(
        f"xfer_{name}",
        "slec_xfer",
        SOURCES,
        "tb_xfer",
        parameters={"NUM_CHANNELS": channels},
        seed=seeds[0],
        test_dir=HERE,
        extra_env={"XFER_CHANNELS": str(channels),
                   "XFER_SEEDS": ",".join(str(s) for s in seeds),
                   "XFER_FRAMES": str(frames)},
        testcase=testcase,
    )


DIRECTED = ["conditions_alone", "hangover_path_change", "count_resets_after_transfer",
            "partial_interval_after_grant", "eviction_mid_interval", "transfer_at_eviction",
            "inhibit_blocks", "new_call_and_tail_change", "lost_period", "every_msel",
            "output_backpressure", "reset_mid_boundary", "boundary_budget",
            "near_end_gate", "erle_drop_gate", "erle_drop_boundary",
            "erle_reference_new_call", "tone_disabled_blocks", "path_change_ends_hangover",
            "path_change_keeps_hangover", "uncorrectable_read_spoils"]


def test_xfer_directed():
    run("directed", 8, testcase=DIRECTED)


def test_xfer_random():
    run("random", 16, testcase="random_traffic", seeds=(31, 32, 33))


def test_xfer_full_size():
    run("full_size", 512, testcase="boundary_budget")
