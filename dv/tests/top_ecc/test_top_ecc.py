# =============================================================================
# test_top_ecc.py
# Top-level error correction tests against the block model
# =============================================================================

import pytest
from top_builds import SMALL, SMALL_REDUCED, TAIL_256, WIDE_REDUCED, run

# -----------------------------------------------------------------------------
# Correctable and uncorrectable errors
# -----------------------------------------------------------------------------
def test_ecc_correctable():
    run("top_ecc_correctable", "tb_ecc_correct", SMALL, seed=8101)


@pytest.mark.parametrize("case", ["test_foreground_converged", "test_background_adapting",
                                  "test_history_window", "test_park_warm_read",
                                  "test_transfer_of_upset"])
def test_ecc_uncorrectable(case):
    run(f"top_ecc_{case[5:]}", "tb_ecc_uncorrect", SMALL, seed=8201, testcase=case)


# -----------------------------------------------------------------------------
# Invalid data, review cases and mode changes
# -----------------------------------------------------------------------------
# Words beyond the tail need a tail shorter than NUM_TAPS, so these cases run
# on the 256-tap build of the configuration test.
def test_ecc_invalid():
    run("top_ecc_invalid", "tb_ecc_invalid", TAIL_256, seed=8301)


@pytest.mark.parametrize("case", ["test_readback_after_transfer_write",
                                  "test_two_memories_backpressure"])
def test_ecc_review(case):
    run(f"top_ecc_{case[5:]}", "tb_ecc_review", SMALL, seed=8401, testcase=case)


@pytest.mark.parametrize("case", ["test_reset_in_scrub", "test_reset_in_injection",
                                  "test_scrub_limits"])
def test_ecc_modes(case):
    run(f"top_ecc_{case[5:]}", "tb_ecc_modes", SMALL, seed=8501, testcase=case)


# A hold of send-out stalls PROCESS only where one period of send-out outgrows
# the egress FIFO, as on the 16-channel build of the overrun tests.
def test_ecc_held_tick():
    run("top_ecc_held_tick", "tb_ecc_modes", WIDE_REDUCED, seed=8502, testcase="test_held_tick")


# -----------------------------------------------------------------------------
# Random injections
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name, parameters, seed",
                         [pytest.param("default", SMALL, 8601, id="default"),
                          pytest.param("reduced", SMALL_REDUCED, 8602, id="reduced")])
def test_ecc_random(name, parameters, seed):
    run(f"top_ecc_random_{name}", "tb_ecc_random", parameters, seed=seed, ECC_PERIODS=96)


@pytest.mark.slow
@pytest.mark.parametrize("name, parameters, seed",
                         [pytest.param("default", SMALL, 8603, id="default"),
                          pytest.param("reduced", SMALL_REDUCED, 8604, id="reduced")])
def test_ecc_random_long(name, parameters, seed):
    run(f"top_ecc_random_long_{name}", "tb_ecc_random", parameters, seed=seed,
        ECC_PERIODS=600)
