# =============================================================================
# test_detector.py
# Detector model against hand-worked beats
# =============================================================================

import pytest

from slecmodel import regmap as rm
from slecmodel.detector import NearEndDetector

RESET = rm.CFG_RESET_FIXED[rm.CH_DETECT]
LG_256 = 2051
LG_ERROR_FLOOR = 1283


def fresh(register=RESET):
    detector = NearEndDetector(4)
    detector.apply(0, register, True, False)
    detector.start_pass()
    return detector


# -----------------------------------------------------------------------------
# Near end
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("z_level, near", [(511, False), (512, True)])
def test_send_in_floor(z_level, near):
    detector = fresh()
    beat, _ = detector.beat(0, 0, z_level)
    assert beat.near_end is near
    assert beat.far_level == 0


def test_hold_releases_after_near_hold_frames():
    detector = fresh()
    assert detector.beat(0, 0, 4000)[0].near_end
    held = [detector.beat(0, 0, 0)[0].near_end for _ in range(34)]
    assert held == [True] * 32 + [False] * 2


def test_far_reference_covers_the_window():
    detector = fresh()
    levels = [detector.beat(0, 1000 if frame == 0 else 0, 0)[0].far_level
              for frame in range(162)]
    assert levels[:160] == [1000] * 160
    assert levels[160:] == [0, 0]


def settled():
    """A detector whose new-call mark has been taken."""
    detector = fresh()
    detector.marked[0] = False
    return detector, detector.state[0]


def erl(state):
    return min(state.erl_block, *state.erl_blocks)


def test_erl_starts_at_6_db_and_follows_the_window_minimum():
    # lg(32768) - lg(512) = 1536
    detector, state = settled()
    assert erl(state) == 256
    for _ in range(127):
        detector.beat(0, 32768, 512)
    assert erl(state) == 256
    detector.beat(0, 32768, 512)
    assert erl(state) == 1536


def test_erl_update_needs_send_in_above_the_floor():
    detector, state = settled()
    detector.beat(0, 32768, 511)
    assert state.erl_count == 0 and state.erl_block == 2560


def test_erl_update_skips_near_end():
    detector, state = settled()
    beat, _ = detector.beat(0, 4096, 60000)
    assert beat.near_end and state.hold == 32
    assert state.erl_count == 0 and state.erl_block == 2560


def test_margin_halves_in_the_hold():
    # lg(32768) - lg(2720) = 3843 - 2921; an ERL of 1024 puts it between the margins
    detector, state = settled()
    state.erl_blocks = [1024] * 4
    state.erl_block = 1024
    loss = 3843 - 2921
    assert 1024 - 128 <= loss < 1024 - 64
    assert not detector.beat(0, 32768, 2720)[0].near_end
    state.erl_block = 1024
    state.hold = 1
    assert detector.beat(0, 32768, 2720)[0].near_end
    assert state.hold == 32


# -----------------------------------------------------------------------------
# Path change
# -----------------------------------------------------------------------------
def converge(detector):
    """Far end alone with a foreground that cancels to the floor."""
    detector.beat(0, 4096, 256)
    detector.foreground_level(0, 1)
    detector.background_level(0, 1)
    detector.beat(0, 4096, 256)
    assert detector.state[0].best_erle == LG_256 - LG_ERROR_FLOOR


def test_path_change_after_four_hits():
    detector = fresh()
    converge(detector)
    changes = []
    for _ in range(6):
        detector.foreground_level(0, 256)
        detector.background_level(0, 1)
        beat, pushed = detector.beat(0, 4096, 256)
        changes.append((beat.path_change, pushed, detector.state[0].path_count))
    assert changes == [(False, False, 1), (False, False, 2), (False, False, 3),
                       (True, True, 0), (False, False, 0), (False, False, 0)]
    assert detector.state[0].path_hold == 62
    assert detector.state[0].best_erle == 0


def test_no_path_change_without_background_level():
    detector = fresh()
    converge(detector)
    for _ in range(8):
        detector.foreground_level(0, 256)
        beat, _ = detector.beat(0, 4096, 256)
        assert not beat.path_change
    assert detector.state[0].path_count == 0


def test_near_end_clears_the_count():
    detector = fresh()
    converge(detector)
    for _ in range(3):
        detector.foreground_level(0, 256)
        detector.background_level(0, 1)
        detector.beat(0, 4096, 256)
    assert detector.state[0].path_count == 3
    detector.foreground_level(0, 256)
    detector.background_level(0, 1)
    beat, _ = detector.beat(0, 4096, 60000)
    assert beat.near_end and not beat.path_change
    assert detector.state[0].path_count == 0


def test_miss_lowers_the_count():
    detector = fresh()
    converge(detector)
    for level in (256, 256, 1):
        detector.foreground_level(0, level)
        detector.background_level(0, 1)
        detector.beat(0, 4096, 256)
    assert detector.state[0].path_count == 1


def test_class_fifo_holds_four_and_retries():
    detector = NearEndDetector(6)
    for channel in range(6):
        detector.apply(channel, RESET, True, False)
        detector.state[channel].processed = True
        detector.state[channel].best_erle = 4000
        detector.state[channel].path_count = 3
        detector.state[channel].send_level_previous = LG_256
        detector.foreground_level(channel, 256)
        detector.background_level(channel, 1)
    detector.start_pass()
    detector.marked = [False] * 6
    pushed = [detector.beat(channel, 4096, 256)[1] for channel in range(6)]
    assert pushed == [True] * 4 + [False] * 2
    detector.start_pass()
    assert [detector.beat(channel, 4096, 256)[1] for channel in range(6)] == \
        [False] * 4 + [True] * 2


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def test_state_update_only_on_change():
    detector = fresh()
    detector.beat(0, 0, 4000)
    assert [(u.kind, u.value) for u in detector.foreground_level(0, 0)] == \
        [("detect_state", rm.STATE_NEAR_END), ("near_frames", 1)]
    detector.beat(0, 0, 4000)
    assert [(u.kind, u.value) for u in detector.foreground_level(0, 0)] == \
        [("near_frames", 1)]
    for _ in range(33):
        detector.beat(0, 0, 0)
        updates = detector.foreground_level(0, 0)
    assert [(u.kind, u.value) for u in updates] == [("detect_state", 0)]


def test_undelivered_record_carries_its_count():
    detector = fresh()
    detector.beat(0, 0, 4000)
    detector.beat(0, 0, 4000)
    assert [(u.kind, u.value) for u in detector.foreground_level(0, 0)] == \
        [("detect_state", rm.STATE_NEAR_END), ("near_frames", 2)]


def test_new_call_resets_detector_not_reports():
    detector = fresh()
    detector.beat(0, 0, 4000)
    detector.foreground_level(0, 0)
    detector.apply(0, RESET, True, False)
    beat, _ = detector.beat(0, 0, 0)
    assert not beat.near_end
    assert erl(detector.state[0]) == 256
    assert [(u.kind, u.value) for u in detector.foreground_level(0, 0)] == \
        [("detect_state", 0)]
