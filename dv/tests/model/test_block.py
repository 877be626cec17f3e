# =============================================================================
# test_block.py
# Frame-level block model against hand-worked cases
# =============================================================================

import pytest

from slecmodel import EMPTY, HELD, LOST, TAKEN, SlecModel
from slecmodel import codec
from slecmodel import regmap as rm

RIN = rm.STREAM_RIN
SIN = rm.STREAM_SIN


def make_model(**kwargs):
    model = SlecModel(num_channels=8, num_taps=64, frame_init=4096, quantum_init=64, **kwargs)
    model.tick()
    return model


def configure(model, channel, **fields):
    fields.setdefault("hpf", False)
    assert model.write(rm.cfg_addr(channel, rm.CH_CTRL), rm.ch_ctrl(**fields)) is False


def send(model, stream, channel, words, user=None, last=True):
    for index, word in enumerate(words):
        end = last and index == len(words) - 1
        model.beat(stream, word, channel if user is None else user[index], end)


def linear(base):
    return codec.pack_words(codec.LINEAR, [base + k for k in range(8)])


def drain(model):
    frames = list(model.expected)
    model.expected.clear()
    if frames:
        model.boundary_done()
    return [(f.channel, f.words) for f in frames]


def events(model):
    out = []
    while True:
        value, _, _ = model.read(rm.EVENT)
        if not value:
            return out
        out.append(((value >> 28) & 1, (value >> 24) & 0xF, value & 0x1FF))


# -----------------------------------------------------------------------------
# Normal operation
# -----------------------------------------------------------------------------
def test_linear_pass_through():
    model = make_model()
    configure(model, 2)
    configure(model, 5)
    model.tick()
    for channel in (5, 2):
        send(model, RIN, channel, linear(100 * channel))
        send(model, SIN, channel, linear(1000 * channel))
    assert drain(model) == []
    assert model.tick() == TAKEN
    assert drain(model) == [(2, linear(2000)), (5, linear(5000))]
    # Send-in far above receive-in is near-end speech
    assert events(model) == [(RIN, rm.EV_NEAR_END, 2), (RIN, rm.EV_NEAR_END, 5)]


def test_alaw_filtered_send_out():
    model = make_model()
    configure(model, 0, law=codec.ALAW, hpf=True)
    model.tick()
    codes = [0xFA] * 8
    send(model, SIN, 0, codec.pack_words(codec.ALAW, codes))
    send(model, RIN, 0, codec.pack_words(codec.ALAW, codes))
    model.tick()
    # 1008 steps through the filter as 1008, 1004, 1000, ...
    blocker_out = [1008, 1004, 1000, 996, 992, 988, 984, 980]
    expected = codec.encode_samples(codec.ALAW, blocker_out)
    assert drain(model) == [(0, expected)]


def test_bypass_and_mute():
    model = make_model()
    configure(model, 0, law=codec.ULAW, hpf=True, bypass=True)
    configure(model, 1, law=codec.ALAW, mute=True, bypass=True)
    configure(model, 2, law=codec.ULAW, bypass=True)
    model.tick()
    raw = codec.pack_words(codec.ULAW, [0x12, 0x34, 0x56, 0x78, 0x9A, 0xBC, 0xDE, 0xF0])
    send(model, SIN, 0, raw)
    send(model, SIN, 1, codec.pack_words(codec.ALAW, [0x12] * 8))
    model.tick()
    assert drain(model) == [(0, raw), (1, [0xD5D5D5D5] * 2), (2, [0xFFFFFFFF] * 2)]


def test_processing_field_applies_at_commit():
    model = make_model()
    configure(model, 0)
    model.tick()
    send(model, SIN, 0, linear(10))
    configure(model, 0, mute=True)
    model.tick()
    assert drain(model) == [(0, [0] * 4)]


def test_law_applies_from_next_period():
    model = make_model()
    configure(model, 0)
    model.tick()
    send(model, SIN, 0, linear(10))
    configure(model, 0, law=codec.ULAW)
    # still linear: a two-beat frame is short
    send(model, SIN, 0, [0xFFFFFFFF] * 2)
    model.tick()
    assert drain(model) == [(0, linear(10))]
    send(model, SIN, 0, [0x80808080, 0xFFFFFFFF])
    model.tick()
    assert drain(model) == [(0, [0x80808080, 0xFFFFFFFF])]
    assert events(model) == [(SIN, rm.EV_MALFORMED, 0), (RIN, rm.EV_MISSING, 0),
                             (RIN, rm.EV_MISSING, 0), (RIN, rm.EV_NEAR_END, 0)]


