# =============================================================================
# tb_adapt_transfer.py
# Background convergence and transfer into the foreground
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, open_env, short_path
from slecmodel import regmap as rm

CHANNELS = (1, 6)
TAIL_FRAMES = 4


@cocotb.test()
async def test_transfer_end_to_end(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "72"))
    env = await open_env(dut)
    taps = env.num_taps
    for channel in CHANNELS:
        path = short_path(env.numpy_rng, taps)
        await env.start_call(channel, EchoCall(env.numpy_rng, frames + 8, path))
    await env.wait_tick()
    await env.run_echo(frames, check_every=4)
    await env.settle()

    transfers = [(number, channel) for number, output in enumerate(env.model.outputs)
                 for channel in output.transfers]
    dut._log.info(f"transfers (period, channel): {transfers}")
    for channel in CHANNELS:
        assert any(c == channel for _, c in transfers), \
            f"channel {channel} never transferred in {frames} periods"

        # Send-out after the transfer carries a replica
        sent = env.echo.sent[channel][-TAIL_FRAMES:]
        out = env.send_out[channel][-TAIL_FRAMES:]
        assert all(list(z) != list(e) for z, e in zip(sent, out)), \
            f"channel {channel}: send-out equals send-in at the end of the run"

    await env.check_adaptation()
    for channel in CHANNELS:
        taps_read = await env.read_region(rm.RB_FG, channel, taps)
        assert any(taps_read), f"channel {channel}: foreground reads back as zero"
    await env.read_region(rm.RB_FG, 0, 8)
    dut._log.info(env.summary())
