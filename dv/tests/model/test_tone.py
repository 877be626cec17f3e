# =============================================================================
# test_tone.py
# Tone disabler model against the stated detection outcomes
# =============================================================================

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import signals  # noqa: E402
from signals.mix import frames_of, to_int16  # noqa: E402
from slecmodel import HELD, LOST, TAKEN, SlecModel  # noqa: E402
from slecmodel import codec  # noqa: E402
from slecmodel import regmap as rm  # noqa: E402
from slecmodel.tone import (CH_TONE_RESET, COSINE, STATE_TONE_DISABLED,  # noqa: E402
                            STATE_TONE_PRESENT, TONE_FREQ_RESET, TONE_RELEASE_RESET,
                            ToneConfig, ToneDisabler)

SAMPLE_RATE = 8000
FRAMES_PER_MS = 1
START = 803
LENGTH = 2 * SAMPLE_RATE


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def run_channel(x, z=None, config=None, frequency=TONE_FREQ_RESET,
                release=TONE_RELEASE_RESET, unit=None):
    """Frames of one channel through the model; returns the outcomes."""
    unit = unit or ToneDisabler(1)
    config = config or ToneConfig()
    z = np.zeros(len(x)) if z is None else z
    outcomes = []
    for x_frame, z_frame in zip(frames_of(to_int16(x)), frames_of(to_int16(z))):
        unit.apply_pass(frequency, release)
        outcomes.append(unit.frame(0, x_frame, z_frame, config))
        unit.class_fifo.drain()
        unit.state_fifo.drain()
    return outcomes


def disabled_frames(outcomes):
    return np.flatnonzero([o.disabled for o in outcomes])


def first_disabled(outcomes):
    frames = disabled_frames(outcomes)
    return int(frames[0]) if len(frames) else None


def frame_of(sample):
    return sample // 8


# -----------------------------------------------------------------------------
# Reference table
# -----------------------------------------------------------------------------
def test_reference_table():
    rows = {
        0: (127, 127, 127, 127, 126, 126, 126, 125, 125, 124, 123, 122, 122),
        13: (121, 120, 118, 117, 116, 115, 113, 112, 111, 109, 107, 106, 104),
        26: (102, 100, 98, 96, 94, 92, 90, 88, 85, 83, 81, 78, 76),
        39: (73, 71, 68, 65, 63, 60, 57, 54, 51, 49, 46, 43, 40),
        52: (37, 34, 31, 28, 25, 22, 19, 16, 12, 9, 6, 3, 0),
    }
    for first, values in rows.items():
        assert COSINE[first:first + 13] == values
    for i in range(1, 128):
        assert COSINE[128 - i] == -COSINE[i]
        assert COSINE[256 - i] == COSINE[i]
    for i in range(256):
        exact = 127 * math.cos(2 * math.pi * i / 256)
        assert abs(abs(exact - math.floor(exact)) - 0.5) > 0.001


# -----------------------------------------------------------------------------
# Answer tone
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("level", [-31.0, -20.0, -10.0, -3.0])
@pytest.mark.parametrize("stream", ["x", "z"])
@pytest.mark.parametrize("start", [START, START + 13, START + 27])
def test_answer_tone(level, stream, start):
    tone = signals.answer_tone(LENGTH, level, start=start)
    outcomes = run_channel(tone) if stream == "x" else run_channel(np.zeros(LENGTH), tone)
    reversal = frame_of(signals.first_reversal(start))
    first = first_disabled(outcomes)
    assert first is not None, "answer tone never disabled the channel"
    print(f"\n{level:+.0f} dBm0 on {stream}: disabled {first - reversal} ms after the reversal")
    assert 2 <= first - reversal <= 10, f"disabled {first - reversal} ms after the reversal"
    assert all(o.disabled for o in outcomes[first:])


@pytest.mark.parametrize("offset", [-15.0, 15.0])
@pytest.mark.parametrize("degrees", [155.0, 205.0])
def test_answer_tone_tolerance(offset, degrees):
    tone = signals.answer_tone(LENGTH, -31.0, start=START, frequency=2100.0 + offset,
                               reversal_degrees=degrees)
    reversal = frame_of(signals.first_reversal(START))
    first = first_disabled(run_channel(tone))
    assert first is not None
    print(f"\n{offset:+.0f} Hz, {degrees:.0f} degrees: disabled {first - reversal} ms after "
          "the reversal")
    assert 2 <= first - reversal <= 10


