# =============================================================================
# tb_nlp_noise.py
# Comfort noise against the send-in background noise
# =============================================================================

import os

import cocotb
import numpy as np

import signals
from adapt_env import short_path
from near_env import FrameCall, open_near
from signals.mix import to_int16

CHANNEL = 3
NOISE_DBFS = -60.0
LEVEL_TOLERANCE_DB = 2.0


def noisy_call(rng, taps, silent, talk):
    """Far-end silence over send-in background noise, then far-end noise
    through an echo path over the same background."""
    path = short_path(rng, taps)
    far = np.concatenate([np.zeros(silent * 8), signals.band_limited_noise(rng, talk * 8)])
    call = signals.path_change_call(far, [path], [])
    noise = signals.room_noise(rng, call.send_in.size, NOISE_DBFS)
    send_in = signals.frames_of(to_int16(call.send_in.reshape(-1) + noise))
    return FrameCall(call.receive_in, send_in), signals.frames_of(noise)


@cocotb.test()
async def test_comfort_noise_level(dut):
    silent = int(os.environ.get("SILENT_FRAMES", "150"))
    talk = int(os.environ.get("TALK_FRAMES", "250"))
    env = await open_near(dut, ready=float(os.environ.get("SOUT_READY", "1.0")))
    call, noise = noisy_call(env.numpy_rng, env.num_taps, silent, talk)
    await env.start_call(CHANNEL, call, msel=0)
    await env.wait_tick()

    suppressed = []

    async def watch(index, tick):
        suppressed.append(env.model.nlp.state[CHANNEL].suppress)
    await env.run_echo(silent + talk, check_every=10, between=watch)
    await env.settle()
    await env.check_near()

    # The last frame processed before each between() is the one planned
    # in the period before, so the flags lag the frames by one
    flags = np.array(suppressed[1:] + [env.model.nlp.state[CHANNEL].suppress])
    out = np.array(env.send_out[CHANNEL][-(silent + talk):])
    frames = out[silent:][flags[silent:]]
    cng = env.params["CNG_EN"] == 1
    dut._log.info(f"{len(frames)} of {talk} talk frames suppressed, "
                  f"ST_NOISE {env.model.noise_level[CHANNEL]}")
    assert len(frames) >= talk // 10, "too few suppressed frames"
    if not cng:
        assert not frames.any(), "suppressed frames carry samples without the generator"
        dut._log.info(env.summary())
        return
    reference = signals.power_dbfs(noise[:silent])
    gap = signals.power_dbfs(frames) - reference
    dut._log.info(f"comfort noise {signals.power_dbfs(frames):.2f} dBFS against send-in "
                  f"noise {reference:.2f} dBFS, {gap:+.2f} dB")
    assert abs(gap) <= LEVEL_TOLERANCE_DB
    dut._log.info(env.summary())
