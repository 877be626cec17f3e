# =============================================================================
# tb_adapt_converge.py
# Foreground ERLE on RTL with the foreground frozen
# =============================================================================

import os

import cocotb

from adapt_env import EchoCall, erle_db, open_env, short_path

CHANNEL = 2
SETTLE_FRAMES = 3


@cocotb.test()
async def test_frozen_erle(dut):
    adapt_frames = int(os.environ.get("ADAPT_FRAMES", "500"))
    measure_frames = int(os.environ.get("MEASURE_FRAMES", "100"))
    target = float(os.environ.get("ERLE_TARGET", "30.0"))
    env = await open_env(dut)

    # Adapt from the first frame of the call
    path = short_path(env.numpy_rng, env.num_taps)
    total = adapt_frames + SETTLE_FRAMES + measure_frames + 8
    call = EchoCall(env.numpy_rng, total, path)
    await env.start_call(CHANNEL, call, msel=0, nlp=False)
    await env.wait_tick()

    # Freeze the foreground in the quiet part of the last adaptation period
    async def freeze(index, tick):
        if index == adapt_frames - 1:
            await env.configure(CHANNEL, hpf=False, inhibit=True, nlp=False)
    await env.run_echo(adapt_frames, check_every=25, between=freeze)
    transfers = env.model.xfer_counts[CHANNEL]
    frozen = len(env.echo.sent[CHANNEL])
    await env.run_echo(SETTLE_FRAMES + measure_frames, check_every=25)
    await env.settle()
    await env.check_adaptation()

    start = frozen + SETTLE_FRAMES
    send_in = env.echo.sent[CHANNEL][start:start + measure_frames]
    send_out = env.send_out[CHANNEL][start:start + measure_frames]
    assert len(send_out) == measure_frames, "measurement frames missing from send-out"
    erle = erle_db(send_in, send_out)
    dut._log.info(f"path delay {path.delay}, ERL {path.erl_db:.1f} dB, transfers "
                  f"{transfers}, ERLE after {adapt_frames} frames {erle:.2f} dB")
    assert transfers > 0, "no transfer before the measurement"
    assert erle >= target, f"ERLE {erle:.2f} dB below {target} dB"
    dut._log.info(env.summary())