# -----------------------------------------------------------------------------
# Input errors
# -----------------------------------------------------------------------------
def test_missing_and_late():
    model = make_model()
    configure(model, 3)
    model.tick()
    send(model, SIN, 3, linear(0)[:2], last=False)
    model.tick()
    assert events(model) == [(RIN, rm.EV_MISSING, 3), (SIN, rm.EV_LATE, 3)]
    send(model, SIN, 3, linear(0)[2:])
    assert drain(model) == [(3, [0] * 4)]
    model.tick()
    assert drain(model) == [(3, linear(0))]
    assert events(model) == [(RIN, rm.EV_MISSING, 3)]
    assert model.read(rm.stat_addr(3, rm.ST_FRAMES))[0] == (2 << 16) | 1


def test_late_frame_completes_next_period():
    model = make_model()
    configure(model, 1)
    model.tick()
    words = linear(40)
    send(model, RIN, 1, linear(7))
    send(model, SIN, 1, words[:3], last=False)
    model.tick()
    model.beat(SIN, words[3], 1, True)
    send(model, RIN, 1, linear(8))
    assert drain(model) == [(1, [0] * 4)]
    model.tick()
    assert drain(model) == [(1, words)]
    assert events(model) == [(SIN, rm.EV_LATE, 1)]


def test_overflow_keeps_first():
    model = make_model()
    configure(model, 0)
    model.tick()
    send(model, RIN, 0, linear(1))
    send(model, SIN, 0, linear(2))
    send(model, SIN, 0, linear(3))
    model.tick()
    assert drain(model) == [(0, linear(2))]
    assert events(model) == [(SIN, rm.EV_OVERFLOW, 0)]
    assert model.read(rm.stat_addr(0, rm.ST_ERRORS))[0] == 1 << 16
    assert model.irq_status == 1 << rm.IRQ_OVERFLOW


def test_malformed_cases():
    model = make_model()
    configure(model, 0)
    configure(model, 1)
    model.tick()
    send(model, SIN, 0, linear(1)[:3])
    send(model, SIN, 0, linear(1) + [5, 6, 7])
    send(model, SIN, 0, [9, 9] + linear(2), user=[0, 0, 1, 1, 1, 1])
    send(model, SIN, 0, linear(3))
    send(model, RIN, 0, linear(0))
    send(model, RIN, 1, linear(0))
    model.tick()
    assert drain(model) == [(0, linear(3)), (1, linear(2))]
    assert events(model) == [(SIN, rm.EV_MALFORMED, 0)] * 3
    assert model.read(rm.stat_addr(0, rm.ST_ERRORS))[0] == 3


def test_range_and_disabled():
    model = make_model()
    configure(model, 0)
    model.tick()
    send(model, RIN, 8, linear(0))
    send(model, SIN, 300, linear(0))
    send(model, SIN, 4, linear(0))
    send(model, SIN, 0, linear(5))
    send(model, RIN, 0, linear(5))
    model.tick()
    assert drain(model) == [(0, linear(5))]
    assert model.read(rm.RANGE_COUNT)[0] == 2
    assert events(model) == []
    assert model.irq_status == 1 << rm.IRQ_RANGE


def test_event_fifo_overflow():
    model = make_model()
    for channel in range(8):
        configure(model, channel)
    model.tick()
    for _ in range(4):
        for channel in range(8):
            send(model, RIN, channel, linear(0))
        model.tick()
        drain(model)
    assert model.read(rm.EVENT_STATUS)[0] == 32
    for channel in range(8):
        send(model, RIN, channel, linear(0))
    model.tick()
    assert model.read(rm.EVENT_STATUS)[0] == 32 | (1 << 16)
    assert model.read(rm.EVENT_STATUS)[0] == 32
    assert model.irq_status >> rm.IRQ_EVENT_OVERFLOW & 1


