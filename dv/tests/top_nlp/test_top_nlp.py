# =============================================================================
# test_top_nlp.py
# Top-level NLP builds against the bit-exact model
# =============================================================================

import pytest
from top_builds import SMALL, SMALL_REDUCED, run

# -----------------------------------------------------------------------------
# Comfort noise
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name, parameters", [("default", SMALL), ("reduced", SMALL_REDUCED)])
def test_nlp_noise(name, parameters):
    run(f"top_nlp_noise_{name}", "tb_nlp_noise", parameters, seed=7401, SILENT_FRAMES=200,
        TALK_FRAMES=120, SOUT_READY=0.9)


@pytest.mark.slow
def test_nlp_noise_full():
    """Comfort noise level after 1 s. test_nlp_noise checks the same level
    after 200 quiet frames in CI."""
    run("top_nlp_noise_full", "tb_nlp_noise", SMALL, seed=7402, SILENT_FRAMES=1000,
        TALK_FRAMES=800)


# -----------------------------------------------------------------------------
# Controls, reset and double talk
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name, parameters", [("default", SMALL), ("reduced", SMALL_REDUCED)])
def test_nlp_controls(name, parameters):
    run(f"top_nlp_controls_{name}", "tb_nlp_controls", parameters, seed=7501,
        testcase="test_double_talk_clipping")


@pytest.mark.parametrize("name, parameters", [("default", SMALL), ("reduced", SMALL_REDUCED)])
@pytest.mark.parametrize("case", ["test_switching", "test_reset_while_suppressing"])
def test_nlp_controls_case(name, parameters, case):
    run(f"top_nlp_{case[5:]}_{name}", "tb_nlp_controls", parameters, seed=7501, testcase=case)


# -----------------------------------------------------------------------------
# Line noise on receive-in, near-end speech as the far end stops
# -----------------------------------------------------------------------------
def test_nlp_far_end():
    run("top_nlp_far_end", "tb_nlp_far_end", SMALL, seed=7601)


@pytest.mark.slow
def test_nlp_far_end_full():
    """Comfort noise under line noise measured over the 100 frames after 1 s."""
    run("top_nlp_far_end_full", "tb_nlp_far_end", SMALL, seed=7602, NLP_FRAMES=1100,
        MEASURED_FRAMES=100)
