# =============================================================================
# test_nlp.py
# NLP model against hand-worked frames
# =============================================================================

import pytest

from slecmodel import regmap as rm
from slecmodel.detector import Beat
from slecmodel.nlp import SEED_BASE, Suppressor, comfort_noise, lfsr_bits

RESET = rm.CFG_RESET_FIXED[rm.CH_NLP]
ECHO = [10, -10, 10, -10, 10, -10, 10, -10]
SPEECH = [4000, -4000] * 4


def suppressor(cng_en=True, register=RESET, nlp=True, cng=True, tail=1):
    unit = Suppressor(4, cng_en=cng_en)
    unit.apply(1, nlp, cng, register, True, False, tail)
    return unit


def snapshot(unit, far_level, x_level=None, near_end=False, tone_disabled=False):
    x_level = far_level if x_level is None else x_level
    unit.beat(Beat(1, x_level, 0, tone_disabled, far_level, near_end, False))


def run(unit, count, far_level, error=ECHO, near_end=False, bypass=False, mute=False,
        x_level=None):
    frames = []
    for _ in range(count):
        snapshot(unit, far_level, x_level, near_end=near_end)
        frames.append(unit.frame(1, error, bypass, mute))
    return frames


# -----------------------------------------------------------------------------
# Generator
# -----------------------------------------------------------------------------
def test_lfsr_recurrence():
    seed = SEED_BASE + 1
    history = [(seed >> (31 - k)) & 1 for k in range(32)]
    for _ in range(64):
        history.append(history[-32] ^ history[-22] ^ history[-2] ^ history[-1])
    bits, new_seed = lfsr_bits(seed)
    assert bits == history[32:]
    assert new_seed == int("".join(map(str, history[-32:])), 2)


def test_noise_samples():
    bits = [1] * 8 + [0] * 8 + [1, 0, 0, 0, 0, 0, 0, 0] + [0] * 40
    samples = comfort_noise(bits, 1 << 10)
    amp = 163
    assert samples[:3] == [(255 * amp) >> 11, (-255 * amp) >> 11, (1 * amp) >> 11]
    assert max(comfort_noise([1] * 64, 1 << 22)) == (255 * 65535) >> 11


# -----------------------------------------------------------------------------
# Frame rule
# -----------------------------------------------------------------------------
def test_attack_then_suppress():
    frames = run(suppressor(), 4, 4096)
    assert [f.suppressed for f in frames] == [False, False, True, True]
    assert frames[0].samples == ECHO


@pytest.mark.parametrize("tail", [1, 4, 16])
def test_release_hold(tail):
    """Suppression ends TAIL x 8 + RELEASE frames after the last receive-in
    frame at the far-end level, while the detector's reference stays high."""
    unit = suppressor(tail=tail)
    run(unit, 3, 4096)
    bound = tail * 8 + 32
    held = run(unit, bound + 2, 4096, x_level=511)
    assert [f.suppressed for f in held] == [True] * bound + [False] * 2


def test_far_hold_restarts():
    unit = suppressor(tail=2)
    run(unit, 3, 4096)
    run(unit, 10, 4096, x_level=0)
    run(unit, 1, 4096, x_level=512)
    held = run(unit, 16 + 33, 4096, x_level=0)
    assert [f.suppressed for f in held] == [True] * 48 + [False]
    assert unit.state[1].hold == 0


def test_release_without_reference():
    """After the far-end hold the level test uses the reference of the last
    far-active frame, so the hangover holds even when FL has fallen."""
    unit = suppressor()
    run(unit, 3, 4096)
    held = run(unit, 8 + 33, 0, x_level=0)
    assert [f.suppressed for f in held] == [False] * 41
    unit = suppressor()
    run(unit, 3, 4096)
    run(unit, 8, 4096, x_level=0)
    held = run(unit, 33, 0, x_level=0)
    assert [f.suppressed for f in held] == [True] * 32 + [False]


def test_first_frame_of_near_end_passes():
    unit = suppressor()
    run(unit, 3, 4096)
    frame = run(unit, 1, 4096, error=SPEECH, near_end=True)[0]
    assert not frame.suppressed and frame.samples == SPEECH


def test_near_end_in_hold_is_clipped():
    unit = suppressor()
    run(unit, 3, 4096)
    frame = run(unit, 1, 4096, near_end=True)[0]
    assert frame.suppressed
    assert ("near_clipped", 1) in frame.updates


@pytest.mark.parametrize("cng_en, cng", [(False, True), (True, False)])
def test_silence_without_comfort_noise(cng_en, cng):
    unit = suppressor(cng_en=cng_en, cng=cng)
    frame = run(unit, 3, 4096)[-1]
    assert frame.suppressed and frame.samples == [0] * 8


