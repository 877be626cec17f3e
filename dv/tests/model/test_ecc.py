# =============================================================================
# test_ecc.py
# Error correction codec and the model's stored-error rules
# =============================================================================

import copy
import itertools
import random

import numpy as np
import pytest

from slecmodel import codec, ecc
from slecmodel import regmap as rm
from slecmodel.adapt_hook import AdaptiveSlecModel

CHANNELS = 8
TAPS = 64
SLOTS = 4
WORDS = TAPS // 16
HISTORY_WORDS = TAPS // 8 + 1
XFER = rm.ch_xfer(msel=0, d=3)
PATTERNS = (0, 0xFFFFFFFF, 0xA5A5A5A5, 0x12345678, 0x80000001)


# -----------------------------------------------------------------------------
# Codec
# -----------------------------------------------------------------------------
def test_columns():
    assert len(set(ecc.COLUMNS)) == 32
    assert list(ecc.COLUMNS) == sorted(ecc.COLUMNS)
    assert all(bin(column).count("1") == 3 for column in ecc.COLUMNS)
    assert ecc.COLUMNS[:5] == (0x07, 0x0B, 0x0D, 0x0E, 0x13)
    assert ecc.COLUMNS[-1] == 0x62


def test_check_bits_by_hand():
    # Data bit 0 has column 0x07 and data bit 31 column 0x62
    assert ecc.encode_codeword(1) == 1 | (0x07 << 32)
    assert ecc.encode_codeword(1 << 31) == (1 << 31) | (0x62 << 32)
    assert ecc.encode_codeword(3) == 3 | ((0x07 ^ 0x0B) << 32)
    assert ecc.STORED_BITS == {ecc.FOREGROUND: 312, ecc.PARK: 312, ecc.HISTORY: 156,
                               ecc.BACKGROUND: 468}


@pytest.mark.parametrize("data", PATTERNS)
def test_single_errors(data):
    stored = ecc.encode_codeword(data)
    for bit in range(ecc.CODE_BITS):
        value, outcome, syndrome = ecc.decode_codeword(stored ^ (1 << bit))
        assert outcome == ecc.CORRECTED, bit
        assert value == data, bit
        expected = ecc.COLUMNS[bit] if bit < 32 else 1 << (bit - 32)
        assert syndrome == expected == ecc.syndrome(1 << bit), bit


@pytest.mark.parametrize("data", PATTERNS)
def test_double_errors(data):
    stored = ecc.encode_codeword(data)
    for first, second in itertools.combinations(range(ecc.CODE_BITS), 2):
        _, outcome, _ = ecc.decode_codeword(stored ^ (1 << first) ^ (1 << second))
        assert outcome == ecc.UNCORRECTABLE, (first, second)


def test_word_outcome_and_lowest_codeword():
    rng = random.Random(7)
    data = rng.getrandbits(384)
    stored = ecc.encode(data, 12)
    assert ecc.decode(stored, 12) == (data, ecc.CLEAN, 0, 0)

    # Single errors in codewords 5 and 2: corrected, codeword 2 reported
    flips = (1 << (39 * 5 + 3)) | (1 << (39 * 2 + 35))
    decoded = ecc.decode(stored ^ flips, 12)
    assert decoded == (data, ecc.CORRECTED, 2, 1 << 3)

    # A double error in codeword 7 outranks a single error in codeword 1
    flips = (1 << (39 * 1 + 4)) | (1 << (39 * 7)) | (1 << (39 * 7 + 38))
    decoded = ecc.decode(stored ^ flips, 12)
    assert decoded == (0, ecc.UNCORRECTABLE, 7, 0x07 ^ 0x40)