# -----------------------------------------------------------------------------
# Overrun and lost periods
# -----------------------------------------------------------------------------
def run_period(model, base):
    for channel in range(2):
        send(model, RIN, channel, linear(base + channel))
        send(model, SIN, channel, linear(base + 50 + channel))
    return model.tick()


def test_single_overrun_loses_nothing():
    model = make_model()
    configure(model, 0)
    configure(model, 1)
    model.tick()
    assert run_period(model, 100) == TAKEN
    assert run_period(model, 200) == HELD
    assert model.read(rm.STATUS)[0] == 4
    sent = drain(model)
    sent += drain(model)
    assert run_period(model, 300) == TAKEN
    sent += drain(model)
    assert sent == [(0, linear(150)), (1, linear(151)), (0, linear(250)),
                    (1, linear(251)), (0, linear(350)), (1, linear(351))]
    assert model.overrun_count == 1 and model.lost_count == 0


def test_lost_period_keeps_history():
    model = make_model()
    configure(model, 0)
    configure(model, 1)
    model.tick()
    assert run_period(model, 100) == TAKEN
    assert run_period(model, 200) == HELD
    assert run_period(model, 300) == LOST
    sent = drain(model) + drain(model)
    assert [words for _, words in sent] == [linear(150), linear(151), linear(350), linear(351)]
    assert model.overrun_count == 1 and model.lost_count == 1
    assert model.irq_status == ((1 << rm.IRQ_OVERRUN) | (1 << rm.IRQ_FRAME_LOST)
                                | (1 << rm.IRQ_NEAR_END))

    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 1, 0))
    history = [model.read(rm.RB_DATA)[0] for _ in range(26)]
    expected = [301 + k for k in range(7, -1, -1)] + [201 + k for k in range(7, -1, -1)]
    expected += [101 + k for k in range(7, -1, -1)] + [0, 0]
    assert history == expected
    assert model.read(rm.RB_ADDR)[0] == rm.rb_addr(rm.RB_HIST, 1, 26)


def test_lost_period_events():
    model = make_model()
    configure(model, 0)
    configure(model, 1)
    model.tick()
    assert run_period(model, 100) == TAKEN

    # Held and then kept: only its receive-in is counted
    send(model, RIN, 1, linear(200))
    send(model, SIN, 0, linear(250))
    assert model.tick() == HELD

    # Written as silence: nothing is counted
    send(model, RIN, 0, linear(300))
    send(model, RIN, 1, linear(301))
    send(model, SIN, 1, linear(351))
    assert model.tick() == LOST

    # Waiting at the release: counted when it is taken
    send(model, RIN, 0, linear(400))
    send(model, SIN, 0, linear(450))
    send(model, SIN, 1, linear(451))
    assert model.tick() == LOST
    drain(model)
    drain(model)
    assert model.lost_count == 2
    absent = [event for event in events(model) if event[1] in (rm.EV_LATE, rm.EV_MISSING)]
    assert absent == [(RIN, rm.EV_MISSING, 0), (RIN, rm.EV_MISSING, 1)]
    frames = [model.read(rm.stat_addr(channel, rm.ST_FRAMES))[0] for channel in range(2)]
    assert frames == [1 << 16, 1 << 16]


def history(model, channel, count):
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, channel, 0))
    return [model.read(rm.RB_DATA)[0] for _ in range(count)]


def samples(base):
    return [base + k for k in range(7, -1, -1)]


def test_empty_period_after_waiting_one():
    model = make_model()
    configure(model, 0)
    configure(model, 1)
    model.tick()
    assert run_period(model, 100) == TAKEN
    assert run_period(model, 200) == HELD
    assert run_period(model, 300) == LOST
    assert model.tick(reception_ended=False) == EMPTY

    # The waiting period is taken with the kept one, and the empty period
    # is written as silence ahead of the next.
    sent = drain(model) + drain(model)
    assert run_period(model, 500) == TAKEN
    sent += drain(model)
    assert [words for _, words in sent] == [linear(150), linear(151), linear(350),
                                            linear(351), linear(550), linear(551)]
    assert model.overrun_count == 1 and model.lost_count == 2
    assert history(model, 1, 40) == (samples(501) + [0] * 8 + samples(301) + samples(201)
                                     + samples(101))


