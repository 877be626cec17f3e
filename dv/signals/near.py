# =============================================================================
# near.py
# Near-end talker and double-talk scenes
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .mix import double_talk, frames_of
from .noise import SAMPLE_RATE, band_limited_noise
from .speech import speech_like

# Far-end talker with short pauses, so that most near-end speech meets it
FAR_PAUSE = (0.2, 0.6)


def active_rms(samples, active):
    samples = np.asarray(samples, dtype=float)
    if not np.any(active):
        return 0.0
    return float(np.sqrt(np.mean(samples[active] ** 2)))


def near_end_speech(rng, receive_in, far_active=None, offset_db=0.0, start=0,
                    talk_spurt=(0.8, 2.5), pause=(0.3, 1.5), lead=None):
    """Near-end speech whose active level equals the receive-in active level.

    receive_in is the far-end signal as it enters the block. far_active marks
    its talk spurts (all samples when None). offset_db shifts the near-end
    level against receive-in. Speech starts at sample start, and its first
    syllable lead seconds later (after a random pause when None).
    Returns (samples, active).
    """
    receive_in = np.asarray(receive_in, dtype=float)
    length = len(receive_in)
    if far_active is None:
        far_active = np.ones(length, dtype=bool)
    target = active_rms(receive_in, far_active) * 10.0 ** (offset_db / 20.0)

    speech, speech_active = speech_like(rng, length - start, -20.0, talk_spurt, pause, lead)
    near = np.zeros(length)
    active = np.zeros(length, dtype=bool)
    near[start:] = speech
    active[start:] = speech_active
    level = active_rms(near, active)
    if level > 0.0:
        near *= target / level
    return near, active


@dataclass
class Scene:
    """Frames of one channel with the near-end activity per frame."""
    receive_in: np.ndarray
    send_in: np.ndarray
    near_active: np.ndarray
    far_active: np.ndarray


def scene_of(far, far_active, path, near=None, near_active=None):
    mix = double_talk(far, path, near, near_active)
    length = len(mix.receive_in)
    if near_active is None:
        near_active = np.zeros(length, dtype=bool)
    return Scene(frames_of(mix.receive_in), frames_of(mix.send_in),
                 frames_of(near_active).any(axis=1), frames_of(far_active).any(axis=1))


def converge_then_talk(rng, path, converge_frames, talk_frames, near=True,
                       level_dbfs=-20.0, near_offset_db=0.0, onsets=None):
    """Band-limited noise to converge on, then far-end speech with or without
    near-end speech at the receive-in level.

    onsets gives the talk frames at which the far-end and the near-end
    talker first speak. Each starts after a random pause when it is None.
    The same draws are made with and without near end, so two calls with
    generators in the same state differ only in the near-end signal.
    """
    frame = 8
    far_lead, near_lead = (None, None) if onsets is None else \
        (onset * frame / SAMPLE_RATE for onset in onsets)
    noise = band_limited_noise(rng, converge_frames * frame, level_dbfs)
    far, far_active = speech_like(rng, talk_frames * frame, level_dbfs, pause=FAR_PAUSE,
                                  lead=far_lead)
    speech, speech_active = near_end_speech(rng, far, far_active, near_offset_db,
                                            lead=near_lead)
    if not near:
        speech, speech_active = None, None

    receive_in = np.concatenate([noise, far])
    noise_active = np.ones(len(noise), dtype=bool)
    far_active = np.concatenate([noise_active, far_active])
    if speech is not None:
        speech = np.concatenate([np.zeros(len(noise)), speech])
        speech_active = np.concatenate([np.zeros(len(noise), dtype=bool), speech_active])
    return scene_of(receive_in, far_active, path, speech, speech_active)