def test_effect_matches_decode():
    rng = random.Random(11)
    for _ in range(400):
        codes = rng.choice((4, 8, 12))
        data = rng.getrandbits(32 * codes)
        mask = 0
        for _ in range(rng.randint(1, 4)):
            mask |= 1 << rng.randrange(39 * codes)
        decoded = ecc.decode(ecc.encode(data, codes) ^ mask, codes)
        read = ecc.effect(mask, codes)
        assert (read.outcome, read.codeword, read.syndrome) == decoded[1:]
        if read.outcome != ecc.UNCORRECTABLE:
            assert data ^ read.delta == decoded.data


def test_three_bits_can_miscorrect():
    # Data bits 0, 1 and 2 flipped give syndrome 0x07 ^ 0x0B ^ 0x0D = 0x01,
    # which is taken for check bit 0.
    read = ecc.effect(0b111, 1)
    assert read.outcome == ecc.CORRECTED
    assert read.delta == 0b111


def test_layout():
    taps = list(range(-8, 8))
    assert ecc.unpack(ecc.FOREGROUND, ecc.pack(ecc.FOREGROUND, taps)) == taps
    assert ecc.pack(ecc.FOREGROUND, [1] + [0] * 15) == 1
    assert ecc.pack(ecc.FOREGROUND, [0, -1] + [0] * 14) == 0xFFFF << 16
    assert ecc.pack(ecc.BACKGROUND, [0, 0, -1] + [0] * 13) == 0xFFFFFF << 48
    samples = [100, -200, 300, -400, 500, -600, 700, -800]
    assert ecc.unpack(ecc.HISTORY, ecc.pack(ecc.HISTORY, samples)) == samples

    # A corrected read leaves the elements, an uncorrectable one zeroes them
    single = ecc.effect(1 << 17, 4)
    double = ecc.effect(0b11 << 40, 4)
    assert ecc.apply(ecc.HISTORY, samples, single) == samples
    assert ecc.apply(ecc.HISTORY, samples, double) == [0] * 8


# -----------------------------------------------------------------------------
# Bench of the adaptive model
# -----------------------------------------------------------------------------
class Bench:
    """Models of a few linear channels, each with an echo of its own
    receive-in, driven one period a step as the testbench does."""

    def __init__(self, channels=(0,), seed=1, twins=1, quantum=256):
        self.channels = channels
        self.rng = np.random.default_rng(seed)
        self.models = [AdaptiveSlecModel(num_channels=CHANNELS, num_taps=TAPS,
                                         num_slots=SLOTS, frame_init=8192,
                                         quantum_init=quantum)]
        self.far = {channel: [0] * 8 for channel in channels}
        for channel in channels:
            self.write(rm.cfg_addr(channel, rm.CH_XFER), XFER)
            self.write(rm.cfg_addr(channel, rm.CH_CTRL),
                       rm.ch_ctrl(hpf=False, nlp=False, tone=False, tail=1))
        self.step()
        self.models += [copy.deepcopy(self.models[0]) for _ in range(twins)]

    @property
    def model(self):
        return self.models[0]

    def write(self, addr, data, model=None):
        for target in self.models if model is None else [model]:
            assert target.write(addr, data) is False

    def _frames(self):
        frames = {}
        for channel in self.channels:
            x = [int(v) for v in self.rng.integers(-8000, 8000, 8)]
            history = self.far[channel] + x
            self.far[channel] = history[-8:]
            z = [(history[8 + k - 3] >> 1) + (history[8 + k - 5] >> 2) for k in range(8)]
            frames[channel] = (x, z)
        return frames

    def step(self, count=1, idle=True):
        """Run count periods. Returns the send-out of each model."""
        outs = [[] for _ in self.models]
        for _ in range(count):
            frames = self._frames()
            for model, out in zip(self.models, outs):
                for channel, (x, z) in frames.items():
                    for stream, samples in ((rm.STREAM_RIN, x), (rm.STREAM_SIN, z)):
                        words = codec.pack_words(codec.LINEAR, samples)
                        for index, word in enumerate(words):
                            model.beat(stream, word, channel, index == len(words) - 1)
                model.tick()
                out.extend((f.channel, f.words) for f in model.expected)
                model.expected.clear()
                model.boundary_done()
                if idle:
                    model.idle()
        return outs

    def until_transfer(self, limit=400):
        for _ in range(limit):
            self.step()
            if self.model.outputs[-1].transfers:
                return
        raise AssertionError(f"no transfer in {limit} periods")


