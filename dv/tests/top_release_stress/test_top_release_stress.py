# =============================================================================
# test_top_release_stress.py
# Random release timing against the bit-exact model
# =============================================================================

import pytest
from top_builds import SMALL_REDUCED, run

# Seed, echo calls
CASES = {
    9201: 2,
    9202: 3,
    9203: 3,
}
PERIODS = 640


@pytest.mark.parametrize("seed", list(CASES))
def test_release_stress(seed):
    run(f"top_release_stress_{seed}", "tb_release_stress", SMALL_REDUCED, seed=seed,
        ECHO_CALLS=CASES[seed], STRESS_PERIODS=PERIODS)
