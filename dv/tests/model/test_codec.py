# =============================================================================
# test_codec.py
# G.711 and packing against hand-worked values
# =============================================================================

import pytest

from slecmodel import codec


@pytest.mark.parametrize("code, value", [
    (0xD5, 8), (0x55, -8), (0xAA, 32256), (0x2A, -32256), (0xFA, 1008),
])
def test_alaw_expand(code, value):
    assert codec.alaw_expand(code) == value


@pytest.mark.parametrize("value, code", [
    (0, 0xD5), (8, 0xD5), (-1, 0x55), (1000, 0xFA), (32767, 0xAA),
    (-32768, 0x2A),
])
def test_alaw_compress(value, code):
    assert codec.alaw_compress(value) == code


@pytest.mark.parametrize("code, value", [
    (0xFF, 0), (0x7F, 0), (0x80, 32124), (0x00, -32124), (0xCE, 988),
])
def test_ulaw_expand(code, value):
    assert codec.ulaw_expand(code) == value


@pytest.mark.parametrize("value, code", [
    (0, 0xFF), (-1, 0x7F), (1000, 0xCE), (32767, 0x80), (-32768, 0x00),
])
def test_ulaw_compress(value, code):
    assert codec.ulaw_compress(value) == code


def test_round_trip():
    for code in range(256):
        assert codec.alaw_compress(codec.alaw_expand(code)) == code
        if code != 0x7F:
            assert codec.ulaw_compress(codec.ulaw_expand(code)) == code


def test_output_span():
    alaw = [codec.alaw_expand(c) for c in range(256)]
    ulaw = [codec.ulaw_expand(c) for c in range(256)]
    assert (min(alaw), max(alaw)) == (-32256, 32256)
    assert (min(ulaw), max(ulaw)) == (-32124, 32124)


def test_packing():
    samples = [1, -2, 3, -4, 5, -6, 7, -32768]
    words = codec.pack_words(codec.LINEAR, samples)
    assert words == [0xFFFE0001, 0xFFFC0003, 0xFFFA0005, 0x80000007]
    assert codec.unpack_words(codec.LINEAR, words) == samples

    codes = [0x10, 0x11, 0x12, 0x13, 0x20, 0x21, 0x22, 0x23]
    words = codec.pack_words(codec.ALAW, codes)
    assert words == [0x13121110, 0x23222120]
    assert codec.unpack_words(codec.ULAW, words) == codes


def test_silence():
    assert codec.silence_words(codec.ALAW) == [0xD5D5D5D5] * 2
    assert codec.silence_words(codec.ULAW) == [0xFFFFFFFF] * 2
    assert codec.silence_words(codec.LINEAR) == [0] * 4
    assert codec.encode_samples(codec.ULAW, [0] * 8) == [0xFFFFFFFF] * 2
