# =============================================================================
# suppress.py
# Scenes for the residual echo suppressor
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .background import room_noise
from .mix import double_talk, frames_of, to_int16
from .noise import band_limited_noise, level_to_rms
from .speech import speech_like
from .tone import DBM0_PEAK

FRAME_SAMPLES = 8

# A 0 dBm0 sine against the full-scale square wave of level_to_rms
DBM0_DBFS = 20.0 * np.log10(DBM0_PEAK / np.sqrt(2.0) / 32768.0)


def dbm0(level_dbm0):
    """Level in the dBFS scale of level_to_rms and power_dbfs."""
    return level_dbm0 + DBM0_DBFS


@dataclass
class NoiseScene:
    """Frames of one channel and the send-in background noise alone."""
    receive_in: np.ndarray
    send_in: np.ndarray
    noise: np.ndarray
    line_start: int


def line_noise_call(rng, path, converge_frames, line_frames, line_dbm0=-48.0,
                    noise_dbm0=-60.0, white=False, converge_dbfs=-20.0):
    """Far-end noise to converge on, then receive-in carrying line noise
    only. Send-in carries its background noise throughout."""
    line_length = line_frames * FRAME_SAMPLES
    if white:
        line = rng.standard_normal(line_length) * level_to_rms(dbm0(line_dbm0))
    else:
        line = band_limited_noise(rng, line_length, dbm0(line_dbm0))
    far = np.concatenate([band_limited_noise(rng, converge_frames * FRAME_SAMPLES,
                                             converge_dbfs), line])
    mix = double_talk(far, path)
    noise = room_noise(rng, len(far), dbm0(noise_dbm0))
    send_in = to_int16(mix.send_in + noise)
    return NoiseScene(frames_of(mix.receive_in), frames_of(send_in), frames_of(noise),
                      converge_frames)


@dataclass
class BreakIn:
    """Far-end talk that stops with near-end speech starting at once."""
    receive_in: np.ndarray
    send_in: np.ndarray
    near_active: np.ndarray
    stop: int


def far_then_near(rng, path, far_frames, near_frames, far_dbm0=-10.0, near_dbm0=-30.0):
    """Far-end noise for far_frames, then silence on receive-in and near-end
    speech from the first silent frame, without an opening pause."""
    far = np.concatenate([band_limited_noise(rng, far_frames * FRAME_SAMPLES, dbm0(far_dbm0)),
                          np.zeros(near_frames * FRAME_SAMPLES)])
    speech, active = speech_like(rng, near_frames * FRAME_SAMPLES, dbm0(near_dbm0),
                                 talk_spurt=(2.0, 3.0), pause=(0.0, 0.0))
    quiet = np.zeros(far_frames * FRAME_SAMPLES)
    near = np.concatenate([quiet, speech])
    near_active = np.concatenate([quiet.astype(bool), active])
    mix = double_talk(far, path, near, near_active)
    return BreakIn(frames_of(mix.receive_in), frames_of(mix.send_in),
                   frames_of(near_active).any(axis=1), far_frames)
