# =============================================================================
# test_ingress.py
# Pytest entry for the slec_ingress unit tests
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [ROOT / "rtl" / "common" / "slec_ram_sp.v",
           ROOT / "rtl" / "common" / "slec_reset_stage.v"]
SOURCES += runner.read_filelist(ROOT / "rtl" / "slec_ingress" / "slec_ingress.f")
SOURCES += [ROOT / "dv" / "checkers" / "slec_ingress_checker.sv"]


@pytest.mark.parametrize("channels", [8, 16])
def test_ingress(channels):
    runner.run(f"slec_ingress/ch{channels}", "slec_ingress", SOURCES, "tb_ingress",
               parameters={"NUM_CHANNELS": channels}, seed=channels, test_dir=HERE)
