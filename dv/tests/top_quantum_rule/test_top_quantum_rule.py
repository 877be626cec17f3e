# =============================================================================
# test_top_quantum_rule.py
# Transfer rule at the top level against the bit-exact model
# =============================================================================

import pytest
from top_builds import SMALL_REDUCED, run

CASES = {
    "test_long_interval":          9101,
    "test_short_quantum":          9102,
    "test_quantum_below_interval": 9103,
    "test_mid_quantum_grant":      9104,
}


@pytest.mark.parametrize("case", list(CASES))
def test_quantum_rule(case):
    run(f"top_quantum_rule_{case[5:]}", "tb_quantum_rule", SMALL_REDUCED, seed=CASES[case],
        testcase=case)
