# =============================================================================
# tb_adapt_long_delay.py
# Full 128 ms tail with a 100 ms bulk delay
# =============================================================================

import os

import cocotb

import signals
from adapt_env import EchoCall, open_env
from slecmodel import codec
from slecmodel import regmap as rm

# -----------------------------------------------------------------------------
# Calls
# -----------------------------------------------------------------------------
BULK_DELAY = 800
DISPERSION = 96
ERL_DB = 20.0
MU = 255
FLOOR = 16
THETA = 224
GAMMA = 32
MSEL = 0
QUALIFY = 1

# Channel 2 runs the proportionate update so that its transfer comes within
# the first 300 periods. The NLMS channel needs nearly three times as long.
CHANNELS = ((2, True), (5, False))
TAIL_FRAMES = 4
READ_CHUNK = 64


async def read_span(env, kind, index, first, last):
    """Read elements first to last - 1 in the quiet part of one or more
    periods; every value is compared with the model by the register helper."""
    async with env.quiet_part():
        for start in range(first, last, READ_CHUNK):
            await env.apb.write(rm.RB_ADDR, rm.rb_addr(kind, index, start))
            for _ in range(min(READ_CHUNK, last - start)):
                await env.apb.read(rm.RB_DATA)


@cocotb.test()
async def test_long_delay(dut):
    frames = int(os.environ.get("ADAPT_FRAMES", "100"))
    expect_transfer = os.environ.get("EXPECT_TRANSFER", "0") == "1"
    env = await open_env(dut)
    taps = env.num_taps
    assert taps == 1024, f"build has {taps} taps, the run needs 1024"

    # Paths, step size and conditions
    rng = env.numpy_rng
    for channel, ipnlms in CHANNELS:
        path = signals.sparse_echo_path(rng, erl_db=ERL_DB, delay=BULK_DELAY,
                                        dispersion=DISPERSION, max_length=taps)
        assert path.delay == BULK_DELAY and path.length <= taps
        xfer = THETA | (GAMMA << 8) | (MSEL << 16) | (QUALIFY << 20)
        await env.apb.write(rm.cfg_addr(channel, rm.CH_ADAPT), MU | (FLOOR << 16))
        await env.apb.write(rm.cfg_addr(channel, rm.CH_XFER), xfer)
        await env.configure(channel, law=codec.LINEAR, hpf=False, ipnlms=ipnlms)
        env.echo.calls[channel] = EchoCall(rng, frames + 8, path)
    await env.wait_tick()

    # Every send-out frame is compared as it leaves
    await env.run_echo(frames, check_every=16)
    await env.settle()
    await env.check_adaptation()
    checked = env.monitor.frames_checked
    assert checked >= frames * len(CHANNELS), f"only {checked} send-out frames checked"

    transfers = [(number, channel) for number, output in enumerate(env.model.outputs)
                 for channel in output.transfers]
    dut._log.info(f"transfers (period, channel): {transfers}")

    # Background around the bulk delay, and the whole tail in the long run
    first = 0 if expect_transfer else BULK_DELAY - 32
    for channel, _ in CHANNELS:
        entry = env.model.adapt.sched.entries[channel]
        assert entry.hold, f"channel {channel} holds no slot"
        await read_span(env, rm.RB_BG, entry.slot, first, taps)

    if not expect_transfer:
        dut._log.info(env.summary())
        return

    # Replica at send-out and the foreground after the transfer
    for channel, _ in CHANNELS:
        assert any(c == channel for _, c in transfers), \
            f"channel {channel} never transferred in {frames} periods"
        sent = env.echo.sent[channel][-TAIL_FRAMES:]
        out = env.send_out[channel][frames - TAIL_FRAMES:frames]
        assert all(list(z) != list(e) for z, e in zip(sent, out)), \
            f"channel {channel}: send-out equals send-in at the end of the run"
        await read_span(env, rm.RB_FG, channel, 0, taps)
    dut._log.info(env.summary())
