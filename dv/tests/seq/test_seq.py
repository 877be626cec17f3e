# =============================================================================
# test_seq.py
# Frame timer and phase sequencer unit test entry points
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402


SOURCES = runner.read_filelist(ROOT / "rtl" / "slec_sched" / "slec_sched.f")
CHECKER = ROOT / "dv" / "checkers" / "slec_sched_seq_checker.sv"


def test_seq():
    runner.run(
        "seq",
        "slec_sched_seq",
        [
            ROOT / "rtl" / "slec_sched" / "slec_sched_seq.v",
            ROOT / "dv" / "checkers" / "slec_sched_seq_checker.sv",
        ],
        "tb_seq",
        seed=11,
        test_dir=HERE,
    )

