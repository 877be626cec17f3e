# =============================================================================
# tb_top_tone.py
# Tone disabler at the top level against the block model
# =============================================================================

import os

import cocotb
import numpy as np

import signals
from adapt_env import EchoCall, open_env, short_path
from signals.mix import frames_of, to_int16
from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.tone import STATE_TONE_DISABLED

FRAME_SAMPLES = 8
SAMPLE_RATE = 8000

# Short settings so that a detection fits a short run: ten blocks of tone
# and a reversal every 60 ms
MIN_TIME = 10
REVERSAL_MS = 60.0
RELEASE_FRAMES = 20
LEVEL = 90
PURITY = 128

# Cycles that the register checks of one period take, with margin
CHECK_CYCLES = 256

# A tone in band for LEVEL 10 but below the release level, so that a channel
# is released after the release time and disabled again at the next block end
WEAK_LEVEL = 10
WEAK_DBM0 = -47.0
CYCLE_MIN_TIME = 4


def ch_tone(reversal=True, min_time=MIN_TIME, level=LEVEL, purity=PURITY):
    return level | (purity << 8) | (int(reversal) << 16) | (min_time << 24)


def built(env):
    return bool(env.params["TONE_EN"])


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class SignalCall:
    """Fixed receive-in and send-in samples of one channel."""

    def __init__(self, receive_in, send_in):
        self.receive_in = frames_of(to_int16(receive_in))
        self.send_in = frames_of(to_int16(send_in))
        self.position = 0

    def next_frame(self):
        if self.position >= len(self.receive_in):
            raise AssertionError("stimulus ran out of frames")
        frame = self.position
        self.position += 1
        return self.receive_in[frame], self.send_in[frame]


def silence(frames):
    return np.zeros(frames * FRAME_SAMPLES)


def fast_answer_tone(frames, level_dbm0=-20.0, start=0, stop=None, frequency=2100.0):
    return signals.tone(frames * FRAME_SAMPLES, frequency, level_dbm0,
                        start * FRAME_SAMPLES, None if stop is None else stop * FRAME_SAMPLES,
                        reversal_ms=REVERSAL_MS)


def first_reversal_frame(start):
    return start + int(REVERSAL_MS)


# -----------------------------------------------------------------------------
# Environment additions
# -----------------------------------------------------------------------------
class ToneLog:
    """The tone-disabled state of every beat, in call order per channel."""

    def __init__(self, env):
        self.env = env
        self.frames = {}
        self.attach()

    def attach(self):
        unit = self.env.model.tone
        frame = unit.frame

        def logged(channel, x, z, config):
            outcome = frame(channel, x, z, config)
            self.frames.setdefault(channel, []).append(bool(outcome.disabled))
            return outcome
        unit.frame = logged

    def first(self, channel):
        states = self.frames.get(channel, [])
        return next((index for index, state in enumerate(states) if state), None)

    def last(self, channel):
        states = self.frames.get(channel, [])
        marked = [index for index, state in enumerate(states) if state]
        return marked[-1] if marked else None


async def tone_call(env, channel, call, tone=None, nlp=False, **fields):
    """Linear channel with the high-pass filter on, so that a bypassed frame
    differs from a cancelled one, and the NLP off unless asked for."""
    if tone is not None:
        await env.apb.write(rm.cfg_addr(channel, rm.CH_TONE), tone)
    await env.configure(channel, law=codec.LINEAR, hpf=True, nlp=nlp, **fields)
    env.echo.calls[channel] = call


async def read_tone_state(env, channels):
    for channel in channels:
        await env.apb.read(rm.stat_addr(channel, rm.ST_STATE))


async def wait_idle(env, tick):
    """Poll STATUS until the period reaches IDLE.

    The model applies a whole period at its tick, while PROCESS and BOUNDARY
    of a 2,048-cycle period with four busy slots run to about 2,000 cycles, so
    a check at a fixed point of the period can read a slot bit before BOUNDARY
    writes it. A period that leaves no room for the checks fails the test."""
    end = tick + env.model.period_cycles
    while await env.apb.read(rm.STATUS) & 3:
        if end - env.cycle < CHECK_CYCLES:
            raise AssertionError(f"period of tick {tick} still busy at cycle {env.cycle}")
    if end - env.cycle < CHECK_CYCLES:
        raise AssertionError(f"period of tick {tick} reached IDLE at cycle {env.cycle}, "
                             f"{end - env.cycle} cycles before the next tick")


async def open_tone_env(dut):
    env = await open_env(dut)
    env.tone_log = ToneLog(env)
    return env


