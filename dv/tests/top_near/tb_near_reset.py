# =============================================================================
# tb_near_reset.py
# Reset, new call and tail change while the detector has declared
# =============================================================================

import cocotb

import signals
from adapt_env import call_span, short_path
from near_env import FrameCall, open_near
from slecmodel import regmap as rm

PATH_CHANNEL = 2
TALK_CHANNEL = 5
CONVERGE_FRAMES = 120
LIMIT_FRAMES = 80
QUIET_POINT = 0.6
MSEL = 0


def talk_call(rng, taps, frames):
    """Far-end noise with near-end speech at the receive-in level throughout."""
    path = short_path(rng, taps)
    far = signals.band_limited_noise(rng, frames * 8, -20.0)
    near, active = signals.near_end_speech(rng, far, start=16 * 8, talk_spurt=(4.0, 4.0),
                                           pause=(0.0, 0.1))
    mix = signals.double_talk(far, path, near, active)
    return FrameCall(signals.frames_of(mix.receive_in), signals.frames_of(mix.send_in),
                     signals.frames_of(active).any(axis=1))


def change_call(rng, taps, frames, change):
    first, second = short_path(rng, taps, erl_db=8.0), short_path(rng, taps, erl_db=18.0)
    far = signals.band_limited_noise(rng, frames * 8, -20.0)
    call = signals.path_change_call(far, [first, second], [change])
    return FrameCall(call.receive_in, call.send_in)


async def declare_both(env):
    """Calls on two channels until near end is declared on one and a path
    change is held on the other. Returns whether both happened."""
    rng = env.numpy_rng
    frames = CONVERGE_FRAMES + LIMIT_FRAMES
    # The build resets QUANTUM below the transfer span of the calls, so it is
    # raised before every start, the one after a reset included
    await env.apb.write(rm.QUANTUM, call_span(msel=MSEL))
    # One tail block, so that the calls converge as fast as at 64 taps
    await env.start_call(PATH_CHANNEL, change_call(rng, 64, frames, CONVERGE_FRAMES),
                         msel=MSEL, tail=1)
    await env.start_call(TALK_CHANNEL, talk_call(rng, 64, frames), msel=MSEL, tail=1)
    await env.wait_tick()
    for _ in range(frames):
        await env.run_echo(1, check_every=0)
        near = env.decisions(TALK_CHANNEL)
        held = env.model.detector.state[PATH_CHANNEL].path_hold > 0
        if near and near[-1][0] and held:
            return True
    return False


async def check_all(env):
    await env.check_registers()
    await env.check_near()
    await env.check_adaptation()


async def run_checked(env, count, check_every=1):
    """Echo periods with the full check in the quiet part of the last one.
    The model takes a period at its tick, but the RTL reports it only by the
    end of BOUNDARY, so a check made at the tick reads stale values."""
    await env.run_echo(count - 1, check_every=check_every)

    # Early enough that the reads end before the next tick
    tick = env.monitor.ticks[-1]
    env.drive(tick, env.echo.plan(env.model.reception_tags(), env.model.period_cycles))
    await env.until(tick + int(QUIET_POINT * env.model.period_cycles))
    await check_all(env)
    await env.wait_tick()


@cocotb.test()
async def test_reset_while_declared(dut):
    env = await open_near(dut, ready=0.7)
    assert await declare_both(env), "near end and path change never declared together"
    await run_checked(env, 1)

    # Reset in the middle of the next period's reception
    tick = env.monitor.ticks[-1]
    env.drive(tick, env.echo.plan(env.model.reception_tags(), env.model.period_cycles))
    await env.until(tick + env.rng.randint(100, env.model.period_cycles // 3))
    dut._log.info(f"reset at cycle {env.cycle}")
    env.echo.calls.clear()
    await env.start()
    await env.until(env.monitor.ticks[-1] + 300)
    await check_all(env)

    # Both channels start again from reset state
    assert await declare_both(env), "detector did not declare again after reset"
    await run_checked(env, 1)
    await env.settle()
    dut._log.info(env.summary())


@cocotb.test()
async def test_new_call_while_declared(dut):
    env = await open_near(dut)
    assert await declare_both(env), "near end and path change never declared together"
    for channel in (PATH_CHANNEL, TALK_CHANNEL):
        await env.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)
    await run_checked(env, 3)
    for channel in (PATH_CHANNEL, TALK_CHANNEL):
        frames = env.decisions(channel)
        assert len(frames) <= 3 and not any(path for _, path, _ in frames), \
            f"channel {channel}: detector not reset by the new call"
    await run_checked(env, 20, check_every=5)
    await env.settle()
    dut._log.info(env.summary())


@cocotb.test()
async def test_tail_change_while_declared(dut):
    env = await open_near(dut)
    assert env.num_taps >= 128, "needs a build of two tail blocks or more"
    assert await declare_both(env), "near end and path change never declared together"
    for channel in (PATH_CHANNEL, TALK_CHANNEL):
        await env.set_ctrl(channel, tail=2)
    await run_checked(env, 3)
    held = env.model.detector.state[PATH_CHANNEL].path_hold
    assert held == 0, "path-change hold survived the tail change"
    await run_checked(env, 20, check_every=5)
    await env.settle()
    dut._log.info(env.summary())
