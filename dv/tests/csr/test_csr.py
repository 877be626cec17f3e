# =============================================================================
# test_csr.py
# slec_csr unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [ROOT / "rtl" / "common" / "slec_ram_sp.v"] + runner.read_filelist(
    ROOT / "rtl" / "slec_csr" / "slec_csr.f") + [
    ROOT / "dv" / "checkers" / "slec_csr_checker.sv",
]

BUILDS = [
    # channels, taps, groups, options
    (8, 64, 8, 1),
    (16, 256, 4, 0),
]


@pytest.mark.parametrize("channels,taps,groups,options", BUILDS)
def test_csr(channels, taps, groups, options):
    parameters = {
        "NUM_CHANNELS": channels,
        "NUM_TAPS": taps,
        "NUM_GROUPS": groups,
        "TONE_EN": options,
        "CNG_EN": options,
        "IPNLMS_EN": options,
        "FRAME_INIT": 4096,
        "QUANTUM_INIT": 4,
    }
    environment = {
        "CSR_CHANNELS": str(channels),
        "CSR_TAPS": str(taps),
        "CSR_GROUPS": str(groups),
        "CSR_OPTIONS": str(options),
        "CSR_FRAME_INIT": "4096",
        "CSR_QUANTUM_INIT": "4",
        "CSR_SEED": str(channels * 7 + taps),
    }
    runner.run(
        f"csr/{channels}_{taps}",
        "slec_csr",
        SOURCES,
        "tb_csr",
        parameters=parameters,
        seed=channels * 7 + taps,
        test_dir=HERE,
        extra_env=environment,
    )
