# =============================================================================
# test_nlp_model.py
# NLP figures on the block model: comfort noise level and clipping
# =============================================================================

import numpy as np
import pytest

import signals
from adapt_env import short_path
from near_model import ModelDriver
from signals.mix import to_int16

NOISE_DBFS = -60.0
CONVERGE_FRAMES = 600
SILENT_FRAMES = 1000
TALK_FRAMES = 2000
LEVEL_TOLERANCE_DB = 2.0
CHANNEL = 3


def far_end(rng, frames, kind):
    if kind == "noise":
        return signals.band_limited_noise(rng, frames * 8)
    return signals.speech_like(rng, frames * 8, -20.0, pause=(0.2, 0.6))[0]


def single_talk_scene(rng, taps, level_dbfs, far, order):
    """Send-in background noise throughout. With order "noise first" the call
    opens with one second of far-end silence and then converges in far-end
    single talk. With "far first" it converges, falls silent for one second
    and talks again. Returns frames of receive-in and send-in, the noise
    alone and the first frame of the measured talk."""
    path = short_path(rng, taps)
    if order == "noise first":
        parts = [np.zeros(SILENT_FRAMES * 8), far_end(rng, CONVERGE_FRAMES + TALK_FRAMES, far)]
        talk = SILENT_FRAMES + CONVERGE_FRAMES
        silent = slice(0, SILENT_FRAMES)
    else:
        parts = [signals.band_limited_noise(rng, CONVERGE_FRAMES * 8),
                 np.zeros(SILENT_FRAMES * 8), far_end(rng, TALK_FRAMES, far)]
        talk = CONVERGE_FRAMES + SILENT_FRAMES
        silent = slice(CONVERGE_FRAMES, CONVERGE_FRAMES + SILENT_FRAMES)
    call = signals.path_change_call(np.concatenate(parts), [path], [])
    noise = signals.room_noise(rng, call.send_in.size, level_dbfs)
    send_in = to_int16(call.send_in.reshape(-1) + noise)
    return call.receive_in, signals.frames_of(send_in), signals.frames_of(noise)[silent], talk


def run_single_talk(seed, level_dbfs, far="noise", order="noise first", taps=64, cng_en=1):
    rng = np.random.default_rng(seed)
    receive_in, send_in, noise, talk = single_talk_scene(rng, taps, level_dbfs, far, order)
    driver = ModelDriver(num_channels=8, num_taps=taps, cng_en=cng_en)
    driver.start_call(CHANNEL, msel=0)
    driver.idle()
    outputs, suppressed, near = [], [], []
    for frame in range(len(receive_in)):
        out = driver.period({CHANNEL: (receive_in[frame], send_in[frame])})
        outputs.append(out[CHANNEL])
        suppressed.append(driver.model.nlp.state[CHANNEL].suppress)
        near.append(driver.decision(CHANNEL)[0])
    return (np.array(outputs)[talk:], np.array(suppressed)[talk:], np.array(near)[talk:],
            noise, driver.model.noise_level[CHANNEL])


@pytest.mark.parametrize("seed, far, order", [
    (91, "noise", "noise first"), (92, "speech", "noise first"),
    (93, "noise", "far first"), (94, "speech", "far first")])
def test_comfort_noise_level(seed, far, order):
    outputs, suppressed, near, noise, estimate = run_single_talk(seed, NOISE_DBFS, far, order)
    frames = outputs[suppressed]
    reference = signals.power_dbfs(noise)
    print(f"\nseed {seed}, far-end {far}, {order}: {len(frames)} of {len(outputs)} talk "
          f"frames suppressed, near end declared in {near.mean() * 100:.1f}% of them, "
          f"ST_NOISE {estimate}")
    assert len(frames) >= len(outputs) // 10, "too few suppressed frames to measure"
    gap = signals.power_dbfs(frames) - reference
    print(f"comfort noise {signals.power_dbfs(frames):.2f} dBFS against send-in noise "
          f"{reference:.2f} dBFS, {gap:+.2f} dB")
    assert abs(gap) <= LEVEL_TOLERANCE_DB


def test_silence_without_generator():
    outputs, suppressed, _, _, _ = run_single_talk(95, NOISE_DBFS, cng_en=0)
    assert suppressed.any()
    assert not outputs[suppressed].any()


# -----------------------------------------------------------------------------
# Double talk
# -----------------------------------------------------------------------------
def test_near_end_clipping():
    """Near-end frames lost to suppression are counted, and in every talk
    spurt the first frame whose near-end level fails the NLP margin against
    the far reference is passed."""
    rng = np.random.default_rng(96)
    taps = 256
    path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
    scene = signals.converge_then_talk(rng, path, 1500, 3000, near=True)
    echo = signals.frames_of(signals.double_talk(scene.receive_in.reshape(-1), path).send_in)
    near_level = np.abs(scene.send_in.astype(float) - echo).sum(axis=1)
    driver = ModelDriver(num_channels=8, num_taps=taps)
    driver.start_call(0, msel=1)
    driver.idle()
    margin = driver.model.nlp.config
    suppressed, reference = [], []
    for frame in range(len(scene.receive_in)):
        driver.period({0: (scene.receive_in[frame], scene.send_in[frame])})
        suppressed.append(driver.model.nlp.state[0].suppress)
        reference.append(driver.model.nlp.state[0].reference)
    suppressed = np.array(suppressed)
    audible = near_level * margin[0].margin >= np.array(reference) * 16

    # Talk spurts of the near end after convergence
    active = scene.near_active
    starts = [f for f in range(1501, len(active)) if active[f] and not active[f - 1]]
    first_passed, loud_passed, loud_spurts = 0, 0, 0
    for start in starts:
        end = start
        while end < len(active) and active[end]:
            end += 1
        first_passed += int(not suppressed[start])
        loud = [f for f in range(start, end) if audible[f]]
        if loud:
            loud_spurts += 1
            loud_passed += int(not suppressed[loud[0]])
    clipped = int(np.sum(suppressed[1500:] & active[1500:]))
    counted = driver.model.stats[0].near_clipped
    print(f"\n{clipped} near-end frames suppressed of {int(active[1500:].sum())}, "
          f"ST_NEAR_CLIPPED {counted}; first frame passed in {first_passed} of "
          f"{len(starts)} spurts, first frame above the margin passed in {loud_passed} "
          f"of {loud_spurts}")
    assert loud_spurts and loud_passed == loud_spurts


