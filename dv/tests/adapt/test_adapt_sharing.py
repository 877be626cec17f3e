# =============================================================================
# test_adapt_sharing.py
# Park and warm load when channels outnumber slots
# =============================================================================

import numpy as np
import pytest
from slecmodel.adapt import CLEAR
from scenarios import (FRAME_SAMPLES, channel_signal, frozen_erle, measurement_signal,
                       run_fixed, signals)

TARGET_ERLE_DB = 30.0
CARRY_MEAN_DB = 1.5
CARRY_WORST_DB = 10.0
STRETCH_EDGE = 32


class StretchRecorder:
    """Background ERLE at the start and end of every slot tenure."""

    def __init__(self, runs, change_at=None):
        self.runs = runs
        self.change_at = change_at
        self.current = {}
        self.stretches = {channel: [] for channel in range(len(runs))}
        self.copies = []
        self.releases = 0
        self.warm_sources = []

    def __call__(self, model, frame, output):
        held = set()
        for slot, channel, reset, errors in output.slots:
            held.add(channel)
            z = self.runs[channel].send_in[frame]
            stretch = self.current.setdefault(channel, [])
            stretch.append((float(np.abs(z).sum()), float(np.abs(errors).sum()), frame))
        for channel in list(self.current):
            if channel not in held:
                self.stretches[channel].append(self.current.pop(channel))
        self.releases += len(output.releases)
        for kind, channel, slot, tail in output.copies:
            self.copies.append((frame, kind, channel, slot))
            if kind == CLEAR:
                self.warm_sources.append(model.memory.park_valid[channel])

    @staticmethod
    def erle(levels):
        z = sum(level[0] for level in levels)
        e = sum(level[1] for level in levels)
        return 20.0 * np.log10(z / max(e, 1.0))

    def carried(self):
        """(channel, end of one tenure, start of the next) in dB."""
        rows = []
        for channel, stretches in self.stretches.items():
            for before, after in zip(stretches, stretches[1:]):
                if self.change_at is not None and before[-1][2] < self.change_at <= after[-1][2]:
                    continue
                if len(before) >= 2 * STRETCH_EDGE and len(after) >= 2 * STRETCH_EDGE:
                    rows.append((channel, self.erle(before[-STRETCH_EDGE:]),
                                 self.erle(after[2:2 + STRETCH_EDGE])))
        return rows


def share(seed, taps, channels, quantum, frames, change_at=None):
    rng = np.random.default_rng(seed)
    runs, measures = [], []
    for _ in range(channels):
        path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
        runs.append(channel_signal(rng, frames, path))
        if change_at is not None:
            changed = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
            runs[-1].send_in[change_at:] = late_send_in(runs[-1], changed, change_at)
            runs[-1].path = changed
        measures.append(measurement_signal(rng, runs[-1].path))
    recorder = StretchRecorder(runs, change_at)
    model, _ = run_fixed(runs, taps, frames, num_slots=channels // 2, quantum=quantum,
                         observer=recorder)
    erle = frozen_erle(model, runs, measures)
    return model, recorder, erle, runs


def late_send_in(run, path, start):
    """Send-in after an echo path change at frame start, same receive-in."""
    echo = path.apply(run.receive_in.reshape(-1))
    return signals.to_int16(echo).reshape(-1, FRAME_SAMPLES)[start:]


def report(recorder, erle):
    rows = recorder.carried()
    print(f"\n{'channel':>7} {'end dB':>7} {'next start dB':>14}")
    for channel, before, after in rows:
        print(f"{channel:7d} {before:7.1f} {after:14.1f}")
    print("foreground ERLE dB:", " ".join(f"{v:.1f}" for v in erle))
    grants = sum(1 for c in recorder.copies if c[1] == CLEAR)
    print(f"releases {recorder.releases}, grants {grants}, "
          f"warm from park {sum(recorder.warm_sources)}")
    return rows


def check(model, recorder, erle, runs):
    rows = report(recorder, erle)
    assert rows, "no channel held two long tenures"
    # A restart from zero would cost 30 dB or more at every grant. Single pairs
    # vary by a few dB because each side is a 32-frame estimate.
    changes = [after - before for _, before, after in rows]
    print(f"mean change at a new tenure {np.mean(changes):+.2f} dB, worst {min(changes):+.2f} dB")
    assert np.mean(changes) >= -CARRY_MEAN_DB
    for channel, before, after in rows:
        assert after >= before - CARRY_WORST_DB, \
            f"channel {channel}: {before:.1f} dB before eviction, {after:.1f} dB after"
    for channel, value in enumerate(erle):
        assert value >= TARGET_ERLE_DB, f"channel {channel}: {value:.1f} dB"


def test_park_warm_256_taps():
    check(*share(31, 256, 8, 64, 2400))


def test_park_warm_after_path_change_256_taps():
    check(*share(32, 256, 8, 64, 4000, change_at=1600))


@pytest.mark.slow
def test_park_warm_full_tail():
    check(*share(33, 1024, 8, 256, 5000))


@pytest.mark.slow
def test_park_warm_after_path_change_full_tail():
    check(*share(34, 1024, 8, 256, 9000, change_at=4000))
