# =============================================================================
# speech.py
# Speech-like talker: pulse-excited formants with syllabic envelopes
# =============================================================================

import numpy as np
from scipy import signal

from .noise import SAMPLE_RATE, band_filter, level_to_rms

FORMANT_RANGES = ((300.0, 850.0), (850.0, 2300.0), (2300.0, 3200.0))


def _syllable(rng, length, pitch):
    """One voiced syllable, unit-scaled, before its envelope."""
    excitation = np.zeros(length)
    glide = np.linspace(1.0, rng.uniform(0.85, 1.15), length)
    phase = np.cumsum(pitch * glide / SAMPLE_RATE)
    excitation[np.flatnonzero(np.diff(np.floor(phase), prepend=-1.0) > 0)] = 1.0
    excitation = signal.lfilter([1.0], [1.0, -0.9], excitation)

    voiced = np.zeros(length)
    for low, high in FORMANT_RANGES:
        centre = rng.uniform(low, high)
        bandwidth = rng.uniform(60.0, 160.0)
        radius = np.exp(-np.pi * bandwidth / SAMPLE_RATE)
        denominator = [1.0, -2.0 * radius * np.cos(2 * np.pi * centre / SAMPLE_RATE),
                       radius ** 2]
        voiced += signal.lfilter([1.0 - radius], denominator, excitation) \
            * rng.uniform(0.4, 1.0)

    # Some syllables open with a fricative
    if rng.random() < 0.3:
        burst = min(length, int(rng.uniform(0.03, 0.08) * SAMPLE_RATE))
        noise = signal.sosfilt(band_filter((2000.0, 3500.0), 4), rng.standard_normal(burst))
        voiced[:burst] += 0.5 * noise * np.std(voiced) / max(np.std(noise), 1e-9)
    return voiced


def speech_like(rng, length, level_dbfs=-20.0, talk_spurt=(0.8, 2.5), pause=(0.3, 1.5),
                lead=None):
    """Returns (samples, active) with the active level set to level_dbfs.
    The first syllable starts lead seconds in, or after a random pause of up
    to the longest pause when lead is None."""
    out = np.zeros(length)
    active = np.zeros(length, dtype=bool)
    if lead is None:
        lead = rng.uniform(0.0, pause[1])
    position = int(lead * SAMPLE_RATE)
    pitch = rng.uniform(100.0, 220.0)
    while position < length:
        spurt_end = min(length, position + int(rng.uniform(*talk_spurt) * SAMPLE_RATE))
        while position < spurt_end:
            duration = int(rng.uniform(0.12, 0.30) * SAMPLE_RATE)
            end = min(length, position + duration)
            count = end - position
            if count >= SAMPLE_RATE // 50:
                envelope = np.ones(count)
                attack = min(count // 2, int(rng.uniform(0.02, 0.04) * SAMPLE_RATE))
                decay = min(count - attack, int(rng.uniform(0.04, 0.08) * SAMPLE_RATE))
                envelope[:attack] = 0.5 - 0.5 * np.cos(np.linspace(0, np.pi, attack))
                envelope[count - decay:] = 0.5 + 0.5 * np.cos(np.linspace(0, np.pi, decay))
                out[position:end] = _syllable(rng, count, pitch) * envelope \
                    * rng.uniform(0.5, 1.0)
                active[position:end] = True
            position = end + int(rng.uniform(0.03, 0.15) * SAMPLE_RATE)
        position = spurt_end + int(rng.uniform(*pause) * SAMPLE_RATE)

    # Telephone band, which also removes the DC of the pulse train
    out = signal.sosfilt(band_filter(), out)
    if active.any():
        out *= level_to_rms(level_dbfs) / np.sqrt(np.mean(out[active] ** 2))
    return out, active
