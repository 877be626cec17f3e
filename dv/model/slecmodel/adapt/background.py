# =============================================================================
# background.py
# Background engine, one slot-frame of NLMS or IPNLMS sweeps
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .fixed import (GAIN_MAX, POWER_MAX, STEP_MAX, lz, recip, rs, rs_array,
                    rnd16_array, sat16, sat24_array)

FRAME_SAMPLES = 8


@dataclass
class SlotState:
    power: int = 0
    step_mantissa: int = 0
    step_shift: int = 0
    gain_mantissa: int = 0
    gain_shift: int = 0

    def reset(self):
        self.step_mantissa = 0
        self.step_shift = 0
        self.gain_mantissa = 0
        self.gain_shift = 0


@dataclass
class AdaptConfig:
    mu: int = 128
    proportion: int = 0
    floor: int = 16
    tail: int = 16
    ipnlms: bool = False


@dataclass
class SweepResult:
    errors: list
    level: int
    sweeps: list = None


# -----------------------------------------------------------------------------
# Step arithmetic
# -----------------------------------------------------------------------------
def gain_factor(l1_sum, proportion, tail_blocks):
    """Returns (G_M, G_SH, ge, bL) from the L1 norm of one sweep."""
    reciprocal, exponent = recip(l1_sum + 16)
    product = (8 + proportion) * tail_blocks * reciprocal
    shrink = max(0, lz(product) - 15) if product > 0 else 0
    return product >> shrink, max(0, 8 + exponent - shrink), shrink, exponent


def weighted_power(power, weighted, proportion, gain):
    gain_mantissa, _, shrink, exponent = gain
    q_shrink = max(0, lz(weighted) - 15) if weighted > 0 else 0
    term = gain_mantissa * (weighted >> q_shrink)
    scale = 1 + shrink + q_shrink - exponent
    term = term << scale if scale >= 0 else term >> -scale
    return min(POWER_MAX, (((8 - proportion) * power) >> 4) + term)


def step(error, norm, mu, floor):
    """Returns (S_M, S_SH) for one error and normalizing power."""
    divisor = max(norm, max(floor, 1) << 16)
    reciprocal, exponent = recip(divisor)
    magnitude = abs(mu * error)
    if magnitude == 0:
        return 0, 0
    lead = lz(magnitude)
    if lead <= 15:
        normalized = magnitude << (15 - lead)
    else:
        normalized = magnitude >> (lead - 15)
    product = normalized * reciprocal
    if product >= 1 << 31:
        mantissa, shift = product >> 17, exponent - lead - 1
    else:
        mantissa, shift = product >> 16, exponent - lead
    if shift < 0:
        mantissa, shift = STEP_MAX, 0
    return (-mantissa if error < 0 else mantissa), shift


# -----------------------------------------------------------------------------
# Slot-frame
# -----------------------------------------------------------------------------
def run_slot(state, coefficients, window, send_in, config, reset, keep_sweeps=False,
             power_sweep=False, lost_words=()):
    """Eight sweeps over one slot.

    coefficients is the slot's Q1.23 model (int64, updated in place), window
    holds x(8p - L) to x(8p + 7) and send_in holds z(8p) to z(8p + 7). With
    keep_sweeps the result also holds the written model after every sweep.
    power_sweep recomputes P as a reset does but keeps the pending step and
    gain, as after an uncorrectable history word in the previous frame.
    lost_words holds (sweep, word) pairs whose read was uncorrectable, so the
    16 taps of that word enter the sweep as zero.
    """
    tail = config.tail * 64
    assert len(window) == tail + FRAME_SAMPLES
    model = coefficients[:tail]
    reverse = np.asarray(window, dtype=np.int64)[::-1]
    squares = [int(v) * int(v) for v in window]
    ipnlms = config.ipnlms
    proportion = config.proportion

    if reset:
        state.reset()
    fresh_power = reset or power_sweep
    if fresh_power:
        state.power = sum(squares[1:tail + 1])

    errors = []
    sweeps = [] if keep_sweeps else None
    for k in range(FRAME_SAMPLES):
        current = reverse[7 - k:7 - k + tail]
        previous = reverse[8 - k:8 - k + tail]
        for sweep, word in lost_words:
            if sweep == k:
                model[16 * word:16 * word + 16] = 0

        # Pending update
        if state.step_mantissa:
            product = state.step_mantissa * previous
            if ipnlms:
                rounded = rnd16_array(model)
                gain = np.minimum(GAIN_MAX, (state.gain_mantissa * np.abs(rounded))
                                  >> state.gain_shift)
                gain = np.minimum(GAIN_MAX, 4 * (8 - proportion) + gain)
                delta = rs_array(rs_array(product, 15) * gain, state.step_shift - 9)
            else:
                delta = rs_array(product, state.step_shift)
            model[:] = sat24_array(model + delta)
        if keep_sweeps:
            sweeps.append([int(v) for v in model])

        # Filter, errors and norms
        rounded = rnd16_array(model)
        acc = int(np.dot(rounded, current))
        errors.append(sat16(int(send_in[k]) - sat16((acc + (1 << 14)) >> 15)))

        # The step uses the error of the full Q1.23 model. An error formed
        # from the Q1.15 product holds the background near the rounding step.
        residual = int(np.dot(model - (rounded << 8), current))
        fine = acc + ((residual + (1 << 22)) >> 8)
        error = sat16(int(send_in[k]) - sat16(fine >> 15))
        l1_sum = int(np.abs(rounded).sum())
        gain = gain_factor(l1_sum, proportion, config.tail)
        state.gain_mantissa, state.gain_shift = gain[0], gain[1]

        # Input power
        if not (fresh_power and k == 0):
            state.power += squares[tail + k] - squares[k]

        # Step of this sample
        if ipnlms:
            magnitude = np.abs(current)
            weighted = int(((((np.abs(rounded * current) + (1 << 14)) >> 15))
                            * magnitude).sum())
            norm = weighted_power(state.power, weighted, proportion, gain)
        else:
            norm = state.power
        state.step_mantissa, state.step_shift = step(error, norm, config.mu,
                                                     config.floor)

    return SweepResult(errors, sum(abs(e) for e in errors), sweeps)