def test_empty_period_silences_later_loss():
    model = make_model()
    configure(model, 0)
    configure(model, 1)
    model.tick()
    assert run_period(model, 100) == TAKEN
    assert model.tick(reception_ended=False) == EMPTY
    assert run_period(model, 300) == HELD
    assert run_period(model, 400) == LOST

    # The period that waited behind the empty one is not kept
    sent = drain(model) + drain(model)
    assert [words for _, words in sent] == [linear(150), linear(151), linear(450), linear(451)]
    assert model.overrun_count == 1 and model.lost_count == 2
    assert history(model, 0, 32) == samples(400) + [0] * 16 + samples(100)
    assert not [event for event in events(model) if event[1] in (rm.EV_LATE, rm.EV_MISSING)]


@pytest.mark.parametrize("ahead", [False, True])
def test_frame_event_meets_full_fifo_in_commit(ahead):
    model = make_model()
    for channel in range(8):
        configure(model, channel)
    model.tick()
    drain(model)
    model.tick()
    drain(model)
    assert model.tick() == TAKEN
    assert len(model.events) == rm.EVENT_FIFO_DEPTH

    # A duplicate frame that ends during the COMMIT that filled the FIFO
    send(model, RIN, 0, linear(100))
    send(model, RIN, 0, linear(200))
    assert len(model.views) == 2
    assert model.read(rm.EVENT_STATUS)[0] == rm.EVENT_FIFO_DEPTH | (1 << 16)

    # Either the frame event or the last MISSING event was dropped
    words = [(1 << 31) | (event.stream << 28) | (event.code << 24) | event.channel
             for event in model.views[int(ahead)].events]
    for word in words:
        assert model.read(rm.EVENT, word)[0] == word
    assert model.read(rm.EVENT, 0)[0] == 0
    assert len(model.views) == 1
    overflow = (1 << 31) | (RIN << 28) | (rm.EV_OVERFLOW << 24)
    last = (1 << 31) | (SIN << 28) | (rm.EV_MISSING << 24) | 7
    assert (overflow in words) == ahead
    assert words.count(last) == (1 if ahead else 2)


def test_new_call_clears_history():
    model = make_model()
    configure(model, 0)
    model.tick()
    run_period(model, 100)
    drain(model)
    model.write(rm.cfg_addr(0, rm.CH_CMD), rm.CMD_NEW_CALL)
    # the call restarts with the period opened by the next tick
    run_period(model, 200)
    drain(model)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 0, 8))
    assert model.read(rm.RB_DATA)[0] == 107
    run_period(model, 300)
    drain(model)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 0, 7))
    assert model.read(rm.RB_DATA)[0] == 300
    assert model.read(rm.RB_DATA)[0] == 0


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def test_reset_values():
    model = SlecModel(num_channels=8, num_taps=256, num_groups=4, tone_en=0,
                      cng_en=1, ipnlms_en=0, frame_init=5000, quantum_init=3)
    assert model.read(rm.ID)[0] == 0x534C4543
    assert model.read(rm.BUILD)[0] == 8 | (4 << 16) | (1 << 25)
    assert model.read(rm.SLOTS)[0] == 4 | (4 << 16)
    assert model.read(rm.FRAME_CYCLES)[0] == 5000
    assert model.read(rm.QUANTUM)[0] == 3
    assert model.read(rm.cfg_addr(7, rm.CH_CTRL))[0] == 0x000401E0
    assert model.read(rm.cfg_addr(7, rm.CH_ADAPT))[0] == 0x00100080
    assert model.read(rm.cfg_addr(7, rm.CH_XFER))[0] == 0x003120E0
    assert model.read(rm.cfg_addr(7, rm.CH_TIME))[0] == 0x00080080
    assert model.read(rm.cfg_addr(7, rm.CH_CMD)) == (0, 0xFFFFFFFF, False)


