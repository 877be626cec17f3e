# =============================================================================
# test_top_near.py
# Top-level detector builds against the bit-exact model
# =============================================================================

import pytest
from top_builds import SMALL, SMALL_REDUCED, TAIL_256, TAIL_1024, run

# -----------------------------------------------------------------------------
# Path changes
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("case", ["test_path_change",
                                  "test_path_change_in_hangover",
                                  "test_path_change_in_double_talk",
                                  "test_talk_in_qualifying_interval"])
def test_near_path(case):
    run(f"top_near_path_{case[5:]}", "tb_near_path", SMALL, seed=7101, testcase=case,
        CONVERGE_FRAMES=130, AFTER_FRAMES=50)


def test_near_path_reduced():
    run("top_near_path_reduced", "tb_near_path", SMALL_REDUCED, seed=7102,
        testcase="test_path_change", CONVERGE_FRAMES=130, AFTER_FRAMES=50)


def test_near_path_louder():
    """A change from 18 to 8 dB ERL is first taken for near-end speech."""
    run("top_near_path_louder", "tb_near_path", SMALL, seed=7104, testcase="test_path_change",
        CONVERGE_FRAMES=130, AFTER_FRAMES=100, ERL_DB="18,8")


@pytest.mark.slow
def test_near_path_recovery():
    run("top_near_path_recovery", "tb_near_path", SMALL, seed=7103,
        testcase="test_path_change", CONVERGE_FRAMES=300, AFTER_FRAMES=500, MEASURE_ERLE=1)


@pytest.mark.slow
def test_near_path_recovery_in_hangover():
    """ERLE 0.5 s after a path change inside a hangover, PATH_HANG clear."""
    run("top_near_path_recovery_hangover", "tb_near_path", SMALL, seed=7105,
        testcase="test_path_change_in_hangover", CONVERGE_FRAMES=300, AFTER_FRAMES=500,
        MEASURE_ERLE=1, PATH_HANG=0)


# -----------------------------------------------------------------------------
# Reset, new call and tail change
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("case", ["test_reset_while_declared",
                                  "test_new_call_while_declared",
                                  "test_tail_change_while_declared"])
def test_near_reset(case):
    run(f"top_near_reset_{case[5:]}", "tb_near_reset", TAIL_256, seed=7201, testcase=case)


# -----------------------------------------------------------------------------
# Double talk
# -----------------------------------------------------------------------------
# The near end starts 10 to 40 frames into the far-end speech, so that every
# channel has at least three intervals of double talk.
@pytest.mark.parametrize("near_gate", [0, 1])
def test_near_talk_short(near_gate):
    run(f"top_near_talk_{near_gate}", "tb_near_talk", TAIL_256, seed=7301 + near_gate,
        CONVERGE_FRAMES=260, TALK_FRAMES=100, NEAR_GATE=near_gate, SOUT_READY=0.8,
        NEAR_ONSET="10,40", MIN_TALK_FRAMES=48)


@pytest.mark.slow
@pytest.mark.parametrize("near_gate", [0, 1])
def test_near_talk(near_gate):
    """Double talk over 3,000 frames. test_near_talk_short checks the same
    limits in CI."""
    run(f"top_near_talk_long_{near_gate}", "tb_near_talk", TAIL_256, seed=7311 + near_gate,
        CONVERGE_FRAMES=1500, TALK_FRAMES=3000, NEAR_GATE=near_gate)


@pytest.mark.slow
@pytest.mark.parametrize("near_gate", [0, 1])
def test_near_talk_full_tail(near_gate):
    """Double talk at 1,024 taps. test_near_talk_short checks the same limits
    at 256 taps in CI."""
    run(f"top_near_talk_full_{near_gate}", "tb_near_talk", TAIL_1024, seed=7321 + near_gate,
        CONVERGE_FRAMES=1500, TALK_FRAMES=1500, NEAR_GATE=near_gate)
