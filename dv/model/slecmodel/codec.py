# =============================================================================
# codec.py
# G.711 expansion, compression and frame packing
# =============================================================================

LINEAR = 0
ALAW = 1
ULAW = 2

SILENCE_CODE = {ALAW: 0xD5, ULAW: 0xFF}
FRAME_BEATS = {LINEAR: 4, ALAW: 2, ULAW: 2}
FRAME_SAMPLES = 8


def sat16(value):
    return max(-32768, min(32767, value))


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# -----------------------------------------------------------------------------
# A-law
# -----------------------------------------------------------------------------
def alaw_expand(code):
    ix = (code & 0xFF) ^ 0x55
    exponent = (ix & 0x7F) >> 4
    mantissa = ix & 0x0F
    if exponent > 0:
        mantissa += 16
    mantissa = (mantissa << 4) + 8
    if exponent > 1:
        mantissa <<= exponent - 1
    return mantissa if ix > 127 else -mantissa


def alaw_compress(sample):
    ix = (~sample) >> 4 if sample < 0 else sample >> 4
    if ix > 15:
        exponent = 1
        while ix > 31:
            ix >>= 1
            exponent += 1
        ix = ix - 16 + (exponent << 4)
    if sample >= 0:
        ix |= 0x80
    return ix ^ 0x55


# -----------------------------------------------------------------------------
# mu-law
# -----------------------------------------------------------------------------
def ulaw_expand(code):
    code &= 0xFF
    sign = -1 if code < 0x80 else 1
    magnitude = (~code) & 0xFF
    exponent = (magnitude >> 4) & 7
    mantissa = magnitude & 0x0F
    step = 4 << (exponent + 1)
    return sign * ((0x80 << exponent) + step * mantissa + step // 2 - 132)


def ulaw_compress(sample):
    if sample < 0:
        biased = ((~sample) >> 2) + 33
    else:
        biased = (sample >> 2) + 33
    biased = min(biased, 0x1FFF)
    segment = 1
    rest = biased >> 6
    while rest != 0:
        segment += 1
        rest >>= 1
    code = ((8 - segment) << 4) | (15 - ((biased >> segment) & 0x0F))
    if sample >= 0:
        code |= 0x80
    return code


def expand(law, code):
    return alaw_expand(code) if law == ALAW else ulaw_expand(code)


def compress(law, sample):
    return alaw_compress(sample) if law == ALAW else ulaw_compress(sample)


# -----------------------------------------------------------------------------
# Frame packing
# -----------------------------------------------------------------------------
def pack_words(law, values):
    """Pack eight linear samples or G.711 codes into beats, oldest low."""
    words = []
    if law == LINEAR:
        for k in range(4):
            low = values[2 * k] & 0xFFFF
            high = values[2 * k + 1] & 0xFFFF
            words.append(low | (high << 16))
    else:
        for k in range(2):
            word = 0
            for j in range(4):
                word |= (values[4 * k + j] & 0xFF) << (8 * j)
            words.append(word)
    return words


def unpack_words(law, words):
    """Inverse of pack_words: linear samples signed, G.711 codes as bytes."""
    values = []
    if law == LINEAR:
        for word in words:
            values.append(to_signed16(word))
            values.append(to_signed16(word >> 16))
    else:
        for word in words:
            for j in range(4):
                values.append((word >> (8 * j)) & 0xFF)
    return values


def decode_words(law, words):
    """Beats of one received frame to eight 16-bit linear samples."""
    values = unpack_words(law, words)
    if law == LINEAR:
        return values
    return [expand(law, code) for code in values]


def encode_samples(law, samples):
    """Eight 16-bit samples to the beats of a send-out frame."""
    if law == LINEAR:
        return pack_words(law, samples)
    return pack_words(law, [compress(law, s) for s in samples])


def silence_words(law):
    if law == LINEAR:
        return [0] * 4
    code = SILENCE_CODE[law]
    return pack_words(law, [code] * FRAME_SAMPLES)
