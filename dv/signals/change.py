# =============================================================================
# change.py
# Echo path changes on a running call
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .mix import FRAME_SAMPLES, frames_of, to_int16


@dataclass
class PathChange:
    """Send-in of a call whose hybrid switches from one path to another."""
    receive_in: np.ndarray
    send_in: np.ndarray
    near_active: np.ndarray
    change_frames: list


def changing_echo(receive_in, paths, change_samples):
    """Echo of receive_in through paths[k] from change_samples[k - 1] on.

    Each path filters the whole signal, so the new path starts with its own
    response to the earlier receive-in, as a switched hybrid does.
    """
    receive_in = np.asarray(receive_in, dtype=float)
    echo = paths[0].apply(receive_in)
    for path, start in zip(paths[1:], change_samples):
        echo[start:] = path.apply(receive_in)[start:]
    return echo


def path_change_call(receive_in, paths, change_frames, near=None, near_active=None):
    """Receive-in and send-in frames with a path change at the start of each
    frame in change_frames. receive_in is quantized first, so the echo is what
    the canceller sees through the path."""
    receive_in = to_int16(receive_in)
    starts = [frame * FRAME_SAMPLES for frame in change_frames]
    echo = changing_echo(receive_in, paths, starts)
    if near is None:
        near = np.zeros(len(receive_in))
        near_active = np.zeros(len(receive_in), dtype=bool)
    send_in = to_int16(echo + near)
    return PathChange(frames_of(receive_in), frames_of(send_in),
                      frames_of(near_active).any(axis=1), list(change_frames))