async def run(env, periods, channels, check_every=4, then=None):
    async def between(index, tick):
        await wait_idle(env, tick)
        if index % check_every == check_every - 1:
            await env.check_registers()
        await read_tone_state(env, channels)
        if then is not None:
            await then(index, tick)
    await env.wait_tick()
    await env.run_echo(periods, check_every=0, between=between)
    await env.settle()
    await read_tone_state(env, channels)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_answer_tone(dut):
    """An answer tone on either stream disables its channel after the first
    reversal. Send-out is compared frame by frame with the model."""
    periods = int(os.environ.get("TONE_FRAMES", "120"))
    env = await open_tone_env(dut)
    start = 7
    tone = fast_answer_tone(periods + 8, -20.0, start=start)
    await tone_call(env, 1, SignalCall(tone, silence(periods + 8)), ch_tone())
    await tone_call(env, 2, SignalCall(silence(periods + 8), tone), ch_tone())
    await tone_call(env, 3, SignalCall(silence(periods + 8), silence(periods + 8)), ch_tone())
    await run(env, periods, (1, 2, 3))

    reversal = first_reversal_frame(start)
    for channel in (1, 2):
        first = env.tone_log.first(channel)
        if built(env):
            assert first is not None, f"channel {channel} never tone-disabled"
            assert 2 <= first - reversal <= 10, \
                f"channel {channel} disabled {first - reversal} frames after the reversal"
        else:
            assert first is None
    assert env.tone_log.first(3) is None
    dut._log.info(env.summary())


@cocotb.test()
async def test_tone_without_reversal(dut):
    """A steady tone disables only a channel whose REVERSAL bit is clear."""
    periods = int(os.environ.get("TONE_FRAMES", "120"))
    env = await open_tone_env(dut)
    start = 5
    tone = signals.tone((periods + 8) * FRAME_SAMPLES, 2100.0, -20.0, start * FRAME_SAMPLES)
    quiet = silence(periods + 8)
    await tone_call(env, 1, SignalCall(tone, quiet), ch_tone(reversal=True))
    await tone_call(env, 4, SignalCall(quiet, tone), ch_tone(reversal=False))
    await run(env, periods, (1, 4))

    assert env.tone_log.first(1) is None
    first = env.tone_log.first(4)
    if built(env):
        assert first is not None and 4 * MIN_TIME - 4 <= first - start <= 4 * MIN_TIME + 4
    else:
        assert first is None
    dut._log.info(env.summary())


@cocotb.test()
async def test_never_disabled(dut):
    """Off-frequency and weak tones, speech-like signals and band-limited
    noise never disable, even without the reversal rule."""
    periods = int(os.environ.get("TONE_FRAMES", "120"))
    env = await open_tone_env(dut)
    rng = env.numpy_rng
    length = (periods + 8) * FRAME_SAMPLES
    off = signals.tone(length, 2170.0, -10.0, reversal_ms=REVERSAL_MS)
    weak = signals.tone(length, 2100.0, -41.0, reversal_ms=REVERSAL_MS)
    speech, _ = signals.speech_like(rng, length, -15.0, pause=(0.0, 0.05))
    noise = signals.band_limited_noise(rng, length, -15.0)
    cases = {1: (off, off), 2: (weak, weak), 3: (speech, noise), 5: (noise, speech)}

    # Channel 5 is frozen so that it requests no slot. With four busy slots a
    # 2,048-cycle period reaches IDLE too late for the register checks.
    for channel, (x, z) in cases.items():
        await tone_call(env, channel, SignalCall(x, z), ch_tone(reversal=False),
                        inhibit=channel == 5)
    await run(env, periods, tuple(cases))

    for channel in cases:
        assert env.tone_log.first(channel) is None, f"channel {channel} was tone-disabled"
    dut._log.info(env.summary())


@cocotb.test()
async def test_release_after_silence(dut):
    """Both streams quiet for the release time end the disabled state."""
    periods = int(os.environ.get("TONE_FRAMES", "120"))
    env = await open_tone_env(dut)
    await env.apb.write(rm.TONE_RELEASE, 1800 | (RELEASE_FRAMES << 16))
    start, stop = 4, 75
    tone = fast_answer_tone(periods + 8, -20.0, start=start, stop=stop)
    await tone_call(env, 6, SignalCall(tone, 0.5 * tone), ch_tone())
    await run(env, periods, (6,))

    if built(env):
        first, last = env.tone_log.first(6), env.tone_log.last(6)
        assert first is not None and first < stop
        assert last + 1 == stop + RELEASE_FRAMES, f"released at frame {last + 1}"
    else:
        assert env.tone_log.first(6) is None
    dut._log.info(env.summary())