def inject(model, memory, index, word, first=None, second=None):
    assert model.write(rm.INJECT_ADDR, rm.inject_addr(memory, index, word)) is False
    assert model.write(rm.INJECT_BITS, rm.inject_bits(first, second)) is False
    assert model.write(rm.INJECT_CTRL, rm.INJECT_START) is False
    assert model.read(rm.INJECT_CTRL)[0] == rm.INJECT_BUSY


def counts(model, memory):
    value = model.read(rm.ecc_count_addr(memory))[0]
    return value & 0xFFFF, value >> 16


def capture(model, memory):
    return model.read(rm.ecc_capture_addr(memory))[0]


def make_model():
    return AdaptiveSlecModel(num_channels=CHANNELS, num_taps=TAPS, num_slots=SLOTS,
                             frame_init=8192)


def valid_foreground(model, channel, seed=3):
    memory = model.adapt.memory
    rng = np.random.default_rng(seed)
    memory.foreground[channel] = rng.integers(-30000, 30000, TAPS)
    memory._set_fg_valid(channel, True)


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def test_register_reset_and_access():
    model = make_model()
    assert model.read(rm.ECC_SCRUB) == (0x20, 0xFFFFFFFF, False)
    for addr in (rm.ECC_CLEAR, rm.INJECT_ADDR, rm.INJECT_BITS, rm.INJECT_CTRL):
        assert model.read(addr) == (0, 0xFFFFFFFF, False)
    for memory in ecc.MEMORIES:
        assert model.read(rm.ecc_count_addr(memory)) == (0, 0xFFFFFFFF, False)
        assert model.read(rm.ecc_capture_addr(memory)) == (0, 0xFFFFFFFF, False)
        assert model.write(rm.ecc_count_addr(memory), 0) is True
        assert model.write(rm.ecc_capture_addr(memory), 0) is True
    assert model.read_error(0x9C) and model.write_error(0x9C, 0)
    assert not model.read_error(rm.ECC_CLEAR)

    model.write(rm.ECC_SCRUB, 0xFFFFFFFF)
    model.write(rm.INJECT_ADDR, 0xFFFFFFFF)
    model.write(rm.INJECT_BITS, 0xFFFFFFFF)
    assert model.read(rm.ECC_SCRUB)[0] == 0x3FF
    assert model.read(rm.INJECT_ADDR)[0] == rm.INJECT_ADDR_MASK
    assert model.read(rm.INJECT_BITS)[0] == rm.INJECT_BITS_MASK
    model.write(rm.IRQ_ENABLE, 0xFFFFFFFF)
    assert model.read(rm.IRQ_ENABLE)[0] == 0x3FFF


@pytest.mark.parametrize("memory, index, word, bits, refused", [
    (ecc.FOREGROUND, CHANNELS - 1, WORDS - 1, (311, None), False),
    (ecc.FOREGROUND, CHANNELS, 0, (0, None), True),
    (ecc.FOREGROUND, 0, WORDS, (0, None), True),
    (ecc.FOREGROUND, 0, 0, (312, None), True),
    (ecc.PARK, 0, 0, (None, 312), True),
    (ecc.HISTORY, 0, HISTORY_WORDS - 1, (155, 0), False),
    (ecc.HISTORY, 0, HISTORY_WORDS, (0, None), True),
    (ecc.HISTORY, 0, 0, (156, None), True),
    (ecc.BACKGROUND, SLOTS - 1, WORDS - 1, (467, 466), False),
    (ecc.BACKGROUND, SLOTS, 0, (0, None), True),
    (ecc.BACKGROUND, 0, 0, (468, None), True),
    (ecc.BACKGROUND, 0, 0, (None, None), False),
])
def test_inject_start_rules(memory, index, word, bits, refused):
    model = make_model()
    model.write(rm.INJECT_ADDR, rm.inject_addr(memory, index, word))
    model.write(rm.INJECT_BITS, rm.inject_bits(*bits))
    assert model.write_error(rm.INJECT_CTRL, rm.INJECT_START) is refused
    assert model.write(rm.INJECT_CTRL, rm.INJECT_START) is refused
    assert model.read(rm.INJECT_CTRL)[0] == (0 if refused else rm.INJECT_BUSY)


