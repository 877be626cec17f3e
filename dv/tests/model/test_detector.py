# =============================================================================
# test_detector.py
# Detector model against hand-worked beats
# =============================================================================

import pytest

from slecmodel import regmap as rm
from slecmodel.adapt import CLS_DTD, AdaptSystem
from slecmodel.adapt.scheduler import SlotScheduler
from slecmodel.detector import NearEndDetector

RESET = rm.CFG_RESET_FIXED[rm.CH_DETECT]
LG_256 = 2051
LG_512 = 2307
LG_1024 = 2563
LG_4096 = 3075
LG_32768 = 3843
LG_ERROR_FLOOR = 1283
CANCELLED = LG_4096 - LG_ERROR_FLOOR
TWICE_PATH_MARGIN = 510


def fresh(register=RESET):
    detector = NearEndDetector(4)
    detector.apply(0, register, True, False)
    detector.start_pass()
    return detector


def settled():
    """A detector whose new-call mark has been taken."""
    detector = fresh()
    detector.marked[0] = False
    return detector, detector.state[0]


def erl(state):
    return min(state.erl_block, *state.erl_blocks)


def strobes(detector, foreground, background=None):
    detector.foreground_level(0, foreground)
    if background is not None:
        detector.background_level(0, background)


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


def test_margin_halves_in_the_hold():
    # lg(32768) - lg(2720) = 3843 - 2921; an ERL of 1024 puts it between the margins
    detector, state = settled()
    state.erl_blocks = [1024] * 4
    state.erl_block = 1024
    loss = LG_32768 - 2921
    assert 1024 - 128 <= loss < 1024 - 64
    assert not detector.beat(0, 32768, 2720)[0].near_end
    state.hold = 1
    assert detector.beat(0, 32768, 2720)[0].near_end
    assert state.hold == 32


def test_louder_echo_learnt_by_the_background_is_not_near_end():
    # Previous frame: foreground ERLE 0, background ERLE 1792 (both thresholds met)
    detector, state = settled()
    state.erl_blocks = [2560] * 4
    state.erl_block = 2560
    state.processed = True
    state.send_level_previous = LG_4096
    strobes(detector, 4096, 32)
    assert not detector.beat(0, 32768, 4096)[0].near_end
    assert state.hold == 0

    # Without the background level the same frame is near end
    strobes(detector, 4096)
    assert detector.beat(0, 32768, 4096)[0].near_end


def test_louder_needs_the_background_far_ahead():
    # Background ERLE 1792, foreground ERLE 1307 (lg(120) = 1768)
    detector, state = settled()
    state.erl_blocks = [2560] * 4
    state.erl_block = 2560
    state.processed = True
    state.send_level_previous = LG_4096
    strobes(detector, 120, 32)
    assert detector.beat(0, 32768, 4096)[0].near_end


# -----------------------------------------------------------------------------
# ERL estimate
# -----------------------------------------------------------------------------
def test_erl_starts_at_6_db_and_follows_trained_frames():
    # lg(32768) - lg(512) = 1536; each beat trains the frame before it
    detector, state = settled()
    assert erl(state) == 256
    for _ in range(128):
        strobes(detector, 32)
        detector.beat(0, 32768, 512)
    assert erl(state) == 256
    strobes(detector, 32)
    detector.beat(0, 32768, 512)
    assert erl(state) == LG_32768 - LG_512


def test_erl_trains_one_beat_later_and_only_cancelled_frames():
    detector, state = settled()
    detector.beat(0, 32768, 512)
    assert state.erl_count == 0

    # Foreground ERLE lg(512) - lg(64) = 768 trains the previous frame
    strobes(detector, 64)
    detector.beat(0, 32768, 512)
    assert state.erl_count == 1 and state.erl_block == LG_32768 - LG_512

    # An ERLE of 256 L from either model trains nothing
    strobes(detector, 256, 256)
    detector.beat(0, 32768, 512)
    assert state.erl_count == 1


def test_erl_background_alone_trains():
    detector, state = settled()
    detector.beat(0, 32768, 512)
    strobes(detector, 512, 64)
    detector.beat(0, 32768, 512)
    assert state.erl_count == 1


def test_erl_trains_on_echo_of_an_earlier_far_end_frame():
    # Receive-in silent in the frame, far-end level held by the window
    detector, state = settled()
    detector.beat(0, 32768, 0)
    detector.beat(0, 0, 512)
    strobes(detector, 32)
    detector.beat(0, 0, 0)
    assert state.erl_count == 1 and state.erl_block == LG_32768 - LG_512


def test_erl_needs_far_end_and_send_in():
    detector, state = settled()
    for x_level, z_level in ((511, 512), (32768, 511)):
        detector.beat(0, x_level, z_level)
        strobes(detector, 32)
        detector.beat(0, 0, 0)
        assert state.erl_count == 0
        state.processed = False