@cocotb.test()
async def test_second_frequency(dut):
    """A programmed 1,100 Hz tone disables and the 2,100 Hz tone no longer
    does."""
    periods = int(os.environ.get("TONE_FRAMES", "120"))
    env = await open_tone_env(dut)
    await env.apb.write(rm.TONE_FREQ, round(1100.0 * 8.192))
    length = (periods + 8) * FRAME_SAMPLES
    start = 12
    fax = signals.tone(length, 1100.0, -20.0, start * FRAME_SAMPLES)
    answer = fast_answer_tone(periods + 8, -20.0, start=start)
    quiet = silence(periods + 8)
    await tone_call(env, 2, SignalCall(fax, quiet), ch_tone(reversal=False))
    await tone_call(env, 3, SignalCall(answer, quiet), ch_tone(reversal=False))
    await run(env, periods, (2, 3))

    assert env.tone_log.first(3) is None
    if built(env):
        first = env.tone_log.first(2)
        assert first is not None and first - start <= 4 * MIN_TIME + 16
    else:
        assert env.tone_log.first(2) is None
    dut._log.info(env.summary())


@cocotb.test()
async def test_tone_while_holding_slot(dut):
    """A channel that holds a slot gives it up when the tone disables it, and
    requests again after the release."""
    periods = int(os.environ.get("TONE_FRAMES", "160"))
    env = await open_tone_env(dut)
    await env.apb.write(rm.TONE_RELEASE, 1800 | (RELEASE_FRAMES << 16))
    rng = env.numpy_rng
    channel = 1
    echo = EchoCall(rng, periods + 8, short_path(rng, env.num_taps))
    start, stop = 50, 100
    resume = stop + RELEASE_FRAMES + 10
    tone = fast_answer_tone(periods + 8, -10.0, start=start, stop=stop)
    receive_in = echo.receive_in.reshape(-1).astype(float)
    send_in = echo.send_in.reshape(-1).astype(float)
    receive_in[start * FRAME_SAMPLES:resume * FRAME_SAMPLES] = 0.0
    send_in[start * FRAME_SAMPLES:resume * FRAME_SAMPLES] = 0.0
    call = SignalCall(receive_in + tone, send_in + tone)

    # The tone lasts 50 ms and its first reversal would come at 60 ms, so the
    # channel is disabled on the tone alone.
    await tone_call(env, channel, call, ch_tone(reversal=False))
    holding = []

    async def note_slot(index, tick):
        holding.append(env.model.adapt.sched.entries[channel].hold)
    await run(env, periods, (channel,), then=note_slot)

    assert any(holding[:start]), "the channel never held a slot before the tone"
    if built(env):
        first, last = env.tone_log.first(channel), env.tone_log.last(channel)
        assert first is not None
        assert not any(holding[first + 2:last]), "slot kept while tone-disabled"
        assert any(holding[last + 2:]), "no slot after the release"
    dut._log.info(env.summary())