# -----------------------------------------------------------------------------
# Receive-in carrying line noise only
# -----------------------------------------------------------------------------
# Converging frames, line-noise frames and the last frames measured. The
# short run is the CI check, the full one measures 0.5 s after 1 s of line noise.
LINE_SHORT = (200, 150, 60)
LINE_FULL = (600, 1500, 500)


def run_line_noise(seed, white, converge, line, measured, taps=64):
    rng = np.random.default_rng(seed)
    scene = signals.line_noise_call(rng, short_path(rng, taps), converge, line, white=white)
    driver = ModelDriver(num_channels=8, num_taps=taps)
    driver.start_call(CHANNEL, msel=0)
    driver.idle()
    outputs, suppressed = [], []
    for frame in range(len(scene.receive_in)):
        out = driver.period({CHANNEL: (scene.receive_in[frame], scene.send_in[frame])})
        outputs.append(out[CHANNEL])
        suppressed.append(driver.model.nlp.state[CHANNEL].suppress)
    window = slice(len(outputs) - measured, None)
    frames = np.array(outputs)[window][np.array(suppressed)[window]]
    reference = signals.power_dbfs(scene.noise[scene.line_start:])
    print(f"\nseed {seed}, {'white' if white else 'band-limited'} line noise: "
          f"{len(frames)} of {measured} frames suppressed, ST_NOISE "
          f"{driver.model.noise_level[CHANNEL]}, {driver.model.xfer_counts[CHANNEL]} transfers")
    assert len(frames) >= measured // 2, "too few suppressed frames to measure"
    gap = signals.power_dbfs(frames) - reference
    print(f"comfort noise {signals.power_dbfs(frames):.2f} dBFS against send-in noise "
          f"{reference:.2f} dBFS, {gap:+.2f} dB")
    return gap


@pytest.mark.parametrize("seed, white", [(97, False), (98, True)])
def test_comfort_noise_line_noise_short(seed, white):
    assert abs(run_line_noise(seed, white, *LINE_SHORT)) <= LEVEL_TOLERANCE_DB


@pytest.mark.slow
@pytest.mark.parametrize("seed, white", [(97, False), (98, True), (99, False), (100, True)])
def test_comfort_noise_line_noise(seed, white):
    """Receive-in noise at -48 dBm0 keeps the far end active all the time.
    The comfort noise is within 2 dB of the -60 dBm0 send-in noise after 1 s."""
    assert abs(run_line_noise(seed, white, *LINE_FULL)) <= LEVEL_TOLERANCE_DB


# -----------------------------------------------------------------------------
# Near-end speech as the far end stops
# -----------------------------------------------------------------------------
BREAK_FAR_FRAMES = 300
BREAK_NEAR_FRAMES = 250
FAR_ACTIVE = 512
RELEASE_RESET = 32


@pytest.mark.parametrize("seed, taps", [(101, 64), (102, 64), (103, 256)])
def test_break_in_hold(seed, taps):
    """Far-end talk at -10 dBm0 on a 15 dB path stops and near-end speech at
    -30 dBm0 starts at once. Suppression ends within one tail plus RELEASE
    frames of the last receive-in frame at the far-end level."""
    rng = np.random.default_rng(seed)
    path = short_path(rng, taps, erl_db=15.0)
    scene = signals.far_then_near(rng, path, BREAK_FAR_FRAMES, BREAK_NEAR_FRAMES)
    driver = ModelDriver(num_channels=8, num_taps=taps)
    driver.start_call(CHANNEL, msel=0 if taps == 64 else 1)
    driver.idle()
    suppressed = []
    for frame in range(len(scene.receive_in)):
        driver.period({CHANNEL: (scene.receive_in[frame], scene.send_in[frame])})
        suppressed.append(driver.model.nlp.state[CHANNEL].suppress)
    suppressed = np.array(suppressed)

    levels = np.abs(scene.receive_in.astype(int)).sum(axis=1)
    last = int(np.flatnonzero(levels >= FAR_ACTIVE)[-1])
    bound = taps // 64 * 8 + RELEASE_RESET
    held = np.flatnonzero(suppressed[last + 1:])
    clipped = int(np.sum(suppressed[scene.stop:] & scene.near_active[scene.stop:]))
    print(f"\nseed {seed}, {taps} taps: last far-end frame {last}, suppressed "
          f"{len(held)} frames after it (bound {bound}), {clipped} near-end frames "
          f"replaced, {driver.model.xfer_counts[CHANNEL]} transfers")
    assert suppressed[:scene.stop].any(), "the far-end talk was never suppressed"
    assert len(held) == 0 or held[-1] < bound
