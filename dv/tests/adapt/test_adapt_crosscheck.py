# =============================================================================
# test_adapt_crosscheck.py
# Background sweeps against the unit-testbench model on random inputs
# =============================================================================

import bg as unit_bg
import numpy as np
import pytest
from adapt.background import AdaptConfig, SlotState, run_slot


def random_case(rng, tail_blocks):
    taps = 64 * tail_blocks
    level = float(rng.choice([2.0, 300.0, 3000.0, 20000.0]))
    config = dict(mu=int(rng.integers(1, 256)), proportion=int(rng.integers(-8, 8)),
                  floor=int(rng.integers(0, 64)), tail=tail_blocks,
                  ipnlms=bool(rng.integers(0, 2)))
    samples = np.clip(np.round(rng.standard_normal(taps + 8 * 6) * level),
                      -32768, 32767).astype(np.int64)
    return taps, level, config, samples


@pytest.mark.parametrize("seed", range(6))
def test_background_matches_unit_model(seed):
    rng = np.random.default_rng(600 + seed)
    tail_blocks = 1
    taps, level, config, samples = random_case(rng, tail_blocks)
    path = rng.standard_normal(taps) * 0.05
    echo = np.clip(np.round(np.convolve(samples, path)[:len(samples)]), -32768, 32767)

    mine_state, theirs_state = SlotState(), unit_bg.SlotState()
    mine_coef = np.zeros(taps, dtype=np.int64)
    theirs_coef = [0] * taps
    theirs_config = unit_bg.ChannelConfig(mu=config["mu"], a=config["proportion"],
                                          floor=config["floor"], tail=tail_blocks,
                                          ipnlms=config["ipnlms"])
    mismatches = []
    for frame in range(6):
        start = 8 * frame
        window = samples[start:start + taps + 8]
        z = [int(v) for v in echo[start + taps:start + taps + 8]]
        reset = frame == 0 or rng.random() < 0.15
        mine = run_slot(mine_state, mine_coef, window, z, AdaptConfig(**config), reset)

        def x(offset, base=start + taps):
            return int(samples[base + offset])
        errors, level_sum, _ = unit_bg.run_frame(theirs_state, theirs_config, theirs_coef,
                                                 x, z, reset)
        if (mine.errors != list(errors) or mine.level != level_sum
                or list(mine_coef) != list(theirs_coef)
                or (mine_state.power, mine_state.step_mantissa, mine_state.step_shift)
                != (theirs_state.power, theirs_state.step_m, theirs_state.step_sh)):
            mismatches.append((frame, reset, mine.errors, list(errors)))
            break
    print(f"\nconfig {config}, level {level}: {len(mismatches)} mismatching frames")
    assert not mismatches, f"first mismatch {mismatches[0]}"
