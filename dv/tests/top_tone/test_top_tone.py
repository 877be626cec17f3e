# =============================================================================
# test_top_tone.py
# Top-level tone disabler builds against the block model
# =============================================================================

import pytest
from top_builds import SMALL, SMALL_REDUCED, run

CASES = ["test_answer_tone", "test_tone_without_reversal", "test_never_disabled",
         "test_second_frequency", "test_new_call_and_reset"]


# -----------------------------------------------------------------------------
# Short settings, both builds
# -----------------------------------------------------------------------------
def test_tone_default_build():
    run("top_tone", "tb_top_tone", SMALL, seed=6101, testcase=CASES)


def test_tone_default_release():
    run("top_tone_release", "tb_top_tone", SMALL, seed=6101,
        testcase="test_release_after_silence")


def test_tone_default_holding_slot():
    run("top_tone_holding", "tb_top_tone", SMALL, seed=6101,
        testcase="test_tone_while_holding_slot")


def test_tone_reduced_build():
    run("top_tone_reduced", "tb_top_tone", SMALL_REDUCED, seed=6102, TONE_FRAMES=80)


# -----------------------------------------------------------------------------
# Reset settings
# -----------------------------------------------------------------------------
@pytest.mark.slow
def test_tone_reset_settings():
    run("top_tone_reset_settings", "tb_top_tone_default", SMALL, seed=6103)


# -----------------------------------------------------------------------------
# Steady tones 35 to 60 Hz off TONE_FREQ
# -----------------------------------------------------------------------------
def test_tone_steady_off_frequency():
    run("top_tone_steady", "tb_top_tone_steady", SMALL, seed=6105)
