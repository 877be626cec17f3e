# =============================================================================
# echo.py
# Sparse hybrid echo paths with bulk delay and dispersion
# =============================================================================

from dataclasses import dataclass

import numpy as np
from scipy import signal

from .noise import BAND, SAMPLE_RATE


@dataclass
class EchoPath:
    taps: np.ndarray
    delay: int
    erl_db: float

    def apply(self, x):
        """Echo of x, full length of x, in float."""
        return signal.lfilter(self.taps, [1.0], np.asarray(x, dtype=float))

    @property
    def length(self):
        return len(self.taps)


def in_band_gain(taps, band=BAND, points=512):
    frequencies = np.linspace(band[0], band[1], points)
    _, response = signal.freqz(taps, worN=frequencies, fs=SAMPLE_RATE)
    return float(np.mean(np.abs(response) ** 2))


def sparse_echo_path(rng, erl_db=None, delay=None, dispersion=None,
                     max_delay=800, max_length=1024):
    """A hybrid-like path: a few decaying reflections after a bulk delay.

    erl_db defaults to a draw from 6 to 20 dB, delay to a draw up to
    max_delay samples (100 ms at 800), and dispersion to 4 to 12 ms.
    """
    if erl_db is None:
        erl_db = float(rng.uniform(6.0, 20.0))
    if dispersion is None:
        dispersion = int(rng.integers(32, 97))
    if delay is None:
        delay = int(rng.integers(0, max_delay + 1))
    delay = min(delay, max_length - dispersion)

    # Reflections with a decaying envelope
    body = np.zeros(dispersion)
    reflections = int(rng.integers(2, 6))
    positions = np.sort(rng.choice(dispersion // 2, size=reflections, replace=False))
    for position in positions:
        body[position] = rng.choice([-1.0, 1.0]) * rng.uniform(0.3, 1.0) \
            * np.exp(-position / (dispersion / 4))

    # Hybrid ringing, a damped band-pass resonance
    centre = rng.uniform(500.0, 1500.0)
    b, a = signal.iirpeak(centre, Q=rng.uniform(0.7, 1.5), fs=SAMPLE_RATE)
    body = signal.lfilter(b, a, body)
    body *= np.hanning(2 * dispersion)[dispersion:] ** 0.5

    taps = np.concatenate([np.zeros(delay), body])
    taps *= 10.0 ** (-erl_db / 20.0) / np.sqrt(in_band_gain(taps))
    return EchoPath(taps, delay, erl_db)