# -----------------------------------------------------------------------------
# Tone without reversals
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("offset", [-21.0, 0.0, 21.0])
def test_tone_without_reversals(offset):
    tone = signals.tone(LENGTH, 2100.0 + offset, -20.0, start=START)
    assert first_disabled(run_channel(tone)) is None
    first = first_disabled(run_channel(tone, config=ToneConfig(reversal=False)))
    assert first is not None
    assert 296 <= first - frame_of(START) <= 304


# -----------------------------------------------------------------------------
# Steady tones near TONE_FREQ
# -----------------------------------------------------------------------------
# From about 32 Hz off, a tone drifts by more than 90 degrees between blocks
# two apart, which the reversal test alone would take for a reversal.
DRIFT_OFFSETS = [25.0, 30.0, 32.0, 35.0, 40.0, 45.0, 50.0, 55.0, 60.0, 65.0, 70.0]


@pytest.mark.parametrize("offset", [sign * hz for hz in DRIFT_OFFSETS for sign in (-1, 1)])
def test_steady_tone_off_frequency(offset):
    tone = signals.tone(LENGTH, 2100.0 + offset, -20.0, start=START)
    unit = ToneDisabler(2)
    config = ToneConfig()
    silence = [0] * 8
    disabled = [[], []]
    for frame in frames_of(to_int16(tone)):
        unit.apply_pass(TONE_FREQ_RESET, TONE_RELEASE_RESET)
        disabled[0].append(unit.frame(0, frame, silence, config).disabled)
        disabled[1].append(unit.frame(1, silence, frame, config).disabled)
        unit.class_fifo.drain()
        unit.state_fifo.drain()
    for stream in range(2):
        assert not any(disabled[stream]), \
            f"{offset:+.0f} Hz on stream {stream} disabled at frame {disabled[stream].index(True)}"


@pytest.mark.parametrize("offset", [-15.0, 0.0, 15.0])
@pytest.mark.parametrize("level", [-31.0, -10.0])
def test_reversal_after_steady_tone(offset, level):
    """Answer tones within 15 Hz still disable within 2 to 10 ms of the first
    reversal on either stream."""
    tone = signals.answer_tone(LENGTH, level, start=START, frequency=2100.0 + offset)
    reversal = frame_of(signals.first_reversal(START))
    for outcomes in (run_channel(tone), run_channel(np.zeros(LENGTH), tone)):
        first = first_disabled(outcomes)
        assert first is not None and 2 <= first - reversal <= 10


# -----------------------------------------------------------------------------
# Signals that never disable
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("frequency", [2030.0, 2170.0, 1000.0, 3000.0])
def test_off_frequency(frequency):
    tone = signals.tone(LENGTH, frequency, -10.0, start=START, reversal_ms=450.0)
    assert first_disabled(run_channel(tone, tone, ToneConfig(reversal=False))) is None


def test_below_level():
    tone = signals.answer_tone(LENGTH, -40.5, start=START)
    assert first_disabled(run_channel(tone, tone, ToneConfig(reversal=False))) is None


@pytest.mark.parametrize("seed", range(4))
def test_speech_and_noise(seed):
    rng = np.random.default_rng(900 + seed)
    length = 4 * SAMPLE_RATE
    speech, _ = signals.speech_like(rng, length, -15.0)
    noise = signals.band_limited_noise(rng, length, -15.0)
    assert first_disabled(run_channel(speech, noise, ToneConfig(reversal=False))) is None
    assert first_disabled(run_channel(noise, speech, ToneConfig(reversal=False))) is None


# -----------------------------------------------------------------------------
# Release
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("release_time", [250, 40, 13])
def test_release_after_silence(release_time):
    stop = 8 * 1000
    tone = signals.answer_tone(LENGTH, -20.0, start=START, stop=stop)
    release = 1800 | (release_time << 16)
    outcomes = run_channel(tone, release=release)
    frames = disabled_frames(outcomes)
    assert len(frames) and frames[-1] + 1 < len(outcomes)
    assert frames[-1] - frames[0] + 1 == len(frames), "disabled state was not continuous"
    assert frames[-1] + 1 == frame_of(stop) + release_time