@pytest.mark.parametrize("addr, data, strb", [
    (rm.IRQ_ENABLE, 1, 0x7),
    (rm.ID, 0, 0xF),
    (rm.EVENT, 0, 0xF),
    (rm.RB_DATA, 0, 0xF),
    (rm.FRAME_CYCLES, 2047, 0xF),
    (rm.QUANTUM, 0x10000, 0xF),
    (rm.GROUP_BASE + 4 * 4, 1, 0xF),
    (0x0003C, 0, 0xF),
    (rm.stat_addr(0, 0x1C), 0, 0xF),
    (rm.cfg_addr(8, rm.CH_CTRL), 0, 0xF),
    (rm.stat2_addr(0, rm.ST_NOISE), 0, 0xF),
    (rm.cfg_addr(0, rm.CH_CTRL), rm.ch_ctrl(law=3), 0xF),
    (rm.cfg_addr(0, rm.CH_CTRL), rm.ch_ctrl(tail=0), 0xF),
    (rm.cfg_addr(0, rm.CH_CTRL), rm.ch_ctrl(tail=5), 0xF),
    (rm.cfg_addr(0, rm.CH_CTRL), rm.ch_ctrl(group=4), 0xF),
    (rm.cfg_addr(0, rm.CH_XFER), 0x000120E0, 0xF),
    (rm.stat_addr(0, rm.ST_FRAMES), 0, 0xF),
])
def test_refused_writes(addr, data, strb):
    model = SlecModel(num_channels=8, num_taps=256, num_groups=4, frame_init=5000)
    before = [model.read(a)[0] for a in (rm.IRQ_ENABLE, rm.FRAME_CYCLES, rm.QUANTUM,
                                          rm.cfg_addr(0, rm.CH_CTRL), rm.cfg_addr(0, rm.CH_XFER))]
    assert model.write(addr, data, strb) is True
    after = [model.read(a)[0] for a in (rm.IRQ_ENABLE, rm.FRAME_CYCLES, rm.QUANTUM,
                                         rm.cfg_addr(0, rm.CH_CTRL), rm.cfg_addr(0, rm.CH_XFER))]
    assert before == after


def test_detector_nlp_tone_registers():
    model = SlecModel(num_channels=8, num_taps=256)
    assert model.read(rm.TONE_FREQ) == (0x00004333, 0x0000FFFF, False)
    assert model.read(rm.TONE_RELEASE) == (0x00FA0708, 0x03FFFFFF, False)
    assert model.read(rm.cfg_addr(3, rm.CH_DETECT))[0] == 0x0118200C
    assert model.read(rm.cfg_addr(3, rm.CH_NLP))[0] == 0x00200240
    assert model.read(rm.cfg_addr(3, rm.CH_TONE))[0] == 0x4B01805A

    # Any global value is taken, and channel registers keep only their fields
    assert model.write(rm.TONE_FREQ, 0xDEAD1234) is False
    assert model.write(rm.TONE_RELEASE, 0xFFFFFFFF) is False
    assert model.read(rm.TONE_FREQ)[0] & 0xFFFF == 0x1234
    assert model.read(rm.TONE_RELEASE)[0] & 0x03FFFFFF == 0x03FFFFFF
    for offset, fields in ((rm.CH_DETECT, 0x03FFFFFF), (rm.CH_NLP, 0x00FF0FFF),
                           (rm.CH_TONE, 0xFF01FFFF)):
        assert model.write(rm.cfg_addr(3, offset), 0xFFFFFFFF) is False
        assert model.read(rm.cfg_addr(3, offset))[0] == fields
    for addr in (rm.TONE_FREQ, rm.TONE_RELEASE, rm.cfg_addr(3, rm.CH_TONE)):
        assert model.read_error(addr) is False


def test_group_reserve_sum():
    model = SlecModel(num_channels=8, num_taps=64)
    assert model.write(rm.GROUP_BASE, 3) is False
    assert model.write(rm.GROUP_BASE + 4, 2) is True
    assert model.write(rm.GROUP_BASE + 4, 1) is False
    assert model.write(rm.GROUP_BASE, 4) is True
    assert model.read(rm.GROUP_BASE)[0] == 3