def test_erl_never_below_6_db():
    # Apparent loss of -768 L, cancelled by the foreground
    detector, state = settled()
    for _ in range(130):
        strobes(detector, 32)
        detector.beat(0, 4096, 32768)
    assert state.erl_count > 0
    assert erl(state) == 256 and state.erl_block == 256


def test_undeclared_near_end_does_not_train():
    # Loss of 768 L against an ERL of 800 L, not cancelled by either model
    detector, state = settled()
    state.erl_blocks = [800] * 4
    state.erl_block = 800
    for _ in range(200):
        strobes(detector, 4096, 4096)
        beat, _ = detector.beat(0, 32768, 4096)
        assert not beat.near_end
    assert state.erl_count == 0 and erl(state) == 800


# -----------------------------------------------------------------------------
# Path change
# -----------------------------------------------------------------------------
def converged(detector):
    """Far end alone, both models cancelling to the error floor."""
    state = detector.state[0]
    detector.marked[0] = False
    state.processed = True
    state.candidate_previous = state.receive_previous = True
    state.send_level_previous = LG_4096
    state.foreground_erle = state.background_erle = state.best_erle = CANCELLED
    return state


def changed_frames(detector, frames, foreground=16384, background=32):
    """Beats after a path change: the foreground error is 12 dB above send-in
    (qf = -512) and the background cancels 42 dB (qb = 1792)."""
    state = detector.state[0]
    out = []
    for _ in range(frames):
        strobes(detector, foreground, background)
        beat, pushed = detector.beat(0, 32768, 4096)
        out.append((beat.path_change, pushed, state.path_count, state.foreground_erle))
    return out


def test_path_change_after_four_hits():
    # sf falls from 1792 by a quarter of the gap a beat; hits once below 512
    detector = fresh()
    state = converged(detector)
    assert changed_frames(detector, 7) == [
        (False, False, 0, 1216), (False, False, 0, 784), (False, False, 1, 460),
        (False, False, 2, 217), (False, False, 3, 34), (True, True, 0, -103),
        (False, False, 0, -206)]
    assert state.path_hold == 63
    assert state.best_erle == -104


def test_one_declaration_per_change():
    detector = fresh()
    converged(detector)
    declared = [entry[0] for entry in changed_frames(detector, 200)]
    assert declared.count(True) == 1


def test_path_hold_blocks_hits():
    detector = fresh()
    state = converged(detector)
    state.path_hold = 4
    out = changed_frames(detector, 8)
    assert [entry[2] for entry in out] == [0, 0, 0, 0, 1, 2, 3, 0]
    assert out[7][0]


def test_foreground_still_cancelling_is_not_a_path_change():
    # Foreground at 1024 L (24 dB), 30 dB below its best, background at 1792
    detector = fresh()
    state = converged(detector)
    state.best_erle = 4000
    out = changed_frames(detector, 100, foreground=256)
    assert state.foreground_erle == 1024
    assert not any(entry[0] for entry in out)


def test_no_path_change_without_background_level():
    detector = fresh()
    state = converged(detector)
    for _ in range(8):
        strobes(detector, 4096)
        beat, _ = detector.beat(0, 32768, 4096)
        assert not beat.path_change
    assert state.path_count == 0
    assert state.background_erle == CANCELLED


def test_background_lead_must_exceed_twice_the_margin():
    # qb = 512 holds sb at 510, exactly 2 mp above sf
    detector = fresh()
    state = converged(detector)
    state.background_erle = TWICE_PATH_MARGIN
    state.foreground_erle = 0
    state.best_erle = 4000
    out = changed_frames(detector, 8, foreground=4096, background=1024)
    assert LG_4096 - LG_1024 == 512
    assert state.background_erle == TWICE_PATH_MARGIN
    assert not any(entry[0] for entry in out)


def test_near_end_clears_the_count():
    detector = fresh()
    state = converged(detector)
    changed_frames(detector, 5)
    assert state.path_count == 3
    strobes(detector, 4096)
    beat, _ = detector.beat(0, 4096, 60000)
    assert beat.near_end and not beat.path_change
    assert state.path_count == 0


def test_miss_lowers_the_count():
    detector = fresh()
    state = converged(detector)
    changed_frames(detector, 4)
    assert state.path_count == 2
    changed_frames(detector, 1, foreground=32, background=4096)
    assert state.path_count == 1


def test_silent_far_end_is_not_evaluated():
    # The frame with X below 512 is not evaluated at the beat after it
    detector = fresh()
    state = converged(detector)
    changed_frames(detector, 4)
    strobes(detector, 16384, 32)
    detector.beat(0, 511, 4096)
    kept = (state.path_count, state.foreground_erle, state.best_erle)
    assert kept[0] == 3
    strobes(detector, 4096, 32)
    beat, _ = detector.beat(0, 32768, 4096)
    assert not beat.path_change
    assert (state.path_count, state.foreground_erle, state.best_erle) == kept