@cocotb.test()
async def test_new_call_and_reset(dut):
    """A new call in mid-tone releases the channel and restarts detection. A
    block reset in mid-tone starts from reset state."""
    periods = int(os.environ.get("TONE_FRAMES", "120"))
    env = await open_tone_env(dut)
    length = 3 * periods + 16
    tone = signals.tone(length * FRAME_SAMPLES, 2100.0, -20.0)
    quiet = silence(length)
    await tone_call(env, 2, SignalCall(tone, quiet), ch_tone(reversal=False))
    await tone_call(env, 5, SignalCall(quiet, tone), ch_tone(reversal=False))
    restart = periods // 2

    async def new_call(index, tick):
        if index == restart:
            await env.apb.write(rm.cfg_addr(2, rm.CH_CMD), rm.CMD_NEW_CALL)
    await run(env, periods, (2, 5), then=new_call)

    if built(env):
        states = env.tone_log.frames[2]
        first = env.tone_log.first(2)
        assert first is not None and first < restart
        back = [i for i in range(restart + 1, len(states)) if not states[i]]
        assert back, "new call did not release the channel"
        assert any(states[back[0]:]), "detection did not restart after the new call"
        assert env.model.tone_state[5] & STATE_TONE_DISABLED

    # Reset in mid-tone, then the same calls from their current position
    calls = dict(env.echo.calls)
    await env.reset()
    env.tone_log = ToneLog(env)
    await env.wait_tick()
    await env.until(env.monitor.ticks[-1] + 300)
    for channel, call in calls.items():
        await tone_call(env, channel, call, ch_tone(reversal=False))
    await run(env, periods // 2 + 20, (2, 5))
    if built(env):
        first = env.tone_log.first(5)
        assert first is not None and first >= 4 * MIN_TIME - 4
    dut._log.info(env.summary())


@cocotb.test()
async def test_many_disabled_in_one_pass(dut):
    """Every channel finds the same tone in one pass, so the state updates
    of four channels wait behind four others and their TONE events may come
    in that pass or the next."""
    periods = int(os.environ.get("TONE_FRAMES", "64"))
    check_every = int(os.environ.get("CHECK_EVERY", "1"))
    env = await open_tone_env(dut)
    await env.apb.write(rm.IRQ_ENABLE, 1 << rm.IRQ_TONE)
    start = 5
    tone = signals.tone((periods + 8) * FRAME_SAMPLES, 2100.0, -20.0, start * FRAME_SAMPLES)
    quiet = silence(periods + 8)
    channels = tuple(range(env.num_channels))

    # Two channels adapt and the others are frozen, to keep the period short
    # enough for the checks.
    for channel in channels:
        streams = (tone, quiet) if channel % 2 == 0 else (quiet, tone)
        await tone_call(env, channel, SignalCall(*streams), ch_tone(reversal=False),
                        inhibit=channel >= 2)
    await run(env, periods, channels, check_every=check_every)
    await env.check_registers()

    if built(env):
        firsts = {env.tone_log.first(channel) for channel in channels}
        assert len(firsts) == 1 and None not in firsts, f"first disabled frames {firsts}"
        assert env.model.open_offers["disable"] == env.num_channels - 4
        assert len(env.model.views) == 1, "open tone state offers never settled"
    dut._log.info(f"open tone state offers {env.model.open_offers}, "
                  f"{env.model.views[0].dropped} dropped; " + env.summary())


async def check_irq(env):
    await env.apb.read(rm.IRQ_STATUS)
    if bool(int(env.dut.irq.value)) != env.model.irq:
        raise AssertionError(f"cycle {env.cycle}: irq pin {int(env.dut.irq.value)}, "
                             f"expected {int(env.model.irq)}")


def disabled_runs(states):
    return sum(1 for index, state in enumerate(states)
               if state and (index == 0 or not states[index - 1]))


@cocotb.test()
async def test_disable_release_cycle(dut):
    """Every channel carries the same weak tone, so all are disabled at one
    block end and released RELEASE_TIME frames later, and the state offers
    of four channels wait behind four others in each of those passes. With
    a release time of three frames the release falls one frame before the
    next block end. Events are read from period DRAIN_FROM on, so that the
    FIFO can fill before."""
    periods = int(os.environ.get("TONE_FRAMES", "64"))
    release_time = int(os.environ.get("RELEASE_TIME", "3"))
    drain_from = int(os.environ.get("DRAIN_FROM", "0"))
    env = await open_tone_env(dut)
    await env.apb.write(rm.IRQ_ENABLE, (1 << rm.IRQ_TONE) | (1 << rm.IRQ_EVENT_OVERFLOW))
    await env.apb.write(rm.TONE_RELEASE, 1800 | (release_time << 16))
    length = periods + 8
    tone = signals.tone(length * FRAME_SAMPLES, 2100.0, WEAK_DBM0, 5 * FRAME_SAMPLES)
    channels = tuple(range(env.num_channels))
    for channel in channels:
        await tone_call(env, channel, SignalCall(tone, silence(length)),
                        ch_tone(reversal=False, min_time=CYCLE_MIN_TIME, level=WEAK_LEVEL),
                        inhibit=True)

    async def read_events(index, tick):
        if index >= drain_from:
            await env.check_registers()
        else:
            await check_irq(env)
            await env.apb.read(rm.EVENT_STATUS)
    await run(env, periods, channels, check_every=periods + 1, then=read_events)
    await env.check_registers()

    if built(env):
        runs = {channel: disabled_runs(env.tone_log.frames[channel]) for channel in channels}
        assert min(runs.values()) >= 4, f"disabled runs {runs}"
        assert env.model.open_offers["release"] >= 4
        if drain_from:
            assert env.model.open_offers["full"], "no open TONE event met a full FIFO"
        assert len(env.model.views) == 1, "open tone state offers never settled"
    dut._log.info(f"open tone state offers {env.model.open_offers}, "
                  f"{env.model.views[0].dropped} dropped; " + env.summary())