# The in-band test spans two blocks and PRESENT survives two failing blocks,
# so a release time this short is followed by short detections until the tone
# has been gone for three blocks.
@pytest.mark.parametrize("release_time", [0, 1])
def test_short_release_time(release_time):
    stop = 8 * 1000
    tone = signals.answer_tone(LENGTH, -20.0, start=START, stop=stop)
    outcomes = run_channel(tone, release=1800 | (release_time << 16))
    frames = disabled_frames(outcomes)
    assert not outcomes[frame_of(stop) + 1].disabled
    assert frames[-1] < frame_of(stop) + 16


def test_no_release_while_noisy():
    rng = np.random.default_rng(77)
    tone = signals.answer_tone(LENGTH, -20.0, start=START, stop=8 * 1000)
    noise = signals.band_limited_noise(rng, LENGTH, -30.0)
    outcomes = run_channel(tone, noise)
    assert first_disabled(outcomes) is not None
    assert outcomes[-1].disabled


# -----------------------------------------------------------------------------
# Second programmed frequency
# -----------------------------------------------------------------------------
def test_second_frequency():
    frequency = round(1100.0 * 8.192)
    config = ToneConfig(reversal=False)
    fax = signals.tone(LENGTH, 1100.0, -20.0, start=START)
    first = first_disabled(run_channel(fax, config=config, frequency=frequency))
    assert first is not None and 296 <= first - frame_of(START) <= 304
    answer = signals.answer_tone(LENGTH, -20.0, start=START)
    assert first_disabled(run_channel(answer, config=config, frequency=frequency)) is None


# -----------------------------------------------------------------------------
# Channel controls
# -----------------------------------------------------------------------------
def test_tone_bit_clear():
    tone = signals.answer_tone(LENGTH, -20.0, start=START)
    outcomes = run_channel(tone, config=ToneConfig(enable=False))
    assert first_disabled(outcomes) is None
    assert not any(o.present or o.class_offer or o.state_offer for o in outcomes)


def test_new_call_restarts_detection():
    tone = signals.tone(LENGTH, 2100.0, -20.0, start=START)
    config = ToneConfig(reversal=False)
    unit = ToneDisabler(1)
    outcomes = []
    restart = 600
    for index, frame in enumerate(frames_of(to_int16(tone))):
        unit.apply_pass(TONE_FREQ_RESET, TONE_RELEASE_RESET)
        if index == restart:
            unit.restart(0)
        outcomes.append(unit.frame(0, frame, [0] * 8, config))
    frames = disabled_frames(outcomes)
    assert frames[0] - frame_of(START) in range(296, 305)
    assert not outcomes[restart].disabled
    again = [f for f in frames if f > restart]
    assert again and 296 <= again[0] - restart <= 308


def test_tone_en_zero():
    tone = signals.answer_tone(LENGTH, -10.0, start=START)
    outcomes = run_channel(tone, tone, unit=ToneDisabler(1, built=False))
    assert not any(o.disabled or o.class_offer or o.state_offer for o in outcomes)


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def test_reports_follow_state():
    tone = signals.answer_tone(LENGTH, -20.0, start=START, stop=8 * 1000)
    outcomes = run_channel(tone)
    classes = [(i, o.class_offer) for i, o in enumerate(outcomes) if o.class_offer]
    states = [(i, o.state_offer[2]) for i, o in enumerate(outcomes) if o.state_offer]
    first = first_disabled(outcomes)
    last = int(disabled_frames(outcomes)[-1])
    assert classes == [(first - 1, (0, 0, 0)), (last, (0, 0, 1))]
    values = [value for _, value in states]
    assert values[0] == STATE_TONE_PRESENT
    assert STATE_TONE_PRESENT | STATE_TONE_DISABLED in values
    assert values[-1] == 0


def test_full_queue_retries():
    tone = signals.tone(LENGTH, 2100.0, -20.0, start=START)
    config = ToneConfig(reversal=False)
    channels = 6
    unit = ToneDisabler(channels)
    accepted = {}
    for index, frame in enumerate(frames_of(to_int16(tone))):
        unit.apply_pass(TONE_FREQ_RESET, TONE_RELEASE_RESET)
        for channel in range(channels):
            outcome = unit.frame(channel, frame, [0] * 8, config)
            if outcome.class_accepted:
                accepted.setdefault(channel, index)
        unit.class_fifo.drain()
        unit.state_fifo.drain()
    detection = min(accepted.values())
    assert [accepted[c] for c in range(4)] == [detection] * 4
    assert [accepted[c] for c in range(4, channels)] == [detection + 1] * 2


