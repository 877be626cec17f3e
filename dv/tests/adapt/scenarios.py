# =============================================================================
# scenarios.py
# Model-level runs shared by the adaptation tests
# =============================================================================

import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from scipy import signal

DV = Path(__file__).resolve().parents[2]
for folder in (DV, DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import signals  # noqa: E402
from slecmodel.adapt import AdaptSystem  # noqa: E402
from double import DoubleCanceller, DoubleConfig  # noqa: E402

FRAME_SAMPLES = 8
MEASURE_SETTLE = 160
MEASURE_FRAMES = 250


@dataclass
class ChannelRun:
    path: object
    receive_in: np.ndarray
    send_in: np.ndarray
    near_active: np.ndarray = None
    transfers: list = field(default_factory=list)
    background: np.ndarray = None
    double_background: np.ndarray = None


def erle_db(send_in, send_out):
    send_in = np.asarray(send_in, dtype=float)
    send_out = np.asarray(send_out, dtype=float)
    return 10.0 * np.log10(np.sum(send_in ** 2) / max(np.sum(send_out ** 2), 1e-9))


def measurement_signal(rng, path, level_dbfs=-20.0):
    """Band-limited noise through the same path for the frozen measurement."""
    frames = MEASURE_SETTLE + MEASURE_FRAMES
    noise = signals.band_limited_noise(rng, frames * FRAME_SAMPLES, level_dbfs)
    mix = signals.double_talk(noise, path)
    return signals.frames_of(mix.receive_in), signals.frames_of(mix.send_in)


def channel_signal(rng, frames, path, far="noise", near_level=None, near_start=0,
                   level_dbfs=-20.0):
    """Receive-in and send-in of one channel; near-end speech from near_start."""
    length = frames * FRAME_SAMPLES
    if far == "noise":
        far_signal = signals.band_limited_noise(rng, length, level_dbfs)
    else:
        far_signal, _ = signals.speech_like(rng, length, level_dbfs)
    near = None
    active = np.zeros(length, dtype=bool)
    if near_level is not None:
        speech, speech_active = signals.speech_like(rng, length - near_start * 8,
                                                    near_level)
        near = np.zeros(length)
        near[near_start * 8:] = speech
        active[near_start * 8:] = speech_active
    mix = signals.double_talk(far_signal, path, near, active)
    return ChannelRun(path, signals.frames_of(mix.receive_in),
                      signals.frames_of(mix.send_in), signals.frames_of(active).any(axis=1))


def run_fixed(runs, taps, frames, num_slots=None, quantum=256, configure=None,
              measure=None, observer=None):
    """Adapt every run for frames periods, then freeze and measure ERLE.

    Returns the ERLE per channel in dB (None entries when measure is None).
    """
    channels = max(8, len(runs))
    model = AdaptSystem(num_channels=channels, num_taps=taps,
                        num_slots=num_slots or channels, quantum=quantum)
    for channel in range(len(runs)):
        model.configure(channel, enable=True, tail=taps // 64)
        if configure:
            configure(model, channel)
    for frame in range(frames):
        output = model.period({c: (r.receive_in[frame], r.send_in[frame])
                               for c, r in enumerate(runs)})
        for channel in output.transfers:
            runs[channel].transfers.append(frame)
        if observer:
            observer(model, frame, output)
    for channel, run in enumerate(runs):
        entry = model.sched.entries[channel]
        run.background = (model.memory.background[entry.slot] / 2.0 ** 23
                          if entry.hold else None)
    if measure is None:
        return model, [None] * len(runs)
    return model, frozen_erle(model, runs, measure)


def model_erle(coefficients, measure):
    """ERLE of a model given in real units, on the measurement signal."""
    x = measure[0].reshape(-1).astype(float)
    z = measure[1].reshape(-1).astype(float)
    y = signal.lfilter(coefficients, [1.0], x)
    start = MEASURE_SETTLE * FRAME_SAMPLES
    return erle_db(z[start:], z[start:] - y[start:])


def frozen_erle(model, runs, measure):
    """INHIBIT every channel and drive the measurement signal."""
    for channel in range(len(runs)):
        model.configure(channel, inhibit=True)
    power_in = np.zeros(len(runs))
    power_out = np.zeros(len(runs))
    for frame in range(MEASURE_SETTLE + MEASURE_FRAMES):
        output = model.period({c: (measure[c][0][frame], measure[c][1][frame])
                               for c in range(len(runs))})
        if frame >= MEASURE_SETTLE:
            for channel in range(len(runs)):
                z = measure[channel][1][frame].astype(float)
                e = np.asarray(output.send_out[channel], dtype=float)
                power_in[channel] += np.sum(z ** 2)
                power_out[channel] += np.sum(e ** 2)
    return [10.0 * np.log10(i / max(o, 1e-9)) for i, o in zip(power_in, power_out)]


def run_double(run, taps, frames, measure, channel=0, **options):
    model = DoubleCanceller(DoubleConfig(taps=taps, channel=channel, **options))
    for frame in range(frames):
        model.period(run.receive_in[frame], run.send_in[frame])
    run.double_background = model.background.copy()
    model.inhibit = True
    power_in = power_out = 0.0
    for frame in range(MEASURE_SETTLE + MEASURE_FRAMES):
        error = model.period(measure[0][frame], measure[1][frame])
        if frame >= MEASURE_SETTLE:
            power_in += float(np.sum(measure[1][frame].astype(float) ** 2))
            power_out += float(np.sum(error ** 2))
    return 10.0 * np.log10(power_in / max(power_out, 1e-9)), model
