# =============================================================================
# g711_ref.py
# G.711 codec written from the interface specification
# =============================================================================

SILENCE = {1: 0xD5, 2: 0xFF}


def _not16(x):
    """Bitwise complement of a 16-bit signed value, kept signed."""
    return ~x


def alaw_compress(x):
    ix = _not16(x) >> 4 if x < 0 else x >> 4
    if ix > 15:
        exp = 1
        while ix > 31:
            ix >>= 1
            exp += 1
        ix = ix - 16 + (exp << 4)
    if x >= 0:
        ix |= 0x80
    return ix ^ 0x55


def alaw_expand(c):
    ix = c ^ 0x55
    exp = (ix & 0x7F) >> 4
    mant = ix & 0x0F
    if exp > 0:
        mant += 16
    mant = (mant << 4) + 8
    if exp > 1:
        mant <<= exp - 1
    return mant if ix > 127 else -mant


def ulaw_compress(x):
    a = (_not16(x) >> 2) + 33 if x < 0 else (x >> 2) + 33
    if a > 0x1FFF:
        a = 0x1FFF
    seg = 1
    i = a >> 6
    while i != 0:
        seg += 1
        i >>= 1
    c = ((8 - seg) << 4) | (15 - ((a >> seg) & 0x0F))
    if x >= 0:
        c |= 0x80
    return c


def ulaw_expand(c):
    sign = -1 if c < 0x80 else 1
    m = (~c) & 0xFF
    exp = (m >> 4) & 7
    mant = m & 0x0F
    step = 4 << (exp + 1)
    return sign * ((0x80 << exp) + step * mant + step // 2 - 132)


def compress(law, x):
    return alaw_compress(x) if law == 1 else ulaw_compress(x)