def test_first_convergence_is_not_a_path_change():
    # Foreground ERLE rising step by step, background well ahead
    detector = fresh()
    detector.beat(0, 32768, 4096)
    declared = []
    for frame in range(300):
        foreground = max(32, 4096 >> (frame // 40))
        strobes(detector, foreground, 32)
        beat, _ = detector.beat(0, 32768, 4096)
        declared.append(beat.path_change)
    assert not any(declared)


def test_class_fifo_holds_four_and_retries():
    detector = NearEndDetector(6)
    for channel in range(6):
        detector.apply(channel, RESET, True, False)
        state = detector.state[channel]
        state.processed = True
        state.candidate_previous = state.receive_previous = True
        state.send_level_previous = LG_4096
        state.foreground_erle = 0
        state.best_erle = 4000
        state.background_erle = CANCELLED
        state.path_count = 3
        detector.foreground_level(channel, 4096)
        detector.background_level(channel, 32)
    detector.start_pass()
    detector.marked = [False] * 6
    pushed = [detector.beat(channel, 32768, 4096)[1] for channel in range(6)]
    assert pushed == [True] * 4 + [False] * 2
    detector.start_pass()
    assert [detector.beat(channel, 32768, 4096)[1] for channel in range(6)] == \
        [False] * 4 + [True] * 2


# -----------------------------------------------------------------------------
# Slot reset on a path change
# -----------------------------------------------------------------------------
def test_path_change_resets_the_held_slot_at_the_next_apply():
    sched = SlotScheduler(4, 2)
    sched.apply(1, True, False, False, 0, 1, True, False)
    sched.boundary(False)
    entry = sched.entries[1]
    assert entry.hold
    list(sched.slot_stream())
    sched.class_update(1, CLS_DTD, True, True)
    assert not any(reset for _, _, _, reset, _ in sched.slot_stream())
    assert sched.apply(1, True, False, False, 0, 1, False, False) == entry.slot
    resets = {slot: reset for slot, _, _, reset, _ in sched.slot_stream()}
    assert resets[entry.slot]
    assert sched.apply(1, True, False, False, 0, 1, False, False) is None


def test_path_change_without_slot_resets_nothing_later():
    sched = SlotScheduler(4, 2)
    sched.apply(2, True, False, False, 0, 1, True, False)
    sched.class_update(2, CLS_DTD, True, True)
    assert sched.apply(2, True, False, False, 0, 1, False, False) is None
    sched.boundary(False)
    assert sched.entries[2].hold
    assert sched.apply(2, True, False, False, 0, 1, False, False) is None


def test_path_change_restarts_the_background_from_zero():
    system = AdaptSystem(num_channels=2, num_taps=64, num_slots=2)
    system.configure(0, enable=True, tail=1)
    frame = ([1000, -1000] * 4, [100, -100] * 4)
    for _ in range(3):
        system.period({0: frame})
    slot = system.sched.entries[0].slot
    assert system.memory.bg_valid[slot] and system.memory.background[slot].any()
    output = system.period({0: frame}, class_updates=[(0, CLS_DTD, True, True)])
    assert output.slots[0][:3] == (slot, 0, False)

    # A zero model gives e_b = z in the first sample of the next frame
    output = system.period({0: frame})
    slot_entry = output.slots[0]
    assert slot_entry[:3] == (slot, 0, True)
    assert slot_entry[3][0] == frame[1][0]
    assert system.memory.bg_valid[slot]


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


def test_path_change_clears_the_park_of_a_channel_without_slot():
    system = AdaptSystem(num_channels=2, num_taps=64, num_slots=1, quantum=64)
    system.configure(0, enable=True, tail=1)
    frame = ([1000, -1000] * 4, [100, -100] * 4)
    for _ in range(2 * system.quantum - 1):
        system.period({0: frame})
    assert system.sched.entries[0].hold and system.memory.park_valid[0]
    assert system.sched.entries[0].held_full and system.sched.pointer == 1

    # The path change makes 0 a waiting channel again, and the new call on 1
    # comes first in walk order at the quantum end
    system.configure(1, enable=True, tail=1)
    output = system.period({0: frame, 1: frame}, class_updates=[(0, CLS_DTD, True, True)])
    assert output.quantum_end and output.releases == [(0, 0)]
    assert system.memory.park_valid[0] and system.memory.park[0].any()

    system.period({0: frame, 1: frame})
    assert not system.sched.entries[0].hold
    assert not system.memory.park_valid[0] and not system.memory.park[0].any()
