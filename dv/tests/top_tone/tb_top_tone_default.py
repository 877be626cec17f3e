# =============================================================================
# tb_top_tone_default.py
# Answer tone at the reset settings of the tone disabler
# =============================================================================

import os

import cocotb

import signals
from tb_top_tone import SignalCall, built, open_tone_env, run, silence, tone_call

FRAME_SAMPLES = 8


@cocotb.test()
async def test_answer_tone_default(dut):
    """A 2,100 Hz answer tone with reversals every 450 ms at -31 dBm0 is
    disabled 2 to 10 ms after its first reversal with the reset settings."""
    periods = int(os.environ.get("TONE_FRAMES", "600"))
    env = await open_tone_env(dut)
    start = 9
    length = periods + 8
    tone = signals.answer_tone(length * FRAME_SAMPLES, -31.0, start=start * FRAME_SAMPLES)
    await tone_call(env, 3, SignalCall(tone, silence(length)))
    await tone_call(env, 4, SignalCall(silence(length), tone))
    await run(env, periods, (3, 4))

    reversal = signals.first_reversal(start * FRAME_SAMPLES) // FRAME_SAMPLES
    for channel in (3, 4):
        first = env.tone_log.first(channel)
        if built(env):
            assert first is not None and 2 <= first - reversal <= 10, \
                f"channel {channel}: first disabled frame {first}, reversal at {reversal}"
        else:
            assert first is None
    dut._log.info(env.summary())
