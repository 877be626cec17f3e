# =============================================================================
# tb_gate.py
# Frames through the block netlist
# =============================================================================

import cocotb

from slecmodel import codec
from slectb import TopEnv

QUIET = 300


# Odd channels are bypassed, even channels cancel from their reset state.
@cocotb.test()
async def test_frames_through_netlist(dut):
    env = TopEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + QUIET)
    for channel in range(env.num_channels):
        await env.configure(channel, law=codec.LINEAR, bypass=bool(channel & 1))
    await env.wait_tick()
    await env.run_periods(2)
    await env.settle()
    await env.check_channels()
    dut._log.info(env.summary())