def test_inject_busy_until_idle():
    model = make_model()
    inject(model, ecc.FOREGROUND, 0, 0, 5)

    # A second START waits for the first, a write without START is harmless
    assert model.write(rm.INJECT_CTRL, rm.INJECT_START) is True
    assert model.write(rm.INJECT_CTRL, 0) is False
    assert model.read(rm.INJECT_CTRL)[0] == rm.INJECT_BUSY

    # The copy taken at START lands, not a later register value
    model.write(rm.INJECT_ADDR, rm.inject_addr(ecc.PARK, 3, 1))
    model.idle()
    assert model.read(rm.INJECT_CTRL)[0] == 0
    assert model.ecc.mask(ecc.FOREGROUND, 0, 0) == 1 << 5
    assert model.ecc.mask(ecc.PARK, 3, 1) == 0

    # Two equal positions invert one bit
    model.write(rm.INJECT_BITS, rm.inject_bits(9, 9))
    model.write(rm.INJECT_CTRL, rm.INJECT_START)
    model.idle()
    assert model.ecc.mask(ecc.PARK, 3, 1) == 1 << 9


# -----------------------------------------------------------------------------
# Patrol scrubber
# -----------------------------------------------------------------------------
def test_scrub_pointer_and_write_back():
    model = make_model()
    valid_foreground(model, 1)
    model.write(rm.ECC_SCRUB, 4)
    inject(model, ecc.FOREGROUND, 1, 2, 39 * 3 + 10)

    # The first IDLE injects and visits channel 0 only
    model.idle()
    assert model.scrub_pointer == 4
    assert counts(model, ecc.FOREGROUND) == (0, 0)
    assert model.ecc.mask(ecc.FOREGROUND, 1, 2)

    # The next one reads channel 1, corrects word 2 and writes it back
    model.idle()
    assert model.scrub_pointer == 8
    assert counts(model, ecc.FOREGROUND) == (1, 0)
    assert capture(model, ecc.FOREGROUND) == rm.ecc_capture(False, 1, 2, 3, ecc.COLUMNS[10])
    assert model.ecc.mask(ecc.FOREGROUND, 1, 2) == 0
    assert model.irq_status == 1 << rm.IRQ_ECC_CORRECTED

    # A full turn finds nothing more, and the pointer wraps
    for _ in range(CHANNELS * WORDS // 4):
        model.idle()
    assert model.scrub_pointer == 8
    assert counts(model, ecc.FOREGROUND) == (1, 0)


def test_scrub_leaves_uncorrectable_and_skips_invalid():
    model = make_model()
    valid_foreground(model, 0)
    model.write(rm.ECC_SCRUB, WORDS)
    inject(model, ecc.FOREGROUND, 0, 1, 0, 1)
    model.idle()
    assert counts(model, ecc.FOREGROUND) == (0, 1)
    inject(model, ecc.PARK, 0, 1, 0, 1)
    for _ in range(CHANNELS):
        model.idle()

    # Read again at every visit, park-valid clear keeps the park word out
    assert counts(model, ecc.FOREGROUND) == (0, 2)
    assert counts(model, ecc.PARK) == (0, 0)
    assert model.ecc.mask(ecc.FOREGROUND, 0, 1) == 0b11
    assert capture(model, ecc.FOREGROUND) == rm.ecc_capture(True, 0, 1, 0, 0x07 ^ 0x0B)
    assert model.irq_status == 1 << rm.IRQ_ECC_UNCORRECT

    # SCRUB_WORDS of zero makes no visits, and an early end leaves the rest
    pointer = model.scrub_pointer
    model.write(rm.ECC_SCRUB, 0)
    model.idle()
    assert model.scrub_pointer == pointer
    model.write(rm.ECC_SCRUB, 3)
    model.idle(visits=2)
    assert model.scrub_pointer == pointer + 2


def test_readback_of_errors():
    model = make_model()
    valid_foreground(model, 2)
    taps = model.adapt.memory.foreground[2]
    inject(model, ecc.FOREGROUND, 2, 0, 39 * 7 + 33)
    model.idle(visits=0)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_FG, 2, 15))
    assert not model.read_error(rm.RB_DATA)
    assert model.read(rm.RB_DATA) == (int(taps[15]) & 0xFFFFFFFF, 0xFFFFFFFF, False)
    assert counts(model, ecc.FOREGROUND) == (1, 0)

    # An uncorrectable element reads zero with PSLVERR and the element moves on
    inject(model, ecc.FOREGROUND, 2, 1, 0, 1)
    model.idle(visits=0)
    assert model.read_error(rm.RB_DATA)
    assert model.read(rm.RB_DATA) == (0, 0xFFFFFFFF, True)
    assert model.rb_addr & 0x7FF == 17
    assert counts(model, ecc.FOREGROUND) == (1, 1)

    # Clearing one log leaves the others
    model.write(rm.ECC_CLEAR, 1 << ecc.FOREGROUND)
    assert counts(model, ecc.FOREGROUND) == (0, 0)
    assert capture(model, ecc.FOREGROUND) == 0


