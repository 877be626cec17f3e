# =============================================================================
# test_near_model.py
# Detector figures on the block model: double talk and path changes
# =============================================================================

from functools import lru_cache

import numpy as np
import pytest

import signals
from slecmodel.adapt import TransferConfig
from adapt_env import short_path
from near_model import ModelDriver, foreground_erle, measurement_signal
from signals.measure import TalkCount, detection_time_ms, total_false_rate
from slecmodel import regmap as rm

ERLE_LOSS_DB = 3.0
FALSE_RATE = 0.001
CONVERGE_FRAMES = 1500
TALK_FRAMES = 3000
INTERVAL_FRAMES = 16
QUALIFY_COUNT = 3
DETECT_MS = 100.0
RECOVER_FRAMES = 500
ERLE_TARGET_DB = 30.0


def detect_register(near_gate):
    return rm.ch_detect(12, 32, 24, near_gate=near_gate)


def require_near_gate():
    assert "near_gate" in TransferConfig.__dataclass_fields__, \
        "the transfer model has no NEAR_GATE rule"


# -----------------------------------------------------------------------------
# Double talk
# -----------------------------------------------------------------------------
def talk_run(seed, taps, channels, near_gate):
    """Converge on noise, then far-end speech with near-end speech at the
    receive-in level. The foreground ERLE is taken at the speech onset and
    again whenever a transfer changes the foreground."""
    rng = np.random.default_rng(seed)
    driver = ModelDriver(num_channels=max(8, channels), num_taps=taps)
    foreground = driver.model.adapt.memory.foreground
    scenes, measures, counts = [], [], []
    for channel in range(channels):
        path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
        scene = signals.converge_then_talk(rng, path, CONVERGE_FRAMES, TALK_FRAMES)
        scenes.append(scene)
        measures.append(measurement_signal(rng, path))
        counts.append(TalkCount(scene.near_active, INTERVAL_FRAMES, QUALIFY_COUNT,
                                scene.far_active))
        driver.start_call(channel, msel=1, qualify=QUALIFY_COUNT, nlp=False,
                          detect=detect_register(near_gate))
    driver.idle()

    levels = [[] for _ in range(channels)]
    taken = [None] * channels
    declared = np.zeros((channels, CONVERGE_FRAMES + TALK_FRAMES), dtype=bool)
    changes = []
    for frame in range(CONVERGE_FRAMES + TALK_FRAMES):
        driver.period({c: (s.receive_in[frame], s.send_in[frame])
                       for c, s in enumerate(scenes)})
        for record in driver.records():
            if record.channel < channels:
                counts[record.channel].interval_end(frame, record.transfer)
        for channel in range(channels):
            near_end, path_change, _ = driver.decision(channel)
            declared[channel, frame] = near_end
            if path_change and frame >= CONVERGE_FRAMES:
                changes.append((channel, frame))
            if frame < CONVERGE_FRAMES - 1:
                continue
            coefficients = foreground[channel, :taps]
            if taken[channel] is None or not np.array_equal(coefficients, taken[channel]):
                taken[channel] = coefficients.copy()
                levels[channel].append(foreground_erle(coefficients, measures[channel]))

    erle = driver.frozen_erle(range(channels), dict(enumerate(measures)))
    final = [erle[c] for c in range(channels)]
    for channel_levels, value in zip(levels, final):
        assert abs(channel_levels[-1] - value) < 0.05, "snapshot and frozen ERLE disagree"
    return levels, final, counts, declared, scenes, changes


