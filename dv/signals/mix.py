# =============================================================================
# mix.py
# Quantization, framing and double-talk mixes
# =============================================================================

from dataclasses import dataclass

import numpy as np

FRAME_SAMPLES = 8


def to_int16(samples):
    return np.clip(np.round(samples), -32768, 32767).astype(np.int64)


def frames_of(samples):
    """Split a sample array into rows of eight."""
    samples = np.asarray(samples)
    count = len(samples) // FRAME_SAMPLES
    return samples[:count * FRAME_SAMPLES].reshape(count, FRAME_SAMPLES)


@dataclass
class DoubleTalk:
    receive_in: np.ndarray
    send_in: np.ndarray
    echo: np.ndarray
    near: np.ndarray
    near_active: np.ndarray


def double_talk(far, path, near=None, near_active=None):
    """Receive-in and send-in of a channel, both quantized to 16 bits.

    The echo is formed from the quantized receive-in, so it is what the
    canceller sees through the path.
    """
    receive_in = to_int16(far)
    echo = path.apply(receive_in)
    if near is None:
        near = np.zeros(len(receive_in))
        near_active = np.zeros(len(receive_in), dtype=bool)
    send_in = to_int16(echo + near)
    return DoubleTalk(receive_in, send_in, echo, near, near_active)
