# =============================================================================
# measure.py
# Figures taken from runs: ERLE, false transfers, detection time
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .background import power_dbfs

FRAME_MS = 1.0


def erle_db(send_in, send_out):
    """Ratio of send-in to send-out power over the same frames."""
    send_in = np.asarray(send_in, dtype=float)
    send_out = np.asarray(send_out, dtype=float)
    return 10.0 * np.log10(np.sum(send_in ** 2) / max(np.sum(send_out ** 2), 1e-9))


def level_gap_db(reference, measured):
    """Power of measured against reference, in dB (comfort noise against
    send-in noise, for example)."""
    return power_dbfs(measured) - power_dbfs(reference)


# -----------------------------------------------------------------------------
# Double-talk intervals and false transfers
# -----------------------------------------------------------------------------
@dataclass
class TalkCount:
    """Interval ends and transfers of one channel against its near-end
    activity. A double-talk interval has a frame with both talkers active.
    A transfer is counted false when near-end speech was present in any frame
    of the D intervals that qualified it, which is stricter than counting
    transfers at the end of double-talk intervals only."""
    near_active: np.ndarray
    interval_frames: int
    qualify_count: int
    far_active: np.ndarray = None
    intervals: int = 0
    talk_intervals: int = 0
    transfers: list = field(default_factory=list)
    false_transfers: list = field(default_factory=list)

    def interval_end(self, frame, transfer):
        first = max(0, frame - self.interval_frames + 1)
        both = self.near_active[first:frame + 1]
        if self.far_active is not None:
            both = both & self.far_active[first:frame + 1]
        self.intervals += 1
        if both.any():
            self.talk_intervals += 1
        if transfer:
            self.transfers.append(frame)
            span = self.qualify_count * self.interval_frames
            if self.near_active[max(0, frame - span + 1):frame + 1].any():
                self.false_transfers.append(frame)

    @property
    def false_rate(self):
        return len(self.false_transfers) / max(self.talk_intervals, 1)


def total_false_rate(counts):
    talk = sum(count.talk_intervals for count in counts)
    false = sum(len(count.false_transfers) for count in counts)
    return false, talk


# -----------------------------------------------------------------------------
# Detector timing
# -----------------------------------------------------------------------------
def detection_time_ms(change_frame, declared_frames):
    """Time from the first frame on the new path to the first frame in which
    a path change is declared, or None when none is."""
    later = [frame for frame in declared_frames if frame >= change_frame]
    if not later:
        return None
    return (min(later) - change_frame) * FRAME_MS


def recovery_time_ms(change_frame, erle_by_frame, target_db):
    """Time from the change until the per-frame ERLE first stays at or above
    target_db for the rest of the run, or None."""
    values = np.asarray(erle_by_frame[change_frame:], dtype=float)
    below = np.flatnonzero(values < target_db)
    if below.size == 0:
        return 0.0
    if below[-1] == len(values) - 1:
        return None
    return (below[-1] + 1) * FRAME_MS
