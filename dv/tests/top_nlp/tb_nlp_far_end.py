# =============================================================================
# tb_nlp_far_end.py
# Comfort noise under line noise, suppression after the far end stops
# =============================================================================

import os

import cocotb
import numpy as np

import signals
from adapt_env import short_path
from near_env import FrameCall, open_near
from slecmodel import regmap as rm

LINE_CHANNEL = 2
BREAK_CHANNEL = 5
LEVEL_TOLERANCE_DB = 2.0
FAR_ACTIVE = 512
RELEASE_RESET = 32

# Cycles that the register checks of one period take, with margin
CHECK_CYCLES = 256


async def wait_idle(env, tick):
    """Poll STATUS until the period reaches IDLE. The model applies a whole
    period at its tick, so statistics are compared only once BOUNDARY has
    ended, and a period that leaves no room for the reads fails."""
    end = tick + env.model.period_cycles
    while await env.apb.read(rm.STATUS) & 3:
        if end - env.cycle < CHECK_CYCLES:
            raise AssertionError(f"period of tick {tick} still busy at cycle {env.cycle}")
    if end - env.cycle < CHECK_CYCLES:
        raise AssertionError(f"period of tick {tick} reached IDLE at cycle {env.cycle}, "
                             f"{end - env.cycle} cycles before the next tick")


@cocotb.test()
async def test_line_noise_and_break_in(dut):
    """Line noise at -48 dBm0 on receive-in keeps the far end active, and the
    comfort noise still follows the -60 dBm0 send-in noise. Far-end talk at
    -10 dBm0 that stops with near-end speech at -30 dBm0 at once is
    suppressed for at most one tail plus RELEASE frames after its last
    frame. Send-out and the NLP statistics are compared with the model."""
    periods = int(os.environ.get("NLP_FRAMES", "200"))
    measured = int(os.environ.get("MEASURED_FRAMES", "60"))
    far_frames = int(os.environ.get("FAR_FRAMES", "120"))
    env = await open_near(dut)
    rng = env.numpy_rng
    taps = env.num_taps

    # Line noise from the start, on a path whose echo stays below the noise
    line = signals.line_noise_call(rng, short_path(rng, taps, erl_db=20.0), 0, periods + 8)
    await env.start_call(LINE_CHANNEL, FrameCall(line.receive_in, line.send_in), msel=0)
    far_then_near = signals.far_then_near(rng, short_path(rng, taps, erl_db=15.0), far_frames,
                                          periods + 8 - far_frames)
    await env.start_call(BREAK_CHANNEL, FrameCall.of(far_then_near), msel=0)

    suppressed = {LINE_CHANNEL: [], BREAK_CHANNEL: []}
    channels = tuple(suppressed)

    async def checks(index, tick):
        for channel in channels:
            suppressed[channel].append(env.model.nlp.state[channel].suppress)
        await wait_idle(env, tick)
        if index % 10 == 9:
            await env.check_registers()
            await env.check_near(channels)
    await env.wait_tick()
    await env.run_echo(periods, check_every=0, between=checks)
    await env.settle()
    await env.check_near(channels)

    # The state read in a period belongs to the frame planned one period
    # before, so the flags lag the frames by one
    flags = {channel: np.array(values[1:] + [env.model.nlp.state[channel].suppress])
             for channel, values in suppressed.items()}

    # Comfort noise against the send-in noise
    out = np.array(env.send_out[LINE_CHANNEL][:periods])
    window = slice(periods - measured, periods)
    frames = out[window][flags[LINE_CHANNEL][window]]
    dut._log.info(f"line noise: {len(frames)} of {measured} frames suppressed, "
                  f"ST_NOISE {env.model.noise_level[LINE_CHANNEL]}")
    assert len(frames) >= measured // 2, "too few suppressed frames"
    if env.params["CNG_EN"]:
        reference = signals.power_dbfs(line.noise[:periods])
        gap = signals.power_dbfs(frames) - reference
        dut._log.info(f"comfort noise {signals.power_dbfs(frames):.2f} dBFS against send-in "
                      f"noise {reference:.2f} dBFS, {gap:+.2f} dB")
        assert abs(gap) <= LEVEL_TOLERANCE_DB
    else:
        assert not frames.any(), "suppressed frames carry samples without the generator"

    # Hold after the far end stops
    levels = np.abs(far_then_near.receive_in[:periods].astype(int)).sum(axis=1)
    last = int(np.flatnonzero(levels >= FAR_ACTIVE)[-1])
    bound = taps // 64 * 8 + RELEASE_RESET
    held = np.flatnonzero(flags[BREAK_CHANNEL][last + 1:])
    dut._log.info(f"break-in: {len(held)} frames suppressed after the last far-end frame "
                  f"{last}, bound {bound}")
    assert flags[BREAK_CHANNEL][:far_frames].any(), "the far-end talk was never suppressed"
    assert len(held) == 0 or held[-1] < bound
    dut._log.info(env.summary())
