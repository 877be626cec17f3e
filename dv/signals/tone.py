# =============================================================================
# tone.py
# Single tones with optional phase reversals
# =============================================================================

import numpy as np

from .noise import SAMPLE_RATE

# A 0 dBm0 sine has this peak on the 16-bit linear scale
DBM0_PEAK = 22650.0

ANSWER_FREQUENCY = 2100.0
ANSWER_REVERSAL_MS = 450.0


def dbm0_to_peak(level_dbm0):
    return DBM0_PEAK * 10.0 ** (level_dbm0 / 20.0)


def tone(length, frequency=ANSWER_FREQUENCY, level_dbm0=-20.0, start=0, stop=None,
         reversal_ms=None, reversal_degrees=180.0, phase_degrees=0.0):
    """Float samples of a sine that runs from sample start to sample stop.

    With reversal_ms the phase jumps by reversal_degrees every reversal_ms
    after the start, as in an answer tone.
    """
    stop = length if stop is None else min(stop, length)
    out = np.zeros(length)
    if stop <= start:
        return out
    n = np.arange(stop - start)
    phase = 2 * np.pi * frequency * n / SAMPLE_RATE + np.radians(phase_degrees)
    if reversal_ms is not None:
        period = int(round(reversal_ms * SAMPLE_RATE / 1000.0))
        phase += np.radians(reversal_degrees) * (n // period)
    out[start:stop] = dbm0_to_peak(level_dbm0) * np.sin(phase)
    return out


def answer_tone(length, level_dbm0=-20.0, start=0, stop=None, frequency=ANSWER_FREQUENCY,
                reversal_degrees=180.0):
    """2,100 Hz with a phase reversal every 450 ms."""
    return tone(length, frequency, level_dbm0, start, stop, ANSWER_REVERSAL_MS,
                reversal_degrees)


def first_reversal(start):
    """Sample of the first reversal of an answer tone that starts at start."""
    return start + int(round(ANSWER_REVERSAL_MS * SAMPLE_RATE / 1000.0))