def test_sharing_rule():
    model = SlecModel(num_channels=8, num_taps=64)
    for channel in range(6):
        configure(model, channel, group=0)
    # 4 slots: max(2 R0, 6) + 2 R1 must stay within 8
    assert model.write(rm.GROUP_BASE + 4, 1) is False
    assert model.write(rm.GROUP_BASE + 4, 2) is True
    assert model.write(rm.GROUP_BASE, 3) is False
    assert model.write(rm.GROUP_BASE, 4) is True
    # now max(6, 6) + max(2, 0) = 8
    configure(model, 6, group=1)
    assert model.write(rm.cfg_addr(7, rm.CH_CTRL), rm.ch_ctrl(group=2)) is True
    assert model.write(rm.cfg_addr(7, rm.CH_CTRL), rm.ch_ctrl(group=1)) is False
    assert model.write(rm.cfg_addr(5, rm.CH_CTRL), rm.ch_ctrl(group=2, hpf=False)) is True
    assert model.write(rm.cfg_addr(5, rm.CH_CTRL), rm.ch_ctrl(enable=False, hpf=False)) is False
    # a write that keeps ENABLE and GROUP is not checked
    assert model.write(rm.cfg_addr(6, rm.CH_CTRL), rm.ch_ctrl(group=1, law=1)) is False


@pytest.mark.parametrize("msel, d, span", [
    (0, 1, 16), (1, 3, 64), (3, 5, 384), (0, 15, 128), (3, 15, 1024),
])
def test_transfer_span(msel, d, span):
    assert rm.transfer_span(rm.ch_xfer(msel=msel, d=d)) == span


def test_transfer_rule_quantum():
    model = SlecModel(num_channels=8, num_taps=64, quantum_init=8)
    # With every channel disabled any nonzero QUANTUM is taken
    assert model.write(rm.QUANTUM, 1) is False
    assert model.write(rm.QUANTUM, 63) is False
    assert model.write(rm.cfg_addr(0, rm.CH_CTRL), rm.ch_ctrl(hpf=False)) is True
    assert model.read(rm.cfg_addr(0, rm.CH_CTRL))[0] & rm.CTRL_ENABLE == 0

    assert model.write(rm.QUANTUM, 64) is False
    configure(model, 0)
    assert model.write(rm.QUANTUM, 63) is True
    assert model.read(rm.QUANTUM)[0] == 64

    # The largest span of the enabled channels bounds QUANTUM
    assert model.write(rm.cfg_addr(1, rm.CH_XFER), rm.ch_xfer(msel=2, d=4)) is False
    assert model.write(rm.QUANTUM, 160) is False
    configure(model, 1)
    assert model.write(rm.QUANTUM, 159) is True
    assert model.write(rm.QUANTUM, 160) is False
    assert model.write(rm.cfg_addr(1, rm.CH_CTRL), rm.ch_ctrl(enable=False, hpf=False)) is False
    assert model.write(rm.QUANTUM, 64) is False
    assert model.read(rm.QUANTUM)[0] == 64

    # Disabling the last channel lifts the bound
    assert model.write(rm.cfg_addr(0, rm.CH_CTRL), rm.ch_ctrl(enable=False, hpf=False)) is False
    assert model.write(rm.QUANTUM, 1) is False


def test_transfer_rule_channel_writes():
    model = SlecModel(num_channels=8, num_taps=64, quantum_init=256)
    long_span = rm.ch_xfer(msel=3, d=5)

    # A disabled channel takes any legal CH_XFER, and enabling it is checked
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), long_span) is False
    assert model.write(rm.cfg_addr(2, rm.CH_CTRL), rm.ch_ctrl(hpf=False)) is True
    assert model.read(rm.cfg_addr(2, rm.CH_CTRL))[0] == rm.ch_ctrl(enable=False)
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), rm.ch_xfer(msel=3, d=3)) is False
    configure(model, 2)

    # CH_XFER of an enabled channel keeps its span within QUANTUM
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), rm.ch_xfer(msel=3, d=4)) is True
    assert model.read(rm.cfg_addr(2, rm.CH_XFER))[0] == rm.ch_xfer(msel=3, d=3)
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), rm.ch_xfer(theta=200, msel=2, d=7)) is False
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), rm.ch_xfer(msel=0, d=1)) is False

    # A write that keeps ENABLE set is within the rule already
    assert model.write(rm.cfg_addr(2, rm.CH_CTRL), rm.ch_ctrl(hpf=False, law=1)) is False

    # The check reads the QUANTUM register, not the running quantum
    assert model.write(rm.QUANTUM, 384) is False
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), long_span) is False
    assert model.write(rm.QUANTUM, 383) is True

    # D 0 stays refused whatever the span
    assert model.write(rm.cfg_addr(2, rm.CH_XFER), rm.ch_xfer(msel=0, d=0)) is True
    assert model.write(rm.cfg_addr(5, rm.CH_XFER), rm.ch_xfer(msel=0, d=0)) is True


