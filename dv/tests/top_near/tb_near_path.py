# =============================================================================
# tb_near_path.py
# Echo path changes on a converged channel
# =============================================================================

import os

import cocotb
import numpy as np

import signals
from slecmodel import regmap as rm
from slecmodel.adapt import URGENT
from adapt_env import short_path
from near_env import FrameCall, measurement_call, open_near
from signals.measure import detection_time_ms

CHANNEL = 2
DETECT_MS = 100.0
ERLE_TARGET_DB = 30.0
BURST_FRAMES = 20
BURST_DBFS = -10.0


def frames_setting(name, default):
    return int(os.environ.get(name, str(default)))


def erl_setting():
    """ERL of the two paths in dB from ERL_DB ("18,8"), random when unset."""
    value = os.environ.get("ERL_DB")
    if not value:
        return (None, None)
    return tuple(float(v) for v in value.split(","))


def change_call(rng, taps, converge, after, near=None, erl_db=(None, None)):
    """Far-end noise through one path, then a second path from frame
    converge on. near is an optional (start frame, samples) of near-end
    signal added to send-in."""
    first, second = (short_path(rng, taps, erl_db=erl) for erl in erl_db)
    total = converge + after
    far = signals.band_limited_noise(rng, total * 8, -20.0)
    near_samples = active = None
    if near is not None:
        start, samples = near
        near_samples = np.zeros(total * 8)
        active = np.zeros(total * 8, dtype=bool)
        near_samples[start * 8:start * 8 + len(samples)] = samples
        active[start * 8:start * 8 + len(samples)] = samples != 0
    call = signals.path_change_call(far, [first, second], [converge], near_samples, active)
    return FrameCall(call.receive_in, call.send_in, call.near_active), second


async def report_state(env, channel):
    await env.check_near([channel])
    await env.drain_events()


# -----------------------------------------------------------------------------
# Path change with no near end
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_path_change(dut):
    converge = frames_setting("CONVERGE_FRAMES", 150)
    after = frames_setting("AFTER_FRAMES", 60)
    measure = os.environ.get("MEASURE_ERLE") == "1"
    env = await open_near(dut)
    rng = env.numpy_rng
    call, second = change_call(rng, env.num_taps, converge, after, erl_db=erl_setting())
    await env.start_call(CHANNEL, call, msel=0, nlp=False)
    await env.wait_tick()

    # Class read back in the quiet part of the period that declares
    classes = {}

    async def watch(index, tick):
        frames = env.decisions(CHANNEL)
        if frames and frames[-1][1]:
            classes[len(frames) - 1] = (await env.read_class(CHANNEL),
                                        env.model.adapt.sched.channel_class(CHANNEL))
    await env.run_echo(converge + after, check_every=8, between=watch)
    await report_state(env, CHANNEL)

    declared = env.path_changes(CHANNEL)
    detection = detection_time_ms(converge, declared)
    dut._log.info(f"path change at frame {converge}, declared at {declared}, "
                  f"detection {detection} ms, class (read, model) {classes}")
    assert all(frame >= converge for frame in declared), "path change before the change"
    assert len(declared) == 1, "more than one declaration for one change"
    assert detection is not None and detection <= DETECT_MS, "path change not detected"
    first = converge + int(detection)
    assert classes[first][1] == URGENT, "model: channel not urgent after the declaration"
    assert classes[first][0] == URGENT, f"ST_STATE class {classes[first][0]}, expected urgent"

    if measure:
        erle = await env.frozen_erle({CHANNEL: measurement_call(rng, second, 100)})
        dut._log.info(f"ERLE {erle[CHANNEL]:.1f} dB {after} frames after the change")
        assert erle[CHANNEL] >= ERLE_TARGET_DB
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Path change during the transfer hangover
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_path_change_in_hangover(dut):
    converge = frames_setting("CONVERGE_FRAMES", 150)
    after = frames_setting("AFTER_FRAMES", 60)
    measure = os.environ.get("MEASURE_ERLE") == "1"
    path_hang = os.environ.get("PATH_HANG", "1") == "1"
    env = await open_near(dut)
    rng = env.numpy_rng

    # A loud near-end burst fails condition (iii) and starts the hangover,
    # and the path changes once the near-end hold has run out
    burst_start = converge - 40 - BURST_FRAMES
    burst = signals.band_limited_noise(rng, BURST_FRAMES * 8, BURST_DBFS)
    call, second = change_call(rng, env.num_taps, converge, after, near=(burst_start, burst),
                               erl_db=(8.0, 18.0))
    detect = rm.ch_detect(12, 32, 24, near_gate=True, path_hang=path_hang)
    await env.start_call(CHANNEL, call, msel=0, nlp=False, detect=detect)
    await env.wait_tick()

    hangover = {}

    async def watch(index, tick):
        state = env.model.adapt.xfer.channels[CHANNEL]
        hangover[len(env.decisions(CHANNEL)) - 1] = state.hang
    await env.run_echo(converge + after, check_every=8, between=watch)
    await report_state(env, CHANNEL)

    declared = env.path_changes(CHANNEL)
    detection = detection_time_ms(converge, declared)
    running = hangover.get(converge + int(detection) - 1, 0) if detection is not None else 0
    transfers = env.transfers(CHANNEL)
    recovery = [frame - converge for frame in transfers if frame >= converge]
    dut._log.info(f"burst at {burst_start}, change at {converge}, declared at {declared}, "
                  f"hangover left at the declaration {running}, transfers {transfers}, "
                  f"first transfer {recovery[0] if recovery else None} frames after the change")
    assert len(declared) == 1, "more than one declaration for one change"
    assert detection is not None and detection <= DETECT_MS, "path change not detected"
    assert running > 0, "the change did not fall in a running hangover"
    if path_hang:
        ended = hangover.get(converge + int(detection), 0)
        assert ended == 0, "the declaration left the hangover running"

    # The background restarts from zero at the next apply, so the new path
    # converges within the measured half second
    if measure:
        assert recovery, "no transfer after the change"
        erle = await env.frozen_erle({CHANNEL: measurement_call(rng, second, 100)})
        dut._log.info(f"ERLE {erle[CHANNEL]:.1f} dB {after} frames after the change")
        assert erle[CHANNEL] >= ERLE_TARGET_DB
    dut._log.info(env.summary())


