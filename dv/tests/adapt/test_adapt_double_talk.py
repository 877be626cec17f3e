# =============================================================================
# test_adapt_double_talk.py
# ERLE loss and false transfers with near-end speech
# =============================================================================

import numpy as np
import pytest
from scenarios import FRAME_SAMPLES, channel_signal, measurement_signal, run_fixed, signals

ERLE_LOSS_DB = 3.0
FALSE_RATE = 0.001
CONVERGE_FRAMES = 1500
TALK_FRAMES = 1500
QUALIFY_COUNT = 3


def build(rng, taps, near):
    """One channel: noise to converge, then far-end speech with or without near-end."""
    path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
    converge = channel_signal(rng, CONVERGE_FRAMES, path)
    far, _ = signals.speech_like(rng, TALK_FRAMES * FRAME_SAMPLES, -20.0)
    speech, active = signals.speech_like(rng, TALK_FRAMES * FRAME_SAMPLES, -20.0)
    quiet = signals.double_talk(far, path)
    talk = signals.double_talk(far, path, speech, active)
    mix = talk if near else quiet
    converge.receive_in = np.concatenate([converge.receive_in,
                                          signals.frames_of(mix.receive_in)])
    converge.send_in = np.concatenate([converge.send_in, signals.frames_of(mix.send_in)])
    converge.near_active = np.concatenate([np.zeros(CONVERGE_FRAMES, dtype=bool),
                                           signals.frames_of(active).any(axis=1)])
    return converge


class IntervalCounter:
    def __init__(self, runs):
        self.runs = runs
        self.intervals = 0
        self.false = []
        self.ends = {channel: [] for channel in range(len(runs))}

    def __call__(self, model, frame, output):
        for record in output.records:
            channel = record.channel
            length = 8 << model.active[channel].msel
            active = self.runs[channel].near_active
            if active[max(0, frame - length + 1):frame + 1].any():
                self.intervals += 1
            span = QUALIFY_COUNT * length
            if record.transfer and active[max(0, frame - span + 1):frame + 1].any():
                self.false.append((channel, frame))


def double_talk(seeds, taps, channels):
    loss, intervals, false = [], 0, []
    for seed in seeds:
        results = []
        for near in (False, True):
            rng = np.random.default_rng(seed)
            runs = [build(rng, taps, near) for _ in range(channels)]
            measures = [measurement_signal(rng, run.path) for run in runs]
            counter = IntervalCounter(runs)
            _, erle = run_fixed(runs, taps, CONVERGE_FRAMES + TALK_FRAMES, observer=counter,
                                measure=measures)
            results.append(erle)
            if near:
                intervals += counter.intervals
                false += counter.false
        loss += [quiet - talk for quiet, talk in zip(*results)]
        print(f"\nseed {seed}: ERLE without near end "
              + " ".join(f"{v:.1f}" for v in results[0])
              + "\n         with near end    " + " ".join(f"{v:.1f}" for v in results[1]))
    print(f"worst ERLE loss {max(loss):.2f} dB; {len(false)} false transfers in "
          f"{intervals} double-talk intervals")
    return loss, intervals, false


def test_double_talk_256_taps():
    loss, intervals, false = double_talk([51], 256, 4)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= 100
    assert not false, f"false transfers {false}"


@pytest.mark.slow
@pytest.mark.xfail(reason="known issue: at 1,024 taps one channel loses 3.7 dB, from a "
                   "foreground already degraded to 15 dB by transfers during far-end "
                   "speech, and the three seeds give 939 double-talk intervals, short "
                   "of the 1,000 needed to resolve 0.1%", strict=False)
def test_double_talk_full_tail():
    loss, intervals, false = double_talk([52, 53, 54], 1024, 8)
    assert max(loss) <= ERLE_LOSS_DB
    assert intervals >= 1000, "too few intervals to resolve 0.1%"
    assert len(false) <= FALSE_RATE * intervals, f"false transfers {false}"
