# =============================================================================
# fixed.py
# Integer helpers of the adaptation datapaths
# =============================================================================

import numpy as np

INT16_MIN = -(1 << 15)
INT16_MAX = (1 << 15) - 1
INT24_MIN = -(1 << 23)
INT24_MAX = (1 << 23) - 1
POWER_MAX = (1 << 48) - 1
STEP_MAX = 32767
GAIN_MAX = 65535

# Reciprocal seed, the middle of each of 128 intervals of [2^15, 2^16)
RECIP_TABLE = tuple((2 ** 32 // (32896 + 256 * j) + 1) // 2 for j in range(128))

# Correction of the straight line between powers of two
LOG_TABLE = (3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2)
DB_PER_LOG2_Q8 = 1541


# -----------------------------------------------------------------------------
# Scalars
# -----------------------------------------------------------------------------
def sat16(value):
    return max(INT16_MIN, min(INT16_MAX, value))


def sat24(value):
    return max(INT24_MIN, min(INT24_MAX, value))


def lz(value):
    """floor(log2(value)) for a positive integer."""
    return int(value).bit_length() - 1


def rs(value, shift):
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def rnd16(value):
    return sat16((value + 128) >> 8)


def recip(value):
    """Returns (r, b) with r close to 2^(16+b) / value and b = lz(value)."""
    assert 1 <= value < (1 << 48)
    exponent = lz(value)
    if exponent >= 15:
        mantissa = value >> (exponent - 15)
    else:
        mantissa = value << (15 - exponent)
    seed = RECIP_TABLE[(mantissa >> 8) & 127]
    residual = (1 << 31) - mantissa * seed
    refined = seed + ((seed * (residual >> 9)) >> 22)
    return min(refined, GAIN_MAX), exponent


def log2_q8(value):
    """256 log2(value), integer approximation, for 1 <= value < 2^28."""
    exponent = lz(value)
    if exponent <= 15:
        mantissa = value << (15 - exponent)
    else:
        mantissa = value >> (exponent - 15)
    fraction = (mantissa >> 7) & 255
    return 256 * exponent + fraction + LOG_TABLE[fraction >> 4]


def level_ratio_db_q88(numerator, denominator):
    """Q8.8 dB of the ratio of two interval sums, a zero sum taken as 1."""
    difference = log2_q8(max(numerator, 1)) - log2_q8(max(denominator, 1))
    return sat16((DB_PER_LOG2_Q8 * difference + 128) >> 8)


# -----------------------------------------------------------------------------
# Vectors (int64 arrays)
# -----------------------------------------------------------------------------
def sat16_array(values):
    return np.clip(values, INT16_MIN, INT16_MAX)


def sat24_array(values):
    return np.clip(values, INT24_MIN, INT24_MAX)


def rs_array(values, shift):
    if shift > 0:
        return (values + (1 << (shift - 1))) >> shift
    return values << -shift


def rnd16_array(values):
    return np.clip((values + 128) >> 8, INT16_MIN, INT16_MAX)


def replica(coefficients, window, tail):
    """y for eight outputs; window[j] = x(8p - tail + j), j < tail + 8."""
    outputs = []
    taps = coefficients[:tail][::-1]
    for offset in range(8):
        acc = int(np.dot(taps, window[offset + 1:offset + 1 + tail]))
        outputs.append(sat16((acc + (1 << 14)) >> 15))
    return outputs