# -----------------------------------------------------------------------------
# Double talk and path changes
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_path_change_in_double_talk(dut):
    """Near-end speech at the receive-in level over the change; the change
    is declared, if at all, only after the near end stops."""
    converge = frames_setting("CONVERGE_FRAMES", 150)
    after = frames_setting("AFTER_FRAMES", 60)
    env = await open_near(dut)
    rng = env.numpy_rng
    talk_start = converge - 20
    talk_frames = after - 20
    speech, _ = signals.speech_like(rng, talk_frames * 8, -20.0, talk_spurt=(5.0, 5.0),
                                    pause=(0.0, 0.0))
    call, _ = change_call(rng, env.num_taps, converge, after, near=(talk_start, speech))
    await env.start_call(CHANNEL, call, msel=0, nlp=False)
    await env.wait_tick()
    await env.run_echo(converge + after, check_every=8)
    await report_state(env, CHANNEL)

    declared = env.path_changes(CHANNEL)
    frames = env.decisions(CHANNEL)
    near = [frame for frame, entry in enumerate(frames) if entry[0]]
    in_talk = [frame for frame in declared
               if frame < talk_start + talk_frames and call.near_active[frame]]
    dut._log.info(f"double talk from {talk_start} for {talk_frames} frames, change at "
                  f"{converge}, declared at {declared}, near end declared in "
                  f"{sum(1 for f in near if f >= talk_start)} frames from the talk start")
    assert not in_talk, f"path change declared in double talk at {in_talk}"
    dut._log.info(env.summary())


@cocotb.test()
async def test_talk_in_qualifying_interval(dut):
    """Near-end speech starts inside an interval that would complete D
    qualifying intervals; with NEAR_GATE that interval must not transfer."""
    frames = frames_setting("CONVERGE_FRAMES", 150) + frames_setting("AFTER_FRAMES", 60)
    env = await open_near(dut)
    rng = env.numpy_rng
    path = short_path(rng, env.num_taps)
    far = signals.band_limited_noise(rng, frames * 8, -20.0)
    mix = signals.double_talk(far, path)
    call = FrameCall(signals.frames_of(mix.receive_in), signals.frames_of(mix.send_in))
    await env.start_call(CHANNEL, call, msel=0, nlp=False)
    await env.wait_tick()

    # Once D - 1 intervals have qualified, speech is added to the frames not
    # yet played, starting two frames into the next interval
    speech, _ = signals.speech_like(rng, 24 * 8, -20.0, talk_spurt=(5.0, 5.0),
                                    pause=(0.0, 0.0))
    speech_frames = signals.frames_of(signals.to_int16(speech))
    injected = []

    async def inject(index, tick):
        state = env.model.adapt.xfer.channels[CHANNEL]
        if injected or state.count != state.config.qualify_count - 1:
            return
        start = call.position + 2
        stop = min(start + len(speech_frames), len(call.send_in))
        call.send_in[start:stop] = np.clip(call.send_in[start:stop]
                                           + speech_frames[:stop - start], -32768, 32767)
        call.near_active[start:stop] = True
        injected.append(start)
    await env.run_echo(frames, check_every=8, between=inject)
    await report_state(env, CHANNEL)

    assert injected, "no interval reached D - 1 qualifying intervals"
    start = injected[0]
    transfers = env.transfers(CHANNEL)
    during = [frame for frame in transfers if start <= frame < start + len(speech_frames)]
    declared = env.path_changes(CHANNEL)
    dut._log.info(f"speech added from frame {start}, transfers {transfers}, "
                  f"path changes {declared}")
    assert not during, f"transfer at {during} during near-end speech"
    assert not [f for f in declared if start <= f < start + len(speech_frames)], \
        "path change declared in double talk"
    dut._log.info(env.summary())
