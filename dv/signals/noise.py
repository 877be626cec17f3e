# =============================================================================
# noise.py
# Band-limited Gaussian noise at a set level
# =============================================================================

import numpy as np
from scipy import signal

SAMPLE_RATE = 8000
FULL_SCALE = 32768.0
BAND = (300.0, 3400.0)


def level_to_rms(level_dbfs):
    """RMS of a signal at level_dbfs, relative to a full-scale square wave."""
    return FULL_SCALE * 10.0 ** (level_dbfs / 20.0)


def band_filter(band=BAND, order=8):
    return signal.butter(order, band, btype="bandpass", fs=SAMPLE_RATE, output="sos")


def band_limited_noise(rng, length, level_dbfs=-20.0, band=BAND):
    """Float samples of 300 to 3,400 Hz noise with the given RMS level."""
    settle = 2048
    white = rng.standard_normal(length + settle)
    shaped = signal.sosfilt(band_filter(band), white)[settle:]
    return shaped * (level_to_rms(level_dbfs) / np.sqrt(np.mean(shaped ** 2)))
