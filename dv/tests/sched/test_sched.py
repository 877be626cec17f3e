# =============================================================================
# test_sched.py
# Slot allocation unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_sched" / "slec_sched_alloc.f")
           + [ROOT / "dv" / "checkers" / "slec_sched_alloc_checker.sv"])

SMALL = ["release_before_grant", "changes_while_holding", "free_slot_latency",
         "reset_in_boundary", "boundary_cycles"]


def run(name, channels, groups, testcase, seed=1):
    runner.run(
        f"sched_{name}",
        "slec_sched_alloc",
        SOURCES,
        "tb_sched",
        parameters={"NUM_CHANNELS": channels, "NUM_GROUPS": groups},
        seed=seed,
        test_dir=HERE,
        extra_env={"SCHED_CHANNELS": str(channels), "SCHED_GROUPS": str(groups),
                   "SCHED_SEED": str(seed)},
        testcase=testcase,
    )


@pytest.mark.parametrize("testcase", SMALL)
def test_sched_directed(testcase):
    run(f"directed_{testcase}", 8, 2, testcase)


@pytest.mark.parametrize("testcase", ["review_groups", "caps_case"])
def test_sched_groups(testcase):
    run(testcase, 16, 3, testcase)


@pytest.mark.parametrize("seed", [21, 22, 23])
def test_sched_random(seed):
    run(f"random_{seed}", 16, 4, "random_groups", seed)


@pytest.mark.parametrize("testcase", ["all_urgent", "boundary_cycles"])
def test_sched_full_size(testcase):
    run(f"full_{testcase}", 512, 8, testcase)