def test_count_saturates():
    model = make_model()
    valid_foreground(model, 0)
    model.write(rm.ECC_SCRUB, 1)
    inject(model, ecc.FOREGROUND, 0, 0, 0, 1)
    model.ecc.logs[ecc.FOREGROUND].uncorrectable = 0xFFFE
    model.write(rm.ECC_SCRUB, 1)
    for _ in range(CHANNELS * WORDS * 2):
        model.idle()
    assert counts(model, ecc.FOREGROUND) == (0, 0xFFFF)
    model.write(rm.IRQ_STATUS, 0xFFFFFFFF)
    for _ in range(CHANNELS * WORDS):
        model.idle()
    assert model.irq_status == 1 << rm.IRQ_ECC_UNCORRECT


# -----------------------------------------------------------------------------
# Engine reads
# -----------------------------------------------------------------------------
def test_history_error_ages_out():
    bench = Bench(twins=1)
    model, twin = bench.models
    bench.step(12)
    assert model.adapt.sched.entries[0].hold

    # Corrected in every read until the COMMIT that reuses its place
    inject(model, ecc.HISTORY, 0, 3, 39 + 10)
    outs = bench.step(HISTORY_WORDS)
    assert outs[0] == outs[1]

    # Read by slec_bg at lags 4 to 8, then overwritten
    assert counts(model, ecc.HISTORY) == (HISTORY_WORDS - 4, 0)
    assert capture(model, ecc.HISTORY) == rm.ecc_capture(False, 0, 4, 1, ecc.COLUMNS[10])
    assert not model.ecc.masks[ecc.HISTORY]
    assert model.adapt.slots == twin.adapt.slots


