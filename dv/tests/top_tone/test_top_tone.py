# =============================================================================
# test_top_tone.py
# Top-level tone disabler builds against the block model
# =============================================================================

import pytest
from top_builds import SMALL, SMALL_REDUCED, run

# Each case runs a few frames past the last event it checks: the disable at
# most 10 frames after the reversal at frame 67, a steady-tone detection near
# 4 x MIN_TIME frames, and a second detection after the new call at half the
# run.
CASES = {
    "test_answer_tone":           88,
    "test_tone_without_reversal": 60,
    "test_never_disabled":        64,
    "test_second_frequency":      80,
    "test_new_call_and_reset":    100,
}


# -----------------------------------------------------------------------------
# Short settings, both builds
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("case", CASES)
def test_tone_default_build(case):
    run(f"top_tone_{case[5:]}", "tb_top_tone", SMALL, seed=6101, testcase=case,
        TONE_FRAMES=CASES[case])


# The release is due at frame 95
def test_tone_default_release():
    run("top_tone_release", "tb_top_tone", SMALL, seed=6101,
        testcase="test_release_after_silence", TONE_FRAMES=104)


def test_tone_default_holding_slot():
    run("top_tone_holding", "tb_top_tone", SMALL, seed=6101,
        testcase="test_tone_while_holding_slot")


# Every channel is disabled in one pass. ST_STATE is read after every period
# and shows which of the four open offers were taken. The event FIFO is read
# out after every period, or every fourth, where it holds the TONE events of
# the disabling pass and of the next one together.
@pytest.mark.parametrize("check_every", [1, 4])
def test_tone_many_disabled(check_every):
    run(f"top_tone_many_disabled_{check_every}", "tb_top_tone", SMALL, seed=6106,
        testcase="test_many_disabled_in_one_pass", TONE_FRAMES=64, CHECK_EVERY=check_every)


# Every channel is disabled and released together, over and over. A release
# time of three frames puts each release one frame before the block end that
# disables again, so a channel whose release was dropped makes no offer
# there. With events left in the FIFO until period 72 and a release time of
# two frames, the TONE events of open offers meet a full FIFO.
def test_tone_release_after_open_offer():
    run("top_tone_release_open", "tb_top_tone", SMALL, seed=6107,
        testcase="test_disable_release_cycle", TONE_FRAMES=64, RELEASE_TIME=3)


def test_tone_open_offer_full_fifo():
    run("top_tone_open_full", "tb_top_tone", SMALL, seed=6108,
        testcase="test_disable_release_cycle", TONE_FRAMES=88, RELEASE_TIME=2, DRAIN_FROM=72)


# Without the tone disabler the cases check that no channel is disabled, so
# the run may stop before the first reversal.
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
