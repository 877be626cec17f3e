# =============================================================================
# test_egress.py
# slec_egress unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [ROOT / "rtl" / "common" / "slec_reset_stage.v"]
SOURCES += runner.read_filelist(ROOT / "rtl" / "slec_egress" / "slec_egress.f") + [
    ROOT / "dv" / "checkers" / "slec_egress_checker.sv",
]


@pytest.mark.parametrize("channels,depth", [(16, 4), (8, 3)])
def test_egress(channels, depth):
    runner.run(
        f"egress_{channels}_{depth}",
        "slec_egress",
        SOURCES,
        "tb_egress",
        parameters={"NUM_CHANNELS": channels, "FIFO_DEPTH": depth},
        seed=channels * 100 + depth,
        test_dir=HERE,
    )