def test_history_injection_into_invalid_lags():
    bench = Bench(twins=1)
    model, twin = bench.models
    bench.step(2)
    fill = model.adapt.history_frames[0]
    assert fill < HISTORY_WORDS - 1

    # A lag at or above the fill count stays invalid until it is rewritten
    inject(model, ecc.HISTORY, 0, fill, 0, 1)
    inject_slot = [slot for slot, owner in enumerate(model.adapt.sched.owner) if owner is None][0]
    model.idle()
    inject(model, ecc.BACKGROUND, inject_slot, 0, 0, 1)
    outs = bench.step(HISTORY_WORDS + 2)
    assert outs[0] == outs[1]
    assert counts(model, ecc.HISTORY) == (0, 0)
    assert counts(model, ecc.BACKGROUND) == (0, 0)
    assert model.irq_status & (3 << rm.IRQ_ECC_CORRECTED) == 0


def _slot_of(model, channel):
    entry = model.adapt.sched.entries[channel]
    assert entry.hold
    return entry.slot


def test_background_corrected_once():
    bench = Bench(twins=1)
    model, twin = bench.models
    bench.step(6)
    slot = _slot_of(model, 0)
    inject(model, ecc.BACKGROUND, slot, 2, 39 * 11 + 38)
    outs = bench.step(4)
    assert outs[0] == outs[1]
    assert counts(model, ecc.BACKGROUND) == (1, 0)
    assert capture(model, ecc.BACKGROUND) == rm.ecc_capture(False, slot, 2, 11, 1 << 6)
    assert not model.ecc.masks[ecc.BACKGROUND]
    assert np.array_equal(model.adapt.memory.background, twin.adapt.memory.background)


def test_background_uncorrectable_restarts_word():
    bench = Bench(twins=2)
    model, twin, zeroed = bench.models
    bench.step(6)
    slot = _slot_of(model, 0)

    inject(model, ecc.BACKGROUND, slot, 1, 39 * 4, 39 * 4 + 1)
    bench.step()
    assert counts(model, ecc.BACKGROUND) == (0, 0)

    # The reference twin has the 16 taps of word 1 cleared in the model itself
    zeroed.adapt.memory.background[slot, 16:32] = 0
    bench.step()
    assert counts(model, ecc.BACKGROUND) == (0, 1)
    assert np.array_equal(model.adapt.memory.background, zeroed.adapt.memory.background)
    assert not np.array_equal(model.adapt.memory.background, twin.adapt.memory.background)
    assert model.adapt.xfer.channels[0].spoiled or model.adapt.xfer.channels[0].first
    assert not model.ecc.masks[ecc.BACKGROUND]


def test_history_uncorrectable_power_sweep():
    bench = Bench(twins=1)
    model, twin = bench.models
    bench.step(14)
    slot = _slot_of(model, 0)

    # Lag 7 becomes lag 8, the oldest word of the window, in the next COMMIT
    inject(model, ecc.HISTORY, 0, HISTORY_WORDS - 2, 3, 4)
    model.idle()
    bench.step(idle=False)
    assert counts(model, ecc.HISTORY) == (0, 1)
    assert slot in model.adapt.power_sweep
    assert model.adapt.slots[slot].power > twin.adapt.slots[slot].power
    state = model.adapt.xfer.channels[0]
    assert state.spoiled or state.first

    # The next frame recomputes P over a clean window and keeps the step
    step_before = (model.adapt.slots[slot].step_mantissa, model.adapt.slots[slot].step_shift)
    assert step_before != (0, 0)
    model.idle()
    bench.step()
    assert model.adapt.slots[slot].power == twin.adapt.slots[slot].power
    assert slot not in model.adapt.power_sweep
    assert counts(model, ecc.HISTORY) == (0, 1)


