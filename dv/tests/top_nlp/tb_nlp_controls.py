# =============================================================================
# tb_nlp_controls.py
# NLP and comfort noise switched in mid-traffic, bypass, mute and reset
# =============================================================================

import cocotb
import numpy as np

import signals
from adapt_env import short_path
from near_env import FrameCall, open_near
from signals.mix import to_int16
from slecmodel import regmap as rm

CHANNELS = (0, 2, 5, 7)
NOISE_DBFS = -58.0


def echo_call(rng, taps, frames, near=False):
    """Far-end speech with background noise on send-in, and near-end speech
    at the receive-in level when near is set."""
    path = short_path(rng, taps)
    scene = signals.converge_then_talk(rng, path, frames // 3, frames - frames // 3, near=near)
    noise = signals.room_noise(rng, scene.send_in.size, NOISE_DBFS)
    send_in = signals.frames_of(to_int16(scene.send_in.reshape(-1) + noise))
    return FrameCall(scene.receive_in, send_in, scene.near_active)


async def start_calls(env, frames, near=False):
    for channel in CHANNELS:
        call = echo_call(env.numpy_rng, env.num_taps, frames, near)
        await env.start_call(channel, call, msel=0,
                             suppress=rm.ch_nlp(64, env.rng.randint(0, 4),
                                                env.rng.choice((0, 8, 32))))
    await env.wait_tick()


@cocotb.test()
async def test_switching(dut):
    """NLP, CNG, bypass and mute change at random periods, each applied at
    the COMMIT that follows the write."""
    env = await open_near(dut, ready=0.8)
    rng = env.rng
    await start_calls(env, 180)
    await env.run_echo(60, check_every=0)

    async def switch(index, tick):
        for channel in rng.sample(CHANNELS, 2):
            roll = rng.random()
            await env.set_ctrl(channel, nlp=roll > 0.3, cng=rng.random() > 0.4,
                               bypass=0.85 < roll < 0.92, mute=roll >= 0.92)
        if index % 8 == 5:
            await env.check_near()
    await env.run_echo(100, check_every=4, between=switch)
    await env.settle()
    await env.check_near()
    dut._log.info(env.summary())


@cocotb.test()
async def test_reset_while_suppressing(dut):
    env = await open_near(dut)
    await start_calls(env, 200)
    await env.run_echo(100, check_every=8)
    for _ in range(60):
        suppressing = [c for c in CHANNELS if env.model.nlp.state[c].suppress]
        if suppressing:
            break
        await env.run_echo(1, check_every=0)
    dut._log.info(f"suppressing before reset: {suppressing}")
    assert suppressing, "no channel suppressing before the reset"

    # Reset during send-out with backpressure
    tick = env.monitor.ticks[-1]
    env.drive(tick, env.echo.plan(env.model.reception_tags(), env.model.period_cycles))
    env.monitor.ready_probability = 0.5
    await env.until(tick + env.rng.randint(150, 400))
    dut._log.info(f"reset at cycle {env.cycle}")
    env.monitor.ready_probability = 1.0
    env.echo.calls.clear()
    await env.start()
    await env.check_registers()
    await env.check_near()

    # The generator restarts from its seed in the new calls
    await start_calls(env, 200)
    await env.run_echo(120, check_every=8)
    await env.settle()
    await env.check_near()
    dut._log.info(env.summary())


@cocotb.test()
async def test_double_talk_clipping(dut):
    env = await open_near(dut)
    frames = 210
    await start_calls(env, frames, near=True)
    await env.run_echo(frames, check_every=10)
    await env.settle()
    await env.check_near()
    for channel in CHANNELS:
        call = env.echo.calls[channel]
        clipped = env.model.stats[channel].near_clipped
        declared = env.model.stats[channel].near_frames
        talk = int(np.sum(call.near_active))
        dut._log.info(f"channel {channel}: {talk} near-end frames, {declared} declared, "
                      f"{clipped} clipped (ST_NEAR_CLIPPED)")
    dut._log.info(env.summary())
