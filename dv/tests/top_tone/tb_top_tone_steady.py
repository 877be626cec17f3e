# =============================================================================
# tb_top_tone_steady.py
# Steady tones near TONE_FREQ with reversals required
# =============================================================================

import os

import cocotb

import signals
from tb_top_tone import (FRAME_SAMPLES, SignalCall, built, ch_tone, open_tone_env, run,
                         silence, tone_call)

# Offsets from TONE_FREQ in Hz, by channel. Odd channels carry the tone on
# receive-in, even ones on send-in.
OFFSETS = {1: -60.0, 2: -45.0, 3: -35.0, 4: 35.0, 5: 45.0, 6: 60.0}

# Each tone starts one block after the last, so that no more than one state
# update a pass reaches the queue of four that the model takes.
START = 2


@cocotb.test()
async def test_steady_tones_off_frequency(dut):
    """Steady tones 35 to 60 Hz off TONE_FREQ drift far enough between blocks
    to pass the reversal test alone. With REVERSAL set none may disable its
    channel. The channels are frozen, so that no slot is busy."""
    periods = int(os.environ.get("TONE_FRAMES", "80"))
    env = await open_tone_env(dut)
    length = (periods + 8) * FRAME_SAMPLES
    quiet = silence(periods + 8)
    for channel, offset in OFFSETS.items():
        start = (START + 4 * channel) * FRAME_SAMPLES
        tone = signals.tone(length, 2100.0 + offset, -20.0, start)
        x, z = (tone, quiet) if channel % 2 else (quiet, tone)
        await tone_call(env, channel, SignalCall(x, z), ch_tone(reversal=True), inhibit=True)
    await run(env, periods, tuple(OFFSETS))

    for channel, offset in OFFSETS.items():
        first = env.tone_log.first(channel)
        assert first is None, f"{offset:+.0f} Hz on channel {channel} disabled at frame {first}"
    if built(env):
        present = env.model.tone_state
        assert all(present[channel] for channel in OFFSETS), "a tone was never in band"
    dut._log.info(env.summary())