def test_history_capture_takes_either_engine():
    bench = Bench(channels=(0, 3), twins=0)
    model = bench.model
    bench.until_transfer()
    memory = model.adapt.memory
    entries = model.adapt.sched.entries
    assert all(entries[channel].hold for channel in (0, 3))

    # One corrected word in each channel, read in the next PROCESS
    model.write(rm.ECC_CLEAR, 0xF)
    inject(model, ecc.HISTORY, 3, 1, 2)
    model.idle()
    inject(model, ecc.HISTORY, 0, 2, 40)
    model.idle()
    errors = {0: rm.ecc_capture(False, 0, 3, 1, ecc.COLUMNS[1]),
              3: rm.ecc_capture(False, 3, 2, 0, ecc.COLUMNS[2])}
    bench.step()

    readers = [channel for channel in (0, 3) if memory.fg_valid[channel]]
    captures = model.ecc_captures(ecc.HISTORY)
    assert set(captures) == set(errors.values())
    assert counts(model, ecc.HISTORY) == (2 + len(readers), 0)

    # The value the block shows fixes the capture
    value, mask, _ = model.read(rm.ecc_capture_addr(ecc.HISTORY), captures[-1])
    assert (value, mask) == (captures[-1], 0xFFFFFFFF)
    assert model.ecc_captures(ecc.HISTORY) == [captures[-1]]


def test_transfer_of_upset_word():
    bench = Bench(twins=1)
    model, twin = bench.models
    bench.until_transfer()
    slot = _slot_of(model, 0)
    memory = model.adapt.memory

    # Rehearse on a copy to find the period of the next transfer
    rehearsal = copy.deepcopy(bench)
    for periods in range(1, 200):
        rehearsal.step()
        if rehearsal.model.outputs[-1].transfers:
            break
    else:
        raise AssertionError("no second transfer")
    bench.step(periods - 1)

    # A double error between sweep 7 and the copy makes a zero foreground word
    model.upset_before_boundary(ecc.BACKGROUND, slot, 3, (1 << 5) | (1 << 6))
    outs = bench.step()
    assert model.outputs[-1].transfers == [0]
    assert outs[0] == outs[1]
    assert counts(model, ecc.BACKGROUND) == (0, 1)
    assert not memory.foreground[0, 48:64].any()
    assert np.array_equal(memory.foreground[0, :48], twin.adapt.memory.foreground[0, :48])
    assert twin.adapt.memory.foreground[0, 48:64].any()

    # The next sweep 0 reads the word again and rewrites it
    bench.step()
    assert counts(model, ecc.BACKGROUND) == (0, 2)
    assert not model.ecc.masks[ecc.BACKGROUND]


def _warm_grant(bench, limit=200):
    """Run until a slot is granted to a channel whose park region is valid,
    so that the next PROCESS reads sweep 0 from the park region."""
    model = bench.model
    for _ in range(limit):
        bench.step()
        for channel, slot in model.outputs[-1].grants:
            if model.adapt.memory.park_valid[channel]:
                return channel, slot
    raise AssertionError(f"no warm grant in {limit} periods")


@pytest.mark.parametrize("bits, outcome", [((200, None), ecc.CORRECTED),
                                           ((200, 201), ecc.UNCORRECTABLE)])
def test_warm_read_of_park(bits, outcome):
    bench = Bench(channels=(0, 1, 2, 3, 4, 5), twins=2, quantum=rm.transfer_span(XFER))
    model, twin, zeroed = bench.models
    bench.write(rm.ECC_SCRUB, 0)
    channel, slot = _warm_grant(bench)

    inject(model, ecc.PARK, channel, 2, *bits)
    model.idle()
    zeroed.adapt.memory.park[channel, 32:48] = 0
    bench.step()
    expected = (1, 0) if outcome == ecc.CORRECTED else (0, 1)
    assert counts(model, ecc.PARK) == expected
    reference = twin if outcome == ecc.CORRECTED else zeroed
    assert np.array_equal(model.adapt.memory.background[slot],
                          reference.adapt.memory.background[slot])
    assert not model.ecc.masks[ecc.PARK]

    # Only the uncorrectable read spoils the interval
    spoiled = [state.spoiled for state in (model.adapt.xfer.channels[channel],
                                           twin.adapt.xfer.channels[channel])]
    assert spoiled == [outcome == ecc.UNCORRECTABLE or spoiled[1], spoiled[1]]