def double_talk(seeds, taps, channels, near_gate):
    """The loss of a channel is its highest foreground ERLE from the speech
    onset on, less its frozen ERLE at the end."""
    loss, counts, changes = [], [], []
    for seed in seeds:
        levels, final, talk_counts, declared, scenes, talk_changes = talk_run(
            seed, taps, channels, near_gate)
        changes += [(seed, channel, frame) for channel, frame in talk_changes]
        loss += [max(channel_levels) - value for channel_levels, value in zip(levels, final)]
        counts += talk_counts
        hits = sum(int(np.sum(d[CONVERGE_FRAMES:] & s.near_active[CONVERGE_FRAMES:]))
                   for d, s in zip(declared, scenes))
        speech = sum(int(np.sum(s.near_active[CONVERGE_FRAMES:])) for s in scenes)
        false = [(channel, frame) for channel, count in enumerate(talk_counts)
                 for frame in count.false_transfers]
        print(f"\nseed {seed}, {taps} taps, NEAR_GATE {int(near_gate)}: ERLE at onset "
              + " ".join(f"{v[0]:.1f}" for v in levels)
              + "\n    highest " + " ".join(f"{max(v):.1f}" for v in levels)
              + "\n    at end  " + " ".join(f"{v:.1f}" for v in final)
              + f"\n    near end declared in {hits} of {speech} near-end frames, "
              f"false transfers (channel, frame) {false}")
    false, talk_intervals = total_false_rate(counts)
    speech_intervals = len(seeds) * channels * (TALK_FRAMES // INTERVAL_FRAMES)
    print(f"{taps} taps, NEAR_GATE {int(near_gate)}: worst ERLE loss {max(loss):.2f} dB, "
          f"{false} false transfers in {talk_intervals} double-talk intervals, "
          f"path changes declared in {speech_intervals} intervals of speech "
          f"(seed, channel, frame): {changes}")
    assert len(changes) <= FALSE_RATE * speech_intervals, "path changes declared in speech"
    return loss, false, talk_intervals, changes


@pytest.mark.parametrize("near_gate", [False, True])
def test_double_talk_256_taps_short(near_gate):
    if near_gate:
        require_near_gate()
    loss, false, intervals, changes = double_talk([61], 256, 4, near_gate)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= 100
    assert false == 0


GATE_CLEAR = pytest.mark.xfail(
    reason="known issue: with NEAR_GATE clear, one false transfer (seed 63, channel 4, frame "
    "2314) costs 10.32 dB, because the three conditions alone pass near-end speech that starts "
    "20 dB below the echo", strict=True)


@pytest.mark.slow
@pytest.mark.parametrize("near_gate", [pytest.param(False, marks=GATE_CLEAR), True])
def test_double_talk_256_taps(near_gate):
    if near_gate:
        require_near_gate()
    loss, false, intervals, changes = double_talk(range(62, 67), 256, 8, near_gate)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= 1000, "too few intervals to resolve 0.1%"
    assert false <= FALSE_RATE * intervals


@pytest.mark.slow
@pytest.mark.parametrize("near_gate", [False, True])
def test_double_talk_1024_taps(near_gate):
    if near_gate:
        require_near_gate()
    loss, false, intervals, changes = double_talk(range(72, 75), 1024, 8, near_gate)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= 1000, "too few intervals to resolve 0.1%"
    assert false <= FALSE_RATE * intervals


# -----------------------------------------------------------------------------
# Path change
# -----------------------------------------------------------------------------
def path_change_run(seed, taps=64, converge=600, after=RECOVER_FRAMES, channel=2,
                    erl_db=(None, None)):
    rng = np.random.default_rng(seed)
    driver = ModelDriver(num_channels=8, num_taps=taps)
    first, second = (short_path(rng, taps, erl_db=erl) for erl in erl_db)
    total = converge + after
    far = signals.band_limited_noise(rng, total * 8, -20.0)
    call = signals.path_change_call(far, [first, second], [converge])
    measure = {channel: measurement_signal(rng, second)}
    driver.start_call(channel, msel=0, nlp=False)
    driver.idle()

    declared, urgent = [], []
    for frame in range(total):
        driver.period({channel: (call.receive_in[frame], call.send_in[frame])})
        _, path_change, _ = driver.decision(channel)
        if path_change:
            declared.append(frame)
            urgent.append(driver.urgent(channel))
    erle = driver.frozen_erle([channel], measure)[channel]
    return declared, urgent, erle


@pytest.mark.parametrize("seed", [81, 82, 83])
def test_path_change_detection_and_recovery(seed):
    converge = 600
    declared, urgent, erle = path_change_run(seed, converge=converge)
    detection = detection_time_ms(converge, declared)
    print(f"\nseed {seed}: path change declared at frames {declared}, detection "
          f"{detection} ms, ERLE {erle:.1f} dB {RECOVER_FRAMES} ms after the change")
    assert all(frame >= converge for frame in declared), "path change before the change"
    assert len(declared) == 1, "more than one declaration for one change"
    assert detection is not None and detection <= DETECT_MS
    assert urgent[0], "channel not urgent after the declaration"
    assert erle >= ERLE_TARGET_DB


@pytest.mark.parametrize("erl_db", [(18.0, 8.0), (8.0, 18.0)])
def test_path_change_between_losses(erl_db):
    converge = 600
    declared, _, erle = path_change_run(84, converge=converge, erl_db=erl_db)
    detection = detection_time_ms(converge, declared)
    print(f"\nERL {erl_db[0]} dB to {erl_db[1]} dB: path change declared at frames "
          f"{declared}, detection {detection} ms, ERLE {erle:.1f} dB after")
    assert declared == [converge + int(detection)], "declared outside the change"
    assert detection is not None and detection <= DETECT_MS


@pytest.mark.parametrize("path_hang", [False, True])
def test_path_change_in_hangover(path_hang):
    """A loud near-end burst starts the hangover and the path changes while it
    runs. With PATH_HANG the declaration ends the hangover. Either way the
    foreground must be back to the ERLE target within RECOVER_FRAMES of the
    change, because the declaration restarts the background from zero."""
    require_near_gate()
    rng = np.random.default_rng(87)
    taps, converge, after, channel = 64, 600, RECOVER_FRAMES, 2
    driver = ModelDriver(num_channels=8, num_taps=taps)
    first, second = short_path(rng, taps, erl_db=8.0), short_path(rng, taps, erl_db=18.0)
    total = converge + after
    far = signals.band_limited_noise(rng, total * 8, -20.0)
    burst = np.zeros(total * 8)
    burst[(converge - 60) * 8:(converge - 40) * 8] = signals.band_limited_noise(rng, 160, -10.0)
    call = signals.path_change_call(far, [first, second], [converge], burst, burst != 0)
    measure = {channel: measurement_signal(rng, second)}
    detect = rm.ch_detect(12, 32, 24, near_gate=True, path_hang=path_hang)
    driver.start_call(channel, msel=0, nlp=False, detect=detect)
    driver.idle()

    declared, hang, transfers = [], {}, []
    for frame in range(total):
        driver.period({channel: (call.receive_in[frame], call.send_in[frame])})
        hang[frame] = driver.model.adapt.xfer.channels[channel].hang
        if driver.decision(channel)[1]:
            declared.append(frame)
        if any(r.channel == channel and r.transfer for r in driver.records()):
            transfers.append(frame)
    erle = driver.frozen_erle([channel], measure)[channel]
    detection = detection_time_ms(converge, declared)
    after_change = [frame - converge for frame in transfers if frame >= converge]
    print(f"\nhangover left at the change {hang[converge - 1]}, declared at {declared}, "
          f"first transfer {after_change[:1]} frames after the change, ERLE {erle:.1f} dB")
    assert hang[converge - 1] > 0, "the change did not fall in a running hangover"
    assert len(declared) == 1 and detection is not None and detection <= DETECT_MS
    if path_hang:
        assert hang[converge + int(detection)] == 0, "the declaration left the hangover running"
    assert after_change, "no transfer after the change"
    assert erle >= ERLE_TARGET_DB


# -----------------------------------------------------------------------------
# Far-end single talk
# -----------------------------------------------------------------------------
SINGLE_TALK_NEAR_RATE = 0.05


@pytest.mark.parametrize("seed", [85, 86])
def test_no_near_end_in_single_talk(seed):
    """Echo alone must not be taken for near-end speech. The rate allowed is
    the team's criterion, because the specification gives none."""
    rng = np.random.default_rng(seed)
    driver = ModelDriver(num_channels=8, num_taps=64)
    path = short_path(rng, 64)
    frames = 1500
    call = signals.path_change_call(signals.band_limited_noise(rng, frames * 8), [path], [])
    driver.start_call(2, msel=0, nlp=False)
    driver.idle()
    near = []
    for frame in range(frames):
        driver.period({2: (call.receive_in[frame], call.send_in[frame])})
        near.append(driver.decision(2)[0])
    rate = float(np.mean(near[300:]))
    print(f"\nseed {seed}, ERL {path.erl_db:.1f} dB: near end declared in "
          f"{rate * 100:.1f}% of far-end single-talk frames")
    assert rate <= SINGLE_TALK_NEAR_RATE


# -----------------------------------------------------------------------------
# Lowest echo return loss
# -----------------------------------------------------------------------------
LOWEST_ERL_DB = 6.0
LOWEST_ERL_DELAY = 800
LOWEST_ERL_FRAMES = {64: 500, 1024: 2000}
LOWEST_ERL_SEEDS = [91, 92, 93, 94]


@lru_cache(maxsize=None)
def lowest_erl_call(seed, taps):
    """Echo alone on a 6 dB path with the reset detector and transfer
    settings, NEAR_GATE set. Returns the near-end decisions, the transfer
    frames and the frozen foreground ERLE."""
    channel = 2
    frames = LOWEST_ERL_FRAMES[taps]
    rng = np.random.default_rng(seed)
    path = short_path(rng, taps, erl_db=LOWEST_ERL_DB, max_delay=LOWEST_ERL_DELAY)
    far = signals.band_limited_noise(rng, frames * 8, -20.0)
    call = signals.path_change_call(far, [path], [])
    measure = {channel: measurement_signal(rng, path)}
    driver = ModelDriver(num_channels=8, num_taps=taps)
    driver.start_call(channel, msel=1, nlp=False)
    driver.idle()
    assert driver.model.shadow[channel][rm.CH_DETECT] & rm.DETECT_NEAR_GATE, \
        "NEAR_GATE is not at its reset value"

    near, transfers = [], []
    for frame in range(frames):
        driver.period({channel: (call.receive_in[frame], call.send_in[frame])})
        near.append(driver.decision(channel)[0])
        if any(r.channel == channel and r.transfer for r in driver.records()):
            transfers.append(frame)
    erle = driver.frozen_erle([channel], measure)[channel]
    print(f"\nseed {seed}, {taps} taps, delay {path.delay}: near end declared in "
          f"{sum(near)} of {frames} frames, transfers at {transfers}, ERLE {erle:.1f} dB")
    return near, transfers, erle


@pytest.mark.parametrize("taps", sorted(LOWEST_ERL_FRAMES))
@pytest.mark.parametrize("seed", LOWEST_ERL_SEEDS)
def test_echo_alone_at_lowest_erl(seed, taps):
    """The apparent loss of single frames can dip below the 6.02 dB floor of
    the ERL estimate by more than NEAR_MARGIN, so echo may be declared near
    end, yet the foreground must still reach the convergence target."""
    _, transfers, erle = lowest_erl_call(seed, taps)
    assert transfers, "no transfer"
    assert erle >= ERLE_TARGET_DB


def floor_held(rate):
    return pytest.mark.xfail(
        reason=f"known issue: echo alone is declared near end in {rate} of the frames, because "
        "the ERL estimate is held at its 6.02 dB floor while single frames of a 6 dB path show "
        "apparent losses more than NEAR_MARGIN below it", strict=True)


@pytest.mark.parametrize("seed", [91, pytest.param(92, marks=floor_held("5.8 %")),
                                  pytest.param(93, marks=floor_held("5.1 %")),
                                  pytest.param(94, marks=floor_held("5.8 %"))])
def test_no_near_end_at_lowest_erl(seed):
    """The single-talk criterion above, at full size on a 6 dB path."""
    near, _, _ = lowest_erl_call(seed, 1024)
    rate = float(np.mean(near[300:]))
    print(f"near end declared in {rate * 100:.1f}% of far-end single-talk frames")
    assert rate <= SINGLE_TALK_NEAR_RATE
