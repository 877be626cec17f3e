# =============================================================================
# tb_reset_foreground.py
# One-cycle reset pulse after a foreground transfer
# =============================================================================

import math

import cocotb

from adapt_env import EchoCall, open_env, short_path
from slecmodel import regmap as rm

CHANNEL = 0
NOISE_RMS = 2500
FULL_SCALE = 32768
ERL_DB = 10.0
FRAME_CYCLES = 4096
QUANTUM = 64
PULSE_DELAY = 100
TRANSFER_LIMIT = 200
AFTER_PERIODS = 12


async def start(env, call):
    """Period length and quantum, then the call. The quantum must cover the
    transfer span of the channel before it is enabled."""
    await env.apb.write(rm.FRAME_CYCLES, FRAME_CYCLES)
    await env.apb.write(rm.QUANTUM, QUANTUM)
    await env.start_call(CHANNEL, call)
    await env.wait_tick()


async def until_transfer(env):
    """Echo periods until the model has made the first transfer, then one
    more, in whose BOUNDARY the block makes it. Returns at the tick after
    it with the number of periods run."""
    async def check(index, tick):
        await env.check_adaptation([CHANNEL])

    periods = 0
    while not env.model.adapt.memory.fg_valid[CHANNEL]:
        if periods == TRANSFER_LIMIT:
            raise AssertionError(f"no transfer in {TRANSFER_LIMIT} periods")
        periods += await env.run_echo(1, check_every=0)
    periods += await env.run_echo(1, between=check)
    return periods


def foreground_valid(env):
    return bool((int(env.dut.u_mem.fgv_bits.value) >> CHANNEL) & 1)


@cocotb.test()
async def test_pulse_clears_foreground(dut):
    """FG-valid set by a transfer, then rst_n low at exactly one edge 100
    cycles after a tick. The pulse resets the whole block, so FG-valid,
    the foreground and the statistics read as after reset, and the call
    started again adapts from the start."""
    env = await open_env(dut)
    rng = env.numpy_rng
    level = 20 * math.log10(NOISE_RMS / FULL_SCALE)
    path = short_path(rng, env.num_taps, erl_db=ERL_DB)
    call = EchoCall(rng, 2 * TRANSFER_LIMIT + AFTER_PERIODS + 16, path, level_dbfs=level)

    await start(env, call)
    first = await until_transfer(env)
    dut._log.info(f"first transfer after {first} periods")

    # The pulse needs FG-valid set in the block, or it tests nothing
    await env.until(env.monitor.ticks[-1] + PULSE_DELAY)
    if not foreground_valid(env):
        raise AssertionError("FG-valid not set in the block before the pulse")
    await env.reset(cycles=1)
    if env.monitor.reset_cycles != 1:
        raise AssertionError(f"rst_n sampled low at {env.monitor.reset_cycles} edges")
    await env.wait_tick()
    await env.until(env.monitor.ticks[-1] + 300)

    # Everything as after reset
    await env.check_registers()
    await env.check_adaptation()
    values = await env.read_region(rm.RB_FG, CHANNEL, env.num_taps)
    if any(values):
        raise AssertionError("foreground readable after the pulse")

    # The call again, compared frame by frame, up to its next transfer
    await start(env, call)
    second = await until_transfer(env)
    dut._log.info(f"transfer after the pulse in {second} periods")
    await env.run_echo(AFTER_PERIODS, check_every=4)
    await env.settle()
    await env.check_adaptation()
    dut._log.info(env.summary())