def test_frame_error_spoils_interval():
    from slecmodel.adapt import TransferConfig, TransferControl

    def qualifying(error):
        control = TransferControl(8)
        control.apply(0, TransferConfig(enable=True, tail=1, msel=0, qualify_count=1,
                                        hangover=0), True)
        control.grant(0, 2)
        control.evaluate()
        records = []
        for frame in range(16):
            control.levels(0, x=8000, z=4000, ef=4000, eb=100, error=error and frame == 9)
            records += [record for record in control.evaluate() if record.channel == 0]
        return [record.qualified for record in records]

    assert qualifying(False) == [True, True]
    assert qualifying(True) == [True, False]


def test_history_readback():
    bench = Bench(twins=0)
    model = bench.model
    bench.step(4)
    inject(model, ecc.HISTORY, 0, 2, 0, 1)
    model.idle()

    # Lag 2 holds elements 16 to 23 (element 8 lag + 7 - sample)
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 0, 15))
    assert model.read(rm.RB_DATA)[2] is False
    assert model.read_error(rm.RB_DATA)
    assert model.read(rm.RB_DATA) == (0, 0xFFFFFFFF, True)
    assert counts(model, ecc.HISTORY) == (0, 1)
    assert capture(model, ecc.HISTORY) == rm.ecc_capture(True, 0, 2, 0, 0x07 ^ 0x0B)

    # A lag at or above the fill count is neither decoded nor counted
    inject(model, ecc.HISTORY, 0, HISTORY_WORDS - 1, 7)
    model.idle()
    model.write(rm.RB_ADDR, rm.rb_addr(rm.RB_HIST, 0, 8 * (HISTORY_WORDS - 1)))
    assert model.read(rm.RB_DATA) == (0, 0xFFFFFFFF, False)
    assert counts(model, ecc.HISTORY) == (0, 1)


def test_scrub_of_park_and_miscorrection():
    model = make_model()
    memory = model.adapt.memory
    memory.park[5] = np.arange(TAPS) - 32
    memory._set_park_valid(5, True)
    valid_foreground(model, 5)
    before = memory.foreground[5].copy()
    model.write(rm.ECC_SCRUB, 0)

    # Three data bits of one codeword read as a check-bit error and stay
    # flipped, in the model as in the block
    for bit in (0, 1, 2):
        inject(model, ecc.FOREGROUND, 5, 0, 39 * 2 + bit)
        model.idle()
    inject(model, ecc.PARK, 5, 3, 300)
    model.idle()
    model.write(rm.ECC_SCRUB, 32)
    model.idle()
    assert counts(model, ecc.FOREGROUND) == (1, 0)
    assert counts(model, ecc.PARK) == (1, 0)
    assert not model.ecc.masks[ecc.FOREGROUND] and not model.ecc.masks[ecc.PARK]
    changed = memory.foreground[5] != before
    assert list(np.flatnonzero(changed)) == [4]
    assert memory.foreground[5, 4] == codec.to_signed16(int(before[4]) ^ 0b111)
    assert np.array_equal(memory.park[5], np.arange(TAPS) - 32)


def test_cancel_path_model_gives_up_the_log():
    from slecmodel import SlecModel
    model = SlecModel(num_channels=CHANNELS, num_taps=TAPS)
    assert model.read(rm.ecc_count_addr(ecc.PARK)) == (0, 0xFFFFFFFF, False)
    inject(model, ecc.PARK, 1, 1, 3)
    model.idle()
    assert model.read(rm.ecc_count_addr(ecc.PARK))[1] == 0
    assert model.read(rm.IRQ_STATUS)[1] == 0xFFFFFFFF & ~(3 << rm.IRQ_ECC_CORRECTED)