def test_transfer_rule_with_sharing_rule():
    model = SlecModel(num_channels=8, num_taps=64, quantum_init=64)
    for channel in range(6):
        configure(model, channel)
    assert model.write(rm.GROUP_BASE + 4, 1) is False

    # Channel 6 breaks only the transfer rule, channel 7 only the sharing rule
    assert model.write(rm.cfg_addr(6, rm.CH_XFER), rm.ch_xfer(msel=1, d=4)) is False
    assert model.write(rm.cfg_addr(6, rm.CH_CTRL), rm.ch_ctrl(group=1, hpf=False)) is True
    assert model.write(rm.cfg_addr(7, rm.CH_CTRL), rm.ch_ctrl(group=0, hpf=False)) is True
    assert model.write(rm.cfg_addr(7, rm.CH_CTRL), rm.ch_ctrl(group=1, hpf=False)) is False
    assert model.largest_span() == 64


def test_irq_w1c_and_mask():
    model = make_model()
    assert model.write(rm.QUANTUM, 64) is False
    configure(model, 0)
    model.tick()
    model.tick()
    assert model.irq_status == 1 << rm.IRQ_MISSING
    assert not model.irq
    model.write(rm.IRQ_ENABLE, 0xFFFFFFFF)
    assert model.read(rm.IRQ_ENABLE)[0] == rm.IRQ_MASK
    assert model.irq
    model.write(rm.IRQ_STATUS, 1 << rm.IRQ_LATE)
    assert model.irq
    model.write(rm.IRQ_STATUS, 1 << rm.IRQ_MISSING)
    assert not model.irq


def test_readback_errors():
    model = make_model()
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, 0, 64))
    assert model.read(rm.RB_DATA)[2] is True
    assert model.read(rm.RB_ADDR)[0] == rm.rb_addr(rm.RB_FG, 0, 64)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_BG, 4, 0))
    assert model.read(rm.RB_DATA)[2] is True
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 0, 72))
    assert model.read_error(rm.RB_DATA) is True
    assert model.read(rm.RB_DATA)[2] is True
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 0, 71))
    assert model.read(rm.RB_DATA)[2] is False
    assert model.read(rm.RB_ADDR)[0] == rm.rb_addr(rm.RB_HIST, 0, 72)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, 7, 63))
    assert model.read(rm.RB_DATA) == (0, 0xFFFFFFFF, False)


def test_taps_beyond_tail_read_zero():
    model = SlecModel(num_channels=8, num_taps=128, frame_init=4096)
    model.tick()
    configure(model, 1, tail=1)
    model.tick()
    model.tick()
    model.cancellers[1].set_foreground([7] * 128)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, 1, 63))
    assert model.read(rm.RB_DATA) == (7, 0xFFFFFFFF, False)
    assert model.read(rm.RB_DATA) == (0, 0xFFFFFFFF, False)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_PARK, 1, 63))
    assert model.read(rm.RB_DATA) == (0, 0, False)
    assert model.read(rm.RB_DATA) == (0, 0xFFFFFFFF, False)


def test_read_error_matches_read():
    model = make_model()
    addresses = list(range(0, 0x100, 2)) + [rm.cfg_addr(c, o) for c in (0, 7, 8, 2047)
                                           for o in range(0, 32, 4)]
    addresses += [rm.stat_addr(c, o) for c in (0, 8) for o in range(0, 32, 4)]
    addresses += [0x30000, 0x3FFFC]
    for addr in addresses:
        expected = model.read_error(addr)
        assert model.read(addr)[2] == expected, hex(addr)


def test_absent_group_reads_zero():
    model = SlecModel(num_channels=8, num_taps=64, num_groups=4)
    assert model.read(rm.GROUP_BASE + 4 * 6) == (0, 0xFFFFFFFF, False)
    assert model.write(rm.GROUP_BASE + 4 * 6, 1) is True
