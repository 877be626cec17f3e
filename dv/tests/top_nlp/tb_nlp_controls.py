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
from slectb import item

CHANNELS = (0, 2, 5, 7)
NOISE_DBFS = -58.0
SUPPRESS_CALL_FRAMES = 200
SUPPRESS_LIMIT = 160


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


async def reach_suppression(env, limit):
    """Echo periods until a channel whose call has converged and moved on to
    far-end speech is suppressing in the model, then ST_STATE of that
    channel must show the valid foreground and the suppression once the
    block has processed the period. Returns those channels."""
    talk = SUPPRESS_CALL_FRAMES // 3
    memory = env.model.adapt.memory
    for _ in range(limit):
        await env.run_echo(1, check_every=0)
        channels = [c for c in CHANNELS if env.model.nlp.state[c].suppress
                    and memory.fg_valid[c] and env.echo.calls[c].position > talk]
        if channels:
            async with env.quiet_part():
                for channel in channels:
                    value = await env.apb.read(rm.stat_addr(channel, rm.ST_STATE))
                    expected = rm.STATE_SUPPRESS | rm.STATE_FG_VALID
                    assert value & expected == expected, \
                        f"channel {channel}: ST_STATE 0x{value:08x}, not suppressing"
            return channels
    return []


@cocotb.test()
async def test_reset_while_suppressing(dut):
    env = await open_near(dut)
    rng = env.rng
    await start_calls(env, SUPPRESS_CALL_FRAMES)
    suppressing = await reach_suppression(env, SUPPRESS_LIMIT)
    dut._log.info(f"suppressing before reset: {suppressing}")
    assert suppressing, f"no channel suppressing within {SUPPRESS_LIMIT} frames"

    # Reset while suppressed frames leave with backpressure and the next
    # frames arrive
    tick = await env.wait_tick()
    env.drive(tick, env.echo.plan(env.model.reception_tags(), env.model.period_cycles))
    env.monitor.ready_probability = 0.5
    await env.until(tick + rng.randint(100, 400))
    dut._log.info(f"reset at cycle {env.cycle}")
    env.monitor.ready_probability = 1.0
    env.echo.calls.clear()

    # A write and a frame offered in the first cycle after reset
    value = rm.ch_nlp(32, 1, 8)
    words = [rng.getrandbits(32) for _ in range(4)]

    def offer():
        env.apb.write_nowait(rm.cfg_addr(CHANNELS[0], rm.CH_NLP), value)
        env.drive(env.cycle, [[item(0, CHANNELS[0], words)], [item(0, CHANNELS[0], words)]])

    await env.reset(on_release=offer)
    await env.wait_tick()
    await env.apb.wait()
    env.model.write(rm.cfg_addr(CHANNELS[0], rm.CH_NLP), value)
    await env.apb.read(rm.cfg_addr(CHANNELS[0], rm.CH_NLP))
    await env.check_registers()
    await env.check_near()

    # The generator restarts from its seed in the new calls
    await start_calls(env, SUPPRESS_CALL_FRAMES)
    suppressing = await reach_suppression(env, SUPPRESS_LIMIT)
    assert suppressing, "no channel suppressing after the reset"
    await env.run_echo(20, check_every=8)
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
