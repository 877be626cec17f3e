# =============================================================================
# background.py
# Stationary background noise at the send-in side
# =============================================================================

import numpy as np
from scipy import signal

from .noise import BAND, SAMPLE_RATE, band_filter, level_to_rms

# Room noise falls off at about 5 dB per octave above 100 Hz
TILT_DB_PER_OCTAVE = 5.0


def room_noise(rng, length, level_dbfs=-50.0, band=BAND, tilt=TILT_DB_PER_OCTAVE):
    """Telephone-band room noise with a falling spectrum, at level_dbfs RMS."""
    settle = 4096
    white = rng.standard_normal(length + settle)
    spectrum = np.fft.rfft(white)
    frequencies = np.fft.rfftfreq(len(white), 1.0 / SAMPLE_RATE)
    octaves = np.log2(np.maximum(frequencies, 100.0) / 100.0)
    spectrum *= 10.0 ** (-tilt * octaves / 20.0)
    shaped = np.fft.irfft(spectrum, len(white))
    shaped = signal.sosfilt(band_filter(band), shaped)[settle:]
    return shaped * (level_to_rms(level_dbfs) / np.sqrt(np.mean(shaped ** 2)))


def power_dbfs(samples):
    """Mean power relative to a full-scale square wave, in dB."""
    samples = np.asarray(samples, dtype=float)
    power = float(np.mean(samples ** 2)) if samples.size else 0.0
    return 10.0 * np.log10(max(power, 1e-12) / 32768.0 ** 2)
