# =============================================================================
# test_adapt_double_talk.py
# ERLE loss and false transfers with near-end speech
# =============================================================================

import numpy as np
import pytest
from scenarios import (FRAME_SAMPLES, MEASURE_SETTLE, ChannelRun, erle_db,
                       measurement_signal, run_fixed, signals)

ERLE_LOSS_DB = 3.0
FALSE_RATE = 0.001
RESOLVE_INTERVALS = 1000
CONVERGE_FRAMES = 1500
QUALIFY_COUNT = 3


def build(rng, taps, talk_frames):
    """One channel: noise to converge, then far-end speech with near-end
    speech at the receive-in level.

    The echo is formed over the whole call. An echo restarted at the speech
    onset would drop the echo tail of the noise from send-in, which the
    background takes for a path change.
    """
    path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
    scene = signals.converge_then_talk(rng, path, CONVERGE_FRAMES, talk_frames)
    run = ChannelRun(path, scene.receive_in, scene.send_in, scene.near_active)
    return run, scene.far_active


def foreground_erle(coefficients, measure):
    """Frozen ERLE of Q1.15 foreground coefficients, with the replica rounding
    of the foreground engine."""
    x = measure[0].reshape(-1).astype(np.int64)
    z = measure[1].reshape(-1).astype(np.int64)
    acc = np.convolve(x, coefficients.astype(np.int64))[:len(x)]
    replica = np.clip((acc + (1 << 14)) >> 15, -32768, 32767)
    error = np.clip(z - replica, -32768, 32767)
    start = MEASURE_SETTLE * FRAME_SAMPLES
    return erle_db(z[start:], error[start:])


# -----------------------------------------------------------------------------
# Run observer
# -----------------------------------------------------------------------------
class TalkObserver:
    """Counts double-talk intervals and false transfers, and measures the
    foreground ERLE at the speech onset and after every later transfer.

    A double-talk interval has a frame with both talkers active. A transfer
    is false when near-end speech was present in any frame of the D intervals
    that qualified it.
    """

    def __init__(self, runs, far_active, measures, taps):
        self.near = [run.near_active for run in runs]
        self.talk = [run.near_active & far for run, far in zip(runs, far_active)]
        self.measures = measures
        self.taps = taps
        self.levels = [[] for _ in runs]
        self.intervals = 0
        self.false = []

    def measure(self, model, channel):
        coefficients = model.memory.foreground[channel, :self.taps]
        self.levels[channel].append(foreground_erle(coefficients, self.measures[channel]))

    def __call__(self, model, frame, output):
        if frame == CONVERGE_FRAMES - 1:
            for channel in range(len(self.levels)):
                self.measure(model, channel)
        for record in output.records:
            channel = record.channel
            length = 8 << model.active[channel].msel
            if self.talk[channel][max(0, frame - length + 1):frame + 1].any():
                self.intervals += 1
            if not record.transfer:
                continue
            span = QUALIFY_COUNT * length
            if self.near[channel][max(0, frame - span + 1):frame + 1].any():
                self.false.append((channel, frame))
            if frame >= CONVERGE_FRAMES:
                self.measure(model, channel)


def double_talk(seeds, taps, channels, talk_frames):
    """The loss of a channel is its highest foreground ERLE from the speech
    onset on, less its frozen ERLE at the end."""
    loss, intervals, false = [], 0, []
    for seed in seeds:
        rng = np.random.default_rng(seed)
        runs, far_active = zip(*(build(rng, taps, talk_frames) for _ in range(channels)))
        runs = list(runs)
        measures = [measurement_signal(rng, run.path) for run in runs]
        observer = TalkObserver(runs, far_active, measures, taps)
        _, erle = run_fixed(runs, taps, CONVERGE_FRAMES + talk_frames, observer=observer,
                            measure=measures)
        intervals += observer.intervals
        false += observer.false
        for levels, final in zip(observer.levels, erle):
            assert abs(levels[-1] - final) < 0.05, "snapshot and frozen ERLE disagree"
            loss.append(max(levels) - final)
        print(f"\nseed {seed}: ERLE at onset " + " ".join(f"{v[0]:.1f}" for v in observer.levels)
              + "\n         highest     " + " ".join(f"{max(v):.1f}" for v in observer.levels)
              + "\n         at end      " + " ".join(f"{v:.1f}" for v in erle))
    print(f"worst ERLE loss {max(loss):.2f} dB; {len(false)} false transfers in "
          f"{intervals} double-talk intervals")
    return loss, intervals, false


def test_double_talk_256_taps():
    loss, intervals, false = double_talk([51], 256, 4, 1500)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= 100
    assert not false, f"false transfers {false}"


@pytest.mark.slow
def test_double_talk_full_tail():
    loss, intervals, false = double_talk([52, 53, 54], 1024, 8, 4000)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= RESOLVE_INTERVALS, "too few intervals to resolve 0.1%"
    assert len(false) <= FALSE_RATE * intervals, f"false transfers {false}"
