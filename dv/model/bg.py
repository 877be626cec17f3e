# =============================================================================
# bg.py
# Bit-exact model of the background engine
# =============================================================================

from dataclasses import dataclass

FRAME = 8
P_MAX = (1 << 48) - 1


def sat(v, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, v))


def rs(v, s):
    if s > 0:
        return (v + (1 << (s - 1))) >> s
    return v << -s


def rnd16(h):
    return sat((h + 128) >> 8, 16)


def lz(v):
    return v.bit_length() - 1


TABLE = [((1 << 32) // (32896 + 256 * j) + 1) >> 1 for j in range(128)]


def recip(x):
    assert 1 <= x < (1 << 48)
    b = lz(x)
    m = x >> (b - 15) if b >= 15 else x << (15 - b)
    r0 = TABLE[(m >> 8) & 127]
    t = (1 << 31) - m * r0
    r1 = r0 + ((r0 * (t >> 9)) >> 22)
    return min(r1, 65535), b


@dataclass
class SlotState:
    power: int = 0
    step_m: int = 0
    step_sh: int = 0
    gain_m: int = 0
    gain_sh: int = 0


@dataclass
class ChannelConfig:
    mu: int = 128
    a: int = 0
    floor: int = 16
    tail: int = 16
    ipnlms: bool = False


# -----------------------------------------------------------------------------
# Per-sweep helpers
# -----------------------------------------------------------------------------
def gain_factor(l1, cfg):
    rl, bl = recip(l1 + 16)
    g1 = (8 + cfg.a) * cfg.tail * rl
    ge = max(0, lz(g1) - 15) if g1 else 0
    return g1 >> ge, max(0, 8 + bl - ge), ge, bl


def norm_power(power, q, cfg, gain_m, ge, bl):
    qe = max(0, lz(q) - 15) if q else 0
    shift = 1 + ge + qe - bl
    prod = gain_m * (q >> qe)
    c1q = prod << shift if shift >= 0 else prod >> -shift
    return min(P_MAX, (((8 - cfg.a) * power) >> 4) + c1q)


def step(e_b, norm, cfg):
    divisor = max(norm, max(cfg.floor, 1) << 16)
    r, b = recip(divisor)
    a = abs(cfg.mu * e_b)
    if a == 0:
        return 0, 0
    c = lz(a)
    em = a << (15 - c) if c <= 15 else a >> (c - 15)
    pr = em * r
    if pr >= (1 << 31):
        mag, sh = pr >> 17, b - c - 1
    else:
        mag, sh = pr >> 16, b - c
    if sh < 0:
        mag, sh = 32767, 0
    return (mag if e_b > 0 else -mag), sh


# -----------------------------------------------------------------------------
# One slot for one period
# -----------------------------------------------------------------------------
def run_frame(state, cfg, coef, x, z, reset, ipnlms_en=True):
    """Adapt one slot for one period.

    coef: the tail's L coefficients in Q1.23, updated in place.
    x: function of the offset j (x(8p + j)), valid for -L <= j <= 7.
    z: the eight send-in samples.
    Returns (e_b list, level, writes), where writes holds the coefficient
    list after each sweep in order.
    """
    length = 64 * cfg.tail
    assert len(coef) == length
    ipnlms = cfg.ipnlms and ipnlms_en
    if reset:
        state.step_m = state.step_sh = 0
        state.gain_m = state.gain_sh = 0
        state.power = sum(x(-i) ** 2 for i in range(length))
    e_list = []
    writes = []
    for k in range(FRAME):
        if not (reset and k == 0):
            state.power += x(k) ** 2 - x(k - length) ** 2
        acc = l1 = q = 0
        for i in range(length):
            u = x(k - 1 - i)
            f = x(k - i)
            h = coef[i]
            p1 = state.step_m * u
            if ipnlms:
                g1 = min(65535, (state.gain_m * abs(rnd16(h))) >> state.gain_sh)
                g = min(65535, 4 * (8 - cfg.a) + g1)
                d = rs(rs(p1, 15) * g, state.step_sh - 9)
            else:
                d = rs(p1, state.step_sh)
            h = sat(h + d, 24)
            coef[i] = h
            hr = rnd16(h)
            acc += hr * f
            l1 += abs(hr)
            q += ((abs(hr * f) + (1 << 14)) >> 15) * abs(f)
        writes.append(list(coef))
        y_b = sat((acc + (1 << 14)) >> 15, 16)
        e_b = sat(z[k] - y_b, 16)
        e_list.append(e_b)
        if ipnlms_en:
            gain_m, gain_sh, ge, bl = gain_factor(l1, cfg)
        if ipnlms:
            norm = norm_power(state.power, q, cfg, gain_m, ge, bl)
        else:
            norm = state.power
        state.step_m, state.step_sh = step(e_b, norm, cfg)
        if ipnlms_en:
            state.gain_m, state.gain_sh = gain_m, gain_sh
    return e_list, sum(abs(e) for e in e_list), writes