# -----------------------------------------------------------------------------
# Block model hook
# -----------------------------------------------------------------------------
def test_state_offers_past_four_are_open():
    """Six channels find the tone in one pass. The first four state updates
    are taken, the last two may be taken or dropped, and the next pass
    settles them."""
    tone = signals.tone(LENGTH, 2100.0, -20.0, start=START)
    channels = 6
    unit = ToneDisabler(channels)
    config = ToneConfig(reversal=False)
    for frame in frames_of(to_int16(tone)):
        unit.apply_pass(TONE_FREQ_RESET, TONE_RELEASE_RESET)
        outcomes = [unit.frame(channel, frame, [0] * 8, config) for channel in range(channels)]
        offers = [o for o in outcomes if o.state_offer]
        taken = unit.state_fifo.drain()
        unit.class_fifo.drain()
        if len(offers) == channels:
            break
    else:
        raise AssertionError("the tone was never reported")
    assert [entry[0] for entry in taken] == [0, 1, 2, 3]
    assert [o.state_open for o in outcomes] == [False] * 4 + [True] * 2
    assert [unit.open_bits(c) for c in range(channels)] == [0] * 4 + [STATE_TONE_PRESENT
                                                                      | STATE_TONE_DISABLED] * 2

    # The two open channels offer again, ahead of the four settled ones
    unit.apply_pass(TONE_FREQ_RESET, TONE_RELEASE_RESET)
    for channel in range(channels):
        unit.frame(channel, frame, [0] * 8, config)
    assert [entry[0] for entry in unit.state_fifo.drain()] == [4, 5]
    assert not any(unit.open_bits(c) for c in range(channels))


