# =============================================================================
# tb_quantum_rule.py
# Refused settings, their mend and transfers after it
# =============================================================================

import cocotb

from rule_env import CALL_CTRL, open_rule_env
from slecmodel import regmap as rm

ALL_CHANNELS = range(8)
SLOT_CHANNELS = range(4)

XFER_LONG = 0x005320E0       # MSEL 3, D 5, span 384
XFER_LONG_D3 = 0x003320E0    # MSEL 3, D 3, span 256
XFER_RESET_D4 = 0x004120E0   # MSEL 1, D 4, span 80
XFER_MSEL2 = 0x003220E0      # MSEL 2, D 3, span 128


async def enable(env, channels):
    """CH_CTRL of every call. Returns the channels the block refused."""
    refused = []
    for channel in channels:
        if await env.user_write(rm.cfg_addr(channel, rm.CH_CTRL), CALL_CTRL):
            refused.append(channel)
    return refused


async def probe(env, writes):
    """Writes at and beyond the rule once the calls are enabled. A write
    that the block takes and that changes the register is undone, so that
    the calls run with the settings the user chose."""
    for addr, data in writes:
        before = await env.apb.read(addr)
        if not await env.user_write(addr, data) and data != before:
            await env.user_write(addr, before)
        await env.apb.read(addr)


# -----------------------------------------------------------------------------
# Long intervals on a 256-frame quantum
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_long_interval(dut):
    env = await open_rule_env(dut)
    async with env.quiet_part():
        await env.user_write(rm.FRAME_CYCLES, 2048)
        await env.user_write(rm.QUANTUM, 256)
        for channel in ALL_CHANNELS:
            await env.user_write(rm.cfg_addr(channel, rm.CH_XFER), XFER_LONG)
        refused = await enable(env, ALL_CHANNELS)
        await env.read_settings(ALL_CHANNELS)

        # D 3 brings the span to 256 and keeps the 64-frame interval. A
        # QUANTUM of 384 would also do, but it lengthens every quantum and
        # the wait of an urgent call with it.
        for channel in refused:
            await env.user_write(rm.cfg_addr(channel, rm.CH_XFER), XFER_LONG_D3)
        await enable(env, refused)
        await probe(env, [(rm.QUANTUM, 255),
                          (rm.cfg_addr(0, rm.CH_XFER), XFER_LONG),
                          (rm.QUANTUM, 256)])
        await env.read_settings(ALL_CHANNELS)
    await env.run_calls(ALL_CHANNELS)


# -----------------------------------------------------------------------------
# Eight calls on four slots with a 16-frame quantum
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_short_quantum(dut):
    env = await open_rule_env(dut)
    async with env.quiet_part():
        await env.user_write(rm.QUANTUM, 16)
        refused = await enable(env, ALL_CHANNELS)
        await env.read_settings(ALL_CHANNELS)

        # Only MSEL 0 with D 1 fits a span of 16, the weakest qualification
        # the register allows, so QUANTUM goes up to the reset span of 64.
        if refused:
            await env.user_write(rm.QUANTUM, 64)
        await enable(env, refused)
        await probe(env, [(rm.QUANTUM, 16),
                          (rm.cfg_addr(7, rm.CH_XFER), XFER_MSEL2),
                          (rm.QUANTUM, 64)])
        await env.read_settings(ALL_CHANNELS)
    await env.run_calls(ALL_CHANNELS)


# -----------------------------------------------------------------------------
# A slot for each of four calls with an 8-frame quantum
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_quantum_below_interval(dut):
    env = await open_rule_env(dut)
    async with env.quiet_part():
        await env.user_write(rm.QUANTUM, 8)
        refused = await enable(env, SLOT_CHANNELS)
        await env.read_settings(SLOT_CHANNELS)

        # No CH_XFER has a span of 8 or less, so QUANTUM goes up to 64
        if refused:
            await env.user_write(rm.QUANTUM, 64)
        await enable(env, refused)
        await probe(env, [(rm.QUANTUM, 8),
                          (rm.cfg_addr(3, rm.CH_XFER), XFER_RESET_D4),
                          (rm.QUANTUM, 64)])
        await env.read_settings(SLOT_CHANNELS)
    await env.run_calls(SLOT_CHANNELS)
