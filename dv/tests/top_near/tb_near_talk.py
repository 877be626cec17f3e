# =============================================================================
# tb_near_talk.py
# Double talk at the receive-in level against the model without near end
# =============================================================================

import os

import cocotb
import numpy as np

import signals
from near_env import FrameCall, measurement_call, open_near
from near_model import ModelDriver
from signals.measure import TalkCount, total_false_rate
from slecmodel import regmap as rm

CHANNELS = (0, 1, 2, 3)
MSEL = 1
QUALIFY = 3
ERLE_LOSS_DB = 3.0
MEASURE_FRAMES = 60
SETTLE_FRAMES = 24


def quiet_erle(env, scenes, measures, near_gate):
    """Frozen ERLE of the same calls without near end, on the model alone."""
    driver = ModelDriver(num_channels=env.num_channels, num_taps=env.num_taps,
                         num_slots=env.params["NUM_SLOTS"],
                         quantum=env.params["QUANTUM_INIT"])
    for channel in CHANNELS:
        driver.start_call(channel, msel=MSEL, qualify=QUALIFY, nlp=False,
                          detect=rm.ch_detect(12, 32, 24, near_gate=near_gate))
    driver.idle()
    for frame in range(len(scenes[0].receive_in)):
        driver.period({c: (scenes[c].receive_in[frame], scenes[c].send_in[frame])
                       for c in CHANNELS})
    for channel in CHANNELS:
        driver.set_ctrl(channel, inhibit=True, nlp=False)
    power = {c: [0.0, 0.0] for c in CHANNELS}
    for frame in range(SETTLE_FRAMES + MEASURE_FRAMES):
        out = driver.period({c: (measures[c].receive_in[frame], measures[c].send_in[frame])
                             for c in CHANNELS})
        if frame >= SETTLE_FRAMES:
            for channel in CHANNELS:
                power[channel][0] += float(np.sum(measures[channel].send_in[frame]
                                                  .astype(float) ** 2))
                power[channel][1] += float(np.sum(np.asarray(out[channel], float) ** 2))
    return {c: 10.0 * np.log10(i / max(o, 1e-9)) for c, (i, o) in power.items()}


@cocotb.test()
async def test_double_talk(dut):
    converge = int(os.environ.get("CONVERGE_FRAMES", "300"))
    talk = int(os.environ.get("TALK_FRAMES", "300"))
    near_gate = os.environ.get("NEAR_GATE", "1") == "1"
    env = await open_near(dut, ready=float(os.environ.get("SOUT_READY", "1.0")))
    rng = env.numpy_rng
    taps = env.num_taps

    # Calls with near end on the RTL, the same calls without on the model
    talking, quiet, measures = {}, {}, {}
    for channel in CHANNELS:
        path = signals.sparse_echo_path(rng, max_delay=taps - 128, max_length=taps)
        state = rng.bit_generator.state
        talking[channel] = signals.converge_then_talk(rng, path, converge, talk, near=True)
        rng.bit_generator.state = state
        quiet[channel] = signals.converge_then_talk(rng, path, converge, talk, near=False)
        measures[channel] = measurement_call(rng, path, SETTLE_FRAMES + MEASURE_FRAMES)
        await env.start_call(channel, FrameCall.of(talking[channel]), msel=MSEL,
                             qualify=QUALIFY, nlp=False,
                             detect=rm.ch_detect(12, 32, 24, near_gate=near_gate))
    await env.wait_tick()
    await env.run_echo(converge + talk, check_every=16)
    await env.check_near(CHANNELS)
    await env.check_adaptation()

    # Intervals, false transfers and path changes of the talk
    counts = []
    for channel in CHANNELS:
        count = TalkCount(talking[channel].near_active, 8 << MSEL, QUALIFY,
                          talking[channel].far_active)
        for frame, record in env.records(channel):
            if frame >= converge:
                count.interval_end(frame, record.transfer)
        counts.append(count)
    changes = {c: [f for f in env.path_changes(c) if f >= converge] for c in CHANNELS}
    talk_erle = await env.frozen_erle({c: measures[c] for c in CHANNELS},
                                      settle=SETTLE_FRAMES, frames=MEASURE_FRAMES)
    reference = quiet_erle(env, quiet, measures, near_gate)
    loss = {c: reference[c] - talk_erle[c] for c in CHANNELS}
    false, intervals = total_false_rate(counts)
    dut._log.info(f"NEAR_GATE {int(near_gate)}: ERLE without near end "
                  + " ".join(f"{reference[c]:.1f}" for c in CHANNELS) + ", with near end "
                  + " ".join(f"{talk_erle[c]:.1f}" for c in CHANNELS)
                  + f"; {false} false transfers in {intervals} double-talk intervals; "
                  f"path changes in the talk {changes}")
    assert max(loss.values()) <= ERLE_LOSS_DB
    assert not any(changes.values()), "path change declared in double talk"
    assert false <= 0.001 * max(intervals, 1000)
    dut._log.info(env.summary())
