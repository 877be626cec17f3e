# =============================================================================
# tb_near_talk.py
# Double talk at the receive-in level, ERLE loss and false transfers
# =============================================================================

import os

import cocotb
import numpy as np

import signals
from adapt_env import call_span
from near_env import FrameCall, measurement_call, open_near
from near_model import foreground_erle
from signals.measure import TalkCount, total_false_rate
from slecmodel import regmap as rm

CHANNELS = (0, 1, 2, 3)
MSEL = 1
QUALIFY = 3
ERLE_LOSS_DB = 3.0
MEASURE_FRAMES = 60
SETTLE_FRAMES = 8


@cocotb.test()
async def test_double_talk(dut):
    converge = int(os.environ.get("CONVERGE_FRAMES", "300"))
    talk = int(os.environ.get("TALK_FRAMES", "300"))
    near_gate = os.environ.get("NEAR_GATE", "1") == "1"
    onset_range = os.environ.get("NEAR_ONSET")
    least_talk = int(os.environ.get("MIN_TALK_FRAMES", "0"))
    env = await open_near(dut, ready=float(os.environ.get("SOUT_READY", "1.0")))
    rng = env.numpy_rng
    taps = env.num_taps

    # The measurement settles for one tail, so that no sample of the talk
    # remains in the history it is measured with
    settle = taps // 8 + SETTLE_FRAMES
    calls, measures = {}, {}
    await env.apb.write(rm.QUANTUM, call_span(msel=MSEL, qualify=QUALIFY))
    for channel in CHANNELS:
        path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
        onsets = None
        if onset_range:
            first, last = (int(value) for value in onset_range.split(","))
            onsets = (0, int(rng.integers(first, last + 1)))
        calls[channel] = signals.converge_then_talk(rng, path, converge, talk, near=True,
                                                    onsets=onsets)
        measures[channel] = measurement_call(rng, path, settle + MEASURE_FRAMES)
        await env.start_call(channel, FrameCall.of(calls[channel]), msel=MSEL,
                             qualify=QUALIFY, nlp=False,
                             detect=rm.ch_detect(12, 32, 24, near_gate=near_gate))

    # Frames with both talkers active
    talk_frames = {c: int(np.sum(calls[c].near_active[converge:converge + talk]
                                 & calls[c].far_active[converge:converge + talk]))
                   for c in CHANNELS}
    for channel in CHANNELS:
        assert talk_frames[channel] >= least_talk, \
            f"channel {channel}: {talk_frames[channel]} double-talk frames, " \
            f"at least {least_talk} needed"
    await env.wait_tick()

    # Foreground ERLE at the speech onset and after every transfer from then on
    memory = env.model.adapt.memory
    levels = {channel: [] for channel in CHANNELS}
    taken = {}
    valid_at_onset = {}

    def snapshot():
        for channel in CHANNELS:
            if len(env.decisions(channel)) < converge:
                continue
            valid_at_onset.setdefault(channel, memory.fg_valid[channel])
            coefficients = memory.foreground[channel, :taps]
            if channel not in taken or not np.array_equal(coefficients, taken[channel]):
                taken[channel] = coefficients.copy()
                signal = (measures[channel].receive_in, measures[channel].send_in)
                levels[channel].append(foreground_erle(coefficients, signal, settle))

    async def follow(index, tick):
        snapshot()

    await env.run_echo(converge + talk, check_every=16, between=follow)

    # The model has taken the last talk period at the final tick. The block
    # reports it by the end of BOUNDARY, so the checks wait for the IDLE
    # phase of this period.
    await env.quiet()
    snapshot()
    await env.check_near(CHANNELS)
    await env.check_adaptation()

    # Intervals, false transfers and path changes of the talk
    counts = []
    for channel in CHANNELS:
        count = TalkCount(calls[channel].near_active, 8 << MSEL, QUALIFY,
                          calls[channel].far_active)
        for frame, record in env.records(channel):
            if frame >= converge:
                count.interval_end(frame, record.transfer)
        counts.append(count)
    changes = {c: [f for f in env.path_changes(c) if f >= converge] for c in CHANNELS}

    # The frozen ERLE of the block against the highest of its foreground
    for channel in CHANNELS:
        assert valid_at_onset.get(channel), f"channel {channel}: no transfer before the talk"
    talk_erle = await env.frozen_erle({c: measures[c] for c in CHANNELS}, settle=settle,
                                      frames=MEASURE_FRAMES)
    for channel in CHANNELS:
        assert abs(levels[channel][-1] - talk_erle[channel]) < 0.05, \
            f"channel {channel}: frozen ERLE {talk_erle[channel]:.2f} dB against " \
            f"{levels[channel][-1]:.2f} dB of the last foreground"
    loss = {c: max(levels[c]) - talk_erle[c] for c in CHANNELS}
    false, intervals = total_false_rate(counts)
    false_frames = {c: count.false_transfers for c, count in zip(CHANNELS, counts)}
    dut._log.info(f"NEAR_GATE {int(near_gate)}: ERLE at the onset "
                  + " ".join(f"{levels[c][0]:.1f}" for c in CHANNELS) + ", highest "
                  + " ".join(f"{max(levels[c]):.1f}" for c in CHANNELS) + ", at the end "
                  + " ".join(f"{talk_erle[c]:.1f}" for c in CHANNELS)
                  + f"; double-talk frames {[talk_frames[c] for c in CHANNELS]}; "
                  f"{false} false transfers in {intervals} double-talk intervals, at frames "
                  f"{false_frames}; path changes in the talk {changes}")
    assert max(loss.values()) <= ERLE_LOSS_DB
    assert not any(changes.values()), "path change declared in double talk"
    assert false <= 0.001 * max(intervals, 1000)
    dut._log.info(env.summary())