def test_block_bypass_and_event():
    model = SlecModel(num_channels=8, num_taps=64, frame_init=4096, quantum_init=64)
    model.tick()
    ctrl = rm.ch_ctrl(enable=True, law=codec.LINEAR, hpf=True, tail=1)
    assert model.write(rm.cfg_addr(2, rm.CH_CTRL), ctrl) is False
    model.write(rm.IRQ_ENABLE, 1 << rm.IRQ_TONE)
    tone = to_int16(signals.answer_tone(LENGTH // 2, -20.0, start=START))
    sent = []
    for frame in frames_of(tone):
        words = codec.pack_words(codec.LINEAR, [int(v) for v in frame])
        silence = codec.pack_words(codec.LINEAR, [0] * 8)
        for index, (word, quiet) in enumerate(zip(words, silence)):
            last = index == len(words) - 1
            model.beat(rm.STREAM_SIN, word, 2, last)
            model.beat(rm.STREAM_RIN, quiet, 2, last)
        sent.append(words)
        model.tick()
        model.boundary_done()
    # The enable takes effect at the first tick of the loop, so the first frame
    # sent is dropped.
    outputs = [entry.words for entry in model.expected]
    assert len(outputs) == len(sent) - 1
    tone_frames = range(frame_of(START) + 1, len(sent))
    bypassed = [frame for frame in tone_frames if outputs[frame - 1] == sent[frame]]
    first = frame_of(signals.first_reversal(START))
    assert bypassed and 2 <= bypassed[0] - first <= 10
    assert bypassed == list(range(bypassed[0], len(sent)))
    assert model.irq
    tone_events = [event for event in model.events if event.code == rm.EV_TONE]
    assert tone_events == [(rm.STREAM_RIN, rm.EV_TONE, 2)]
    value, mask, _ = model.read(rm.stat_addr(2, rm.ST_STATE))
    assert value & mask & (STATE_TONE_PRESENT | STATE_TONE_DISABLED) \
        == STATE_TONE_PRESENT | STATE_TONE_DISABLED


# -----------------------------------------------------------------------------
# Open tone state offers
# -----------------------------------------------------------------------------
# Eight channels find a steady tone in one pass. The state offers of channels
# 4 to 7 have four others ahead of them, so each may be taken in that pass or
# dropped and made again at the next beat.
OPEN_CHANNELS = 8
OPEN_MIN_TIME = 4
TONE_BITS = STATE_TONE_PRESENT | STATE_TONE_DISABLED

# A tone that is in band for LEVEL 10 but lies below the release level, so
# that a channel is released after the release time and disabled again at
# the next block end
WEAK_LEVEL = 10
WEAK_DBM0 = -47.0


def tone_event(channel):
    return (1 << 31) | (rm.STREAM_RIN << 28) | (rm.EV_TONE << 24) | channel


def open_tone_model(level_dbm0=-20.0, level=90, release_time=250, send_in=lambda index: True):
    """Block model with the same tone on receive-in of every channel.
    send_in(index) says whether period index carries send-in frames."""
    model = SlecModel(num_channels=OPEN_CHANNELS, num_taps=64, frame_init=4096,
                      quantum_init=64)
    model.tick()
    tone = ToneConfig(level=level, reversal=False, min_time=OPEN_MIN_TIME)
    ch_tone = tone.level | (tone.purity << 8) | (tone.min_time << 24)
    ctrl = rm.ch_ctrl(enable=True, law=codec.LINEAR, hpf=False, tail=1)
    model.write(rm.TONE_RELEASE, 1800 | (release_time << 16))
    for channel in range(OPEN_CHANNELS):
        assert model.write(rm.cfg_addr(channel, rm.CH_TONE), ch_tone) is False
        assert model.write(rm.cfg_addr(channel, rm.CH_CTRL), ctrl) is False
    samples = to_int16(signals.tone(LENGTH // 4, 2100.0, level_dbm0, start=START))
    silence = codec.pack_words(codec.LINEAR, [0] * 8)
    frames = iter(frames_of(samples))

    def period():
        words = codec.pack_words(codec.LINEAR, [int(v) for v in next(frames)])
        with_send_in = send_in(model.ticks)
        for channel in range(OPEN_CHANNELS):
            for index, (word, quiet) in enumerate(zip(words, silence)):
                last = index == len(words) - 1
                model.beat(rm.STREAM_RIN, word, channel, last)
                if with_send_in:
                    model.beat(rm.STREAM_SIN, quiet, channel, last)
        model.tick()
        model.boundary_done()
        model.expected.clear()
    return model, period


def until_open(model, period):
    while not model.open_offers["disable"]:
        period()
        assert model.ticks < LENGTH // 32, "no open tone state offer"


def pop_all(model, order):
    for channel in order:
        value, mask, _ = model.read(rm.EVENT, tone_event(channel))
        assert value == tone_event(channel), f"channel {channel}"
    assert model.read(rm.EVENT, 0)[0] == 0
    assert len(model.views) == 1


def observe(model, pick):
    """Registers read as the block would show them in the view pick, which
    stands for one draining rate of csr. Returns the events popped."""
    view = model.views[pick]
    irq = view.irq_status
    assert model.read(rm.IRQ_STATUS, irq)[0] == irq
    count = len(view.events) | (int(view.event_overflow) << 16)
    assert model.read(rm.EVENT_STATUS, count)[0] == count
    popped = []
    while view.events:
        event = view.events[0]
        word = (1 << 31) | (event.stream << 28) | (event.code << 24) | event.channel
        assert model.read(rm.EVENT, word)[0] == word
        popped.append(event)
    for channel in range(OPEN_CHANNELS):
        addr = rm.stat_addr(channel, rm.ST_STATE)
        value, mask, _ = model.read(addr)
        state = view.unit_state[channel] & TONE_BITS
        assert model.read(addr, (value & ~TONE_BITS) | state)[0] & TONE_BITS == state
    assert model.views == [view]
    return popped


def test_open_tone_events_in_either_pass():
    model, period = open_tone_model()
    until_open(model, period)
    assert model.open_offers["disable"] == 4
    assert len(model.views) == 16
    assert all(view.events[:4] == [(rm.STREAM_RIN, rm.EV_TONE, c) for c in range(4)]
               for view in model.views)
    count, mask, _ = model.read(rm.EVENT_STATUS)
    assert count & 0x3F in range(4, 9) and mask & 0x3F != 0x3F

    # The next pass offers the dropped updates again, now without four ahead
    period()
    assert {len(view.events) for view in model.views} == {8}
    assert model.read(rm.EVENT_STATUS, 8)[0] == 8

    # Channel 6 was taken in its pass and 4, 5 and 7 in the next, each pass
    # in channel order
    assert model.read(rm.EVENT, tone_event(0))[0] == tone_event(0)
    pop_all(model, [1, 2, 3, 6, 4, 5, 7])


def test_open_tone_events_taken_in_their_pass():
    model, period = open_tone_model()
    until_open(model, period)
    assert model.read(rm.EVENT_STATUS, 8)[0] == 8
    assert len(model.views) == 1
    value, mask, _ = model.read(rm.stat_addr(6, rm.ST_STATE))
    assert mask & STATE_TONE_DISABLED and value & STATE_TONE_DISABLED

    # The updates were taken in channel order, so the next pass raises
    # nothing and no other order is accepted
    period()
    assert len(model.events) == 8
    assert model.read(rm.EVENT, tone_event(5))[0] == tone_event(0)
    pop_all(model, [1, 2, 3, 4, 5, 6, 7])


def test_open_tone_events_left_to_the_next_pass():
    model, period = open_tone_model()
    until_open(model, period)
    assert model.read(rm.IRQ_STATUS)[0] & (1 << rm.IRQ_TONE)
    assert model.read(rm.EVENT_STATUS, 4)[0] == 4
    assert len(model.views) == 1
    value, mask, _ = model.read(rm.stat_addr(6, rm.ST_STATE))
    assert mask & STATE_TONE_DISABLED and not value & STATE_TONE_DISABLED
    period()
    assert [entry.channel for entry in model.events] == list(range(OPEN_CHANNELS))


@pytest.mark.parametrize("pick", [0, -1])
def test_disable_after_open_release(pick):
    """With a release time of three frames every channel is released one
    frame before a block end and disabled again at it. A channel whose
    release was dropped holds its disabled image and makes no offer, so its
    TONE event comes only where the release was taken."""
    model, period = open_tone_model(WEAK_DBM0, WEAK_LEVEL, release_time=3)
    until_open(model, period)
    events = []
    for _ in range(24):
        period()
        events += observe(model, pick)
    raised = [event.channel for event in events if event.code == rm.EV_TONE]
    assert model.open_offers["release"] >= 8
    if pick == 0:
        assert model.open_offers["disable"] >= 8
        assert raised.count(0) == raised.count(7) >= 4
    else:
        assert raised.count(0) >= 4 and raised.count(7) == 1


@pytest.mark.parametrize("pick", [0, -1])
def test_open_disable_meets_full_fifo(pick):
    """Send-in frames are left out until the FIFO has overflowed, 26 events
    are left in it, and eight channels are disabled in one pass. The four
    open offers meet a FIFO of 30, so which of their events are kept and
    whether EVENT_OVERFLOW is set depends on what csr took."""
    model, period = open_tone_model(send_in=lambda index: not 1 < index <= 6)
    for _ in range(6):
        period()
    assert len(model.events) == 32 and model.event_overflow
    while model.tone.channels[0].streams[0].duration < OPEN_MIN_TIME - 1:
        period()
    for _ in range(3):
        period()
    assert not model.open_offers["disable"] and len(model.views) == 1

    # EVENT_STATUS clears the overflow flag and the IRQ_STATUS write its bit
    model.read(rm.EVENT_STATUS)
    model.write(rm.IRQ_STATUS, rm.IRQ_MASK)
    for _ in range(6):
        model.read(rm.EVENT)
    assert len(model.events) == 26
    period()
    assert model.open_offers["disable"] == 4 and model.open_offers["full"] == 3
    assert {view.event_overflow for view in model.views} == {False, True}
    events = observe(model, pick)
    tone = [event.channel for event in events if event.code == rm.EV_TONE]
    assert tone == ([0, 1, 2, 3, 4, 5] if pick == 0 else [0, 1, 2, 3])
    assert bool(model.irq_status >> rm.IRQ_EVENT_OVERFLOW & 1) == (pick == 0)


# -----------------------------------------------------------------------------
# Lost periods
# -----------------------------------------------------------------------------
# At 1,500 Hz a frame is one and a half turns of the reference, so a reference
# one frame behind the signal reads as a reversal.
LOST_FREQ = round(1500.0 * 8.192)
LOST_LENGTH = 260
LOST_START = 20
LOST_REVERSAL_MS = 100.0
LOST_CH_TONE = (CH_TONE_RESET & 0x00FFFFFF) | (10 << 24)


def run_lost(x, z, lost, count=1, config=None, frequency=LOST_FREQ):
    """Frames of channel 0 through the block model, with send-out held so
    that frames lost to lost + count - 1 are lost periods. Returns the
    tone-disabled state of every processed frame, by frame number."""
    model = SlecModel(num_channels=8, num_taps=64, frame_init=4096, quantum_init=64)
    model.tick()
    ctrl = rm.ch_ctrl(enable=True, law=codec.LINEAR, hpf=True, nlp=False, tail=1)
    assert model.write(rm.cfg_addr(0, rm.CH_CTRL), ctrl) is False
    model.write(rm.TONE_FREQ, frequency)
    model.write(rm.cfg_addr(0, rm.CH_TONE), LOST_CH_TONE if config is None else config)
    model.tick()
    model.boundary_done()

    disabled = {}
    frames = zip(frames_of(to_int16(x)), frames_of(to_int16(z)))
    for index, (x_frame, z_frame) in enumerate(frames):
        for stream, frame in ((rm.STREAM_RIN, x_frame), (rm.STREAM_SIN, z_frame)):
            words = codec.pack_words(codec.LINEAR, [int(v) for v in frame])
            for position, word in enumerate(words):
                model.beat(stream, word, 0, position == len(words) - 1)
        outcome = model.tick()

        # Frame lost - 1 keeps send-out busy across the next count + 1 ticks
        if index == lost:
            assert outcome == HELD
            continue
        if lost < index <= lost + count:
            assert outcome == LOST
            if index < lost + count:
                continue
            model.boundary_done()
        else:
            assert outcome == TAKEN
        disabled[index] = model.tone_disabled[0]
        if index != lost - 1:
            model.boundary_done()
    assert model.lost_count == count
    return disabled


def test_lost_pulse_advances_phase():
    """Each lost period moves the reference one frame at the step held, and
    the next pass advances J by one only."""
    unit = ToneDisabler(1)
    silence = [0] * 8
    unit.apply_pass(1000, TONE_RELEASE_RESET)
    unit.frame(0, silence, silence, ToneConfig())
    unit.apply_pass(2000, TONE_RELEASE_RESET)
    unit.frame(0, silence, silence, ToneConfig())
    phase, position = unit.phase, unit.position
    unit.lost()
    unit.lost()
    unit.apply_pass(3000, TONE_RELEASE_RESET)
    assert unit.phase == (phase + 3 * 8 * 2000) & 0xFFFF
    assert unit.step == 3000 and unit.position == (position + 1) % 4


def first_of(disabled):
    return next((frame for frame in sorted(disabled) if disabled[frame]), None)


@pytest.mark.parametrize("count", [1, 3])
@pytest.mark.parametrize("shift", range(4))
def test_lost_period_in_steady_tone(count, shift):
    """A steady tone at 1,500 Hz with REVERSAL set is never disabled when
    periods are lost after it has lasted MIN_TIME. The shift moves the loss
    through the four frames of a block, and alternates the stream."""
    tone = signals.tone(LOST_LENGTH * 8, 1500.0, -20.0, start=LOST_START * 8)
    silence = np.zeros(LOST_LENGTH * 8)
    pair = (tone, silence) if shift % 2 == 0 else (silence, tone)
    disabled = run_lost(*pair, lost=LOST_START + 100 + shift, count=count)
    assert first_of(disabled) is None, f"disabled at frame {first_of(disabled)}"


@pytest.mark.parametrize("offset", range(-3, 3))
def test_lost_period_at_reversal(offset):
    """A 1,500 Hz tone whose first reversal falls next to a lost period is
    disabled 2 to 10 ms after that reversal, on either stream."""
    tone = signals.tone(LOST_LENGTH * 8, 1500.0, -20.0, start=LOST_START * 8,
                        reversal_ms=LOST_REVERSAL_MS)
    silence = np.zeros(LOST_LENGTH * 8)
    reversal = LOST_START + int(LOST_REVERSAL_MS)
    pair = (tone, silence) if offset % 2 == 0 else (silence, tone)
    first = first_of(run_lost(*pair, lost=reversal + offset))
    assert first is not None and 2 <= first - reversal <= 10, f"first disabled frame {first}"


def test_lost_period_harness():
    """Without a lost period the 1,500 Hz tone is disabled after its first
    reversal, and the harness loses exactly the frames asked for."""
    tone = signals.tone(LOST_LENGTH * 8, 1500.0, -20.0, start=LOST_START * 8,
                        reversal_ms=LOST_REVERSAL_MS)
    silence = np.zeros(LOST_LENGTH * 8)
    reversal = LOST_START + int(LOST_REVERSAL_MS)
    disabled = run_lost(tone, silence, lost=LOST_LENGTH + 8, count=0)
    assert 2 <= first_of(disabled) - reversal <= 10
    disabled = run_lost(tone, silence, lost=60, count=3)
    assert sorted(set(range(LOST_LENGTH)) - set(disabled)) == [60, 61, 62]
