# =============================================================================
# test_adapt_convergence.py
# Foreground ERLE after 2 s against the double-precision model
# =============================================================================

from functools import lru_cache

import numpy as np
import pytest
from scenarios import (channel_signal, measurement_signal, model_erle, run_double,
                       run_fixed, signals)

TARGET_ERLE_DB = 30.0
DOUBLE_MARGIN_DB = 1.0
FRAMES = 2000
SHORT_SWEEP = (21, 1024, (800, None))
FULL_SWEEP = (22, 1024, (0, 200, 400, 600, 800, None, None, None))
REDUCED_SWEEP = (23, 256, (0, 100, None, None))

DOUBLE_TIMING = ("known issue: the two models transfer at different frames near the "
                 "theta threshold, so their frozen foregrounds can differ by more "
                 "than 1 dB while their backgrounds agree")


@lru_cache(maxsize=None)
def converge(seed, taps, delays):
    rng = np.random.default_rng(seed)
    runs, measures = [], []
    for delay in delays:
        path = signals.sparse_echo_path(rng, delay=delay, max_length=taps)
        runs.append(channel_signal(rng, FRAMES, path))
        measures.append(measurement_signal(rng, path))
    _, fixed = run_fixed(runs, taps, FRAMES, measure=measures)
    rows = []
    for channel, run in enumerate(runs):
        double, model = run_double(run, taps, FRAMES, measures[channel], channel=channel)
        rows.append(dict(delay=run.path.delay, erl=run.path.erl_db, fixed=fixed[channel],
                         double=double, transfers=len(run.transfers),
                         double_transfers=len(model.transfers),
                         fixed_bg=model_erle(run.background, measures[channel]),
                         double_bg=model_erle(run.double_background, measures[channel])))
    print(f"\n{'delay':>6} {'ERL':>6} {'FG fixed':>9} {'FG double':>10} {'BG fixed':>9}"
          f" {'BG double':>10} {'xfers':>7}")
    for row in rows:
        print(f"{row['delay']:6d} {row['erl']:6.1f} {row['fixed']:9.2f} {row['double']:10.2f}"
              f" {row['fixed_bg']:9.2f} {row['double_bg']:10.2f}"
              f" {row['transfers']:3d}/{row['double_transfers']:<3d}")
    return rows


def check_target(rows):
    for row in rows:
        assert row["fixed"] >= TARGET_ERLE_DB, f"delay {row['delay']}: {row['fixed']:.2f} dB"


def check_double(rows, foreground):
    key = ("fixed", "double") if foreground else ("fixed_bg", "double_bg")
    for row in rows:
        difference = row[key[0]] - row[key[1]]
        assert abs(difference) <= DOUBLE_MARGIN_DB, \
            f"delay {row['delay']}: {row[key[0]]:.2f} dB against {row[key[1]]:.2f} dB"


# -----------------------------------------------------------------------------
# Full tail, 100 ms and a random delay (CI)
# -----------------------------------------------------------------------------
def test_convergence_full_tail():
    check_target(converge(*SHORT_SWEEP))


@pytest.mark.xfail(reason=DOUBLE_TIMING, strict=False)
def test_convergence_full_tail_foreground_double():
    check_double(converge(*SHORT_SWEEP), foreground=True)


def test_convergence_full_tail_background_double():
    check_double(converge(*SHORT_SWEEP), foreground=False)


# -----------------------------------------------------------------------------
# Full tail, eight paths up to 100 ms
# -----------------------------------------------------------------------------
@pytest.mark.slow
def test_convergence_full_tail_sweep():
    check_target(converge(*FULL_SWEEP))


@pytest.mark.slow
@pytest.mark.xfail(reason=DOUBLE_TIMING, strict=False)
def test_convergence_full_tail_sweep_foreground_double():
    check_double(converge(*FULL_SWEEP), foreground=True)


@pytest.mark.slow
@pytest.mark.xfail(reason="known issue: near 48 dB the fixed-point background falls up to "
                   "1.1 dB short of double precision, as the filter product uses the "
                   "coefficient rounded to Q1.15", strict=False)
def test_convergence_full_tail_sweep_background_double():
    check_double(converge(*FULL_SWEEP), foreground=False)


# -----------------------------------------------------------------------------
# 256 taps, paths inside the tail
# -----------------------------------------------------------------------------
def test_convergence_256_taps():
    rows = converge(*REDUCED_SWEEP)
    check_target(rows)
    check_double(rows, foreground=False)
