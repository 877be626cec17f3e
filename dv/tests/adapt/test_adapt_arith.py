# =============================================================================
# test_adapt_arith.py
# Reciprocal, logarithm and step against exact arithmetic
# =============================================================================

import math

import numpy as np
from slecmodel.adapt.background import step
from slecmodel.adapt.fixed import log2_q8, recip


def test_reciprocal_within_two_units():
    rng = np.random.default_rng(11)
    values = [1, 2, 3, 255, 256, 32767, 32768, 32769, 65535, (1 << 48) - 1]
    values += [int(v) for v in rng.integers(1, 1 << 48, 20000, dtype=np.int64)]
    values += [int(v) for v in rng.integers(1, 1 << 20, 20000)]
    worst = 0.0
    for value in values:
        result, exponent = recip(value)
        exact = 2.0 ** (16 + exponent) / value
        if exact >= 65535:
            assert result == 65535
            continue
        worst = max(worst, abs(result - exact))
    print(f"reciprocal worst error {worst:.3f} units")
    assert worst < 2.0


def test_logarithm_within_tenth_of_db():
    rng = np.random.default_rng(12)
    values = list(range(1, 5000)) + [int(v) for v in rng.integers(1, 1 << 28, 20000)]
    worst = max(abs(log2_q8(v) / 256.0 - math.log2(v)) for v in values)
    print(f"log2 worst error {worst:.4f}")
    assert worst < 0.02


def test_step_scale():
    rng = np.random.default_rng(13)
    for _ in range(5000):
        error = int(rng.integers(-32768, 32768))
        mu = int(rng.integers(1, 256))
        norm = int(rng.integers(1, 1 << 40))
        floor = int(rng.integers(0, 65536))
        mantissa, shift = step(error, norm, mu, floor)
        divisor = max(norm, max(floor, 1) << 16)
        exact = mu / 256.0 * error * 2.0 ** 23 / divisor
        value = mantissa * 2.0 ** -shift
        if error == 0:
            assert (mantissa, shift) == (0, 0)
        elif abs(exact) >= 32767:
            assert abs(mantissa) == 32767 and shift == 0
        else:
            assert abs(value - exact) <= abs(exact) * 2.0 ** -12 + 2.0 ** -shift