@pytest.mark.parametrize("bypass, mute, nlp", [(True, False, True), (False, True, True),
                                               (False, False, False)])
def test_no_suppression_when_off(bypass, mute, nlp):
    unit = suppressor(nlp=nlp)
    frames = run(unit, 4, 4096, bypass=bypass, mute=mute)
    assert not any(f.suppressed for f in frames)


def test_tone_disabled_leaves_as_bypass():
    unit = suppressor()
    snapshot(unit, 4096, tone_disabled=True)
    frame = unit.frame(1, ECHO, False, False)
    assert frame.bypass and not frame.suppressed


# -----------------------------------------------------------------------------
# Noise estimate and statistics
# -----------------------------------------------------------------------------
LOUD = [125, -125] * 4


def test_noise_estimate_rises_and_falls():
    """The first frame sets a zero estimate, later frames move it by 1/64 up
    and 1/16 down, and a declared near end holds it."""
    unit = suppressor()
    snapshot(unit, 0)
    first = unit.frame(1, LOUD, False, False)
    assert unit.state[1].noise == 16000
    assert first.updates == [("nlp_state", 0), ("noise", 1000)]
    snapshot(unit, 0)
    unit.frame(1, [0] * 8, False, False)
    assert unit.state[1].noise == 16000 - 1000
    snapshot(unit, 0)
    unit.frame(1, LOUD * 2, False, False)
    assert unit.state[1].noise == 15000 + ((32000 - 15000) >> 6)
    held = unit.state[1].noise
    snapshot(unit, 0, near_end=True)
    unit.frame(1, [0] * 8, False, False)
    assert unit.state[1].noise == held


def test_noise_estimate_never_returns_to_zero():
    unit = suppressor()
    unit.state[1].noise = 1
    run(unit, 3, 0, error=[0] * 8)
    assert unit.state[1].noise == 1


@pytest.mark.parametrize("far", [False, True])
def test_noise_estimate_far_gate(far):
    """While the far end is active a frame above twice the estimate is left
    out, and one at twice the estimate or below still counts."""
    unit = suppressor()
    unit.state[1].noise = 7999
    level = 4096 if far else 0
    run(unit, 1, level, error=LOUD)
    assert unit.state[1].noise == (7999 if far else 7999 + ((16000 - 7999) >> 6))
    unit.state[1].noise = 8000
    run(unit, 1, level, error=LOUD)
    assert unit.state[1].noise == 8000 + ((16000 - 8000) >> 6)


def test_noise_estimate_in_far_hold():
    """The gate follows the held far end, not the receive-in of the frame."""
    unit = suppressor(tail=1)
    unit.state[1].noise = 1000
    run(unit, 1, 4096, error=[0] * 8)
    estimate = 1000 - (1000 >> 4)
    run(unit, 8, 4096, error=LOUD, x_level=0)
    assert unit.state[1].noise == estimate
    run(unit, 1, 4096, error=LOUD, x_level=0)
    assert unit.state[1].noise == estimate + ((16000 - estimate) >> 6)


@pytest.mark.parametrize("bypass, mute, nlp", [(True, False, True), (False, True, True),
                                               (False, False, False)])
def test_noise_estimate_on_every_frame(bypass, mute, nlp):
    unit = suppressor(nlp=nlp)
    run(unit, 2, 0, error=LOUD, bypass=bypass, mute=mute)
    run(unit, 1, 0, error=[0] * 8, bypass=bypass, mute=mute)
    assert unit.state[1].noise == 16000 - 1000


def test_comfort_noise_uses_estimate_as_read():
    """The gain of a suppressed frame comes from the estimate before that
    frame's own update."""
    unit = suppressor()
    unit.state[1].noise = 4000
    frames = run(unit, 3, 4096, error=[0] * 8)
    assert [f.suppressed for f in frames] == [False, False, True]
    seed = SEED_BASE + 1
    estimate = 4000
    for _ in range(2):
        _, seed = lfsr_bits(seed)
        estimate -= estimate >> 4
    bits, _ = lfsr_bits(seed)
    assert frames[-1].samples == comfort_noise(bits, estimate)
    assert frames[-1].samples != comfort_noise(bits, estimate - (estimate >> 4))


def test_new_call_restarts_generator():
    unit = suppressor()
    run(unit, 5, 4096)
    unit.apply(1, True, True, RESET, True, False, 1)
    assert unit.state[1].seed == SEED_BASE + 1 and unit.state[1].first
    assert unit.state[1].hold == 0
