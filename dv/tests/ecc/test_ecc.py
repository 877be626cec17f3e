# =============================================================================
# test_ecc.py
# SECDED codec unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(HERE))

import runner  # noqa: E402
from ecc_ref import COLUMNS, CORRECTED, UNCORRECTABLE, decode, encode  # noqa: E402

SOURCES = [
    ROOT / "rtl" / "common" / "slec_ecc_enc.v",
    ROOT / "rtl" / "common" / "slec_ecc_dec.v",
    HERE / "slec_ecc_tb.sv",
]


def test_reference_columns():
    """The reference against the values that the specification writes out."""
    assert COLUMNS[:5] == [0x07, 0x0B, 0x0D, 0x0E, 0x13]
    assert COLUMNS[-1] == 0x62
    assert len(set(COLUMNS)) == 32
    assert encode(0) == 0
    for unused in (0x64, 0x68, 0x70):
        assert unused not in COLUMNS
        assert decode(encode(0) ^ unused << 32)[1] == UNCORRECTABLE
    assert decode(encode(0) ^ 1 << 38) == (0, CORRECTED, 0x40)


# The exhaustive error sweep runs on one codeword, the wide forms take the
# syndrome sweep and random errors in every codeword.
@pytest.mark.parametrize("codes", [1, 4, 8, 12])
def test_ecc(codes):
    runner.run(
        f"ecc_{codes}",
        "slec_ecc_tb",
        SOURCES,
        "tb_ecc",
        parameters={"CODES": codes},
        seed=codes,
        test_dir=HERE,
        extra_env={"ECC_CODES": str(codes), "ECC_SEED": str(1000 + codes)},
        testcase=None if codes == 1 else ["test_every_syndrome", "test_random_errors"],
    )
