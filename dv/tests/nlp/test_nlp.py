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


@pytest.mark.parametrize("channels,cng", [(16, 1), (8, 0)])
def test_nlp(channels, cng):
    runner.run(
        f"nlp_{channels}_{cng}",
        "slec_nlp",
        SOURCES,
        "tb_nlp",
        parameters={"NUM_CHANNELS": channels, "CNG_EN": cng},
        seed=channels * 10 + cng,
        test_dir=HERE,
        extra_env={"NLP_CNG_EN": str(cng)},
    )
