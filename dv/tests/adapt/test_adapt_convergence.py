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
RANDOM_SWEEPS = tuple((seed, 1024, (None,) * 8) for seed in (101, 102, 103, 104))

OWN_TRANSFERS = ("known issue: on its own decisions the double-precision model moves a "
                 "transfer by one interval where the interval sums lie within about "
                 "1.4 % of the theta threshold, and the frozen foregrounds then differ "
                 "by up to 2.0 dB while the backgrounds agree within 0.1 dB")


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
        own, model = run_double(run, taps, FRAMES, measures[channel], channel=channel)
        double, _ = run_double(run, taps, FRAMES, measures[channel], channel=channel,
                               schedule=frozenset(run.transfers))
        rows.append(dict(delay=run.path.delay, erl=run.path.erl_db, fixed=fixed[channel],
                         double=double, own=own, transfers=run.transfers,
                         own_transfers=model.transfers,
                         fixed_bg=model_erle(run.background, measures[channel]),
                         double_bg=model_erle(run.double_background, measures[channel])))
    print(f"\n{'delay':>6} {'ERL':>6} {'FG fixed':>9} {'FG double':>10} {'own':>7}"
          f" {'BG fixed':>9} {'BG double':>10} {'xfers':>7} {'last':>10}")
    for row in rows:
        last = row["transfers"][-1] if row["transfers"] else None
        own_last = row["own_transfers"][-1] if row["own_transfers"] else None
        print(f"{row['delay']:6d} {row['erl']:6.1f} {row['fixed']:9.2f} {row['double']:10.2f}"
              f" {row['own']:7.2f} {row['fixed_bg']:9.2f} {row['double_bg']:10.2f}"
              f" {len(row['transfers']):3d}/{len(row['own_transfers']):<3d}"
              f" {last!s:>4}/{own_last!s:<5}")
    return rows


def check_target(rows):
    for row in rows:
        assert row["fixed"] >= TARGET_ERLE_DB, f"delay {row['delay']}: {row['fixed']:.2f} dB"


# The double-precision foreground is taken at the frames where the bit-exact
# model transferred, so that both are copies of their backgrounds at the same
# instant. On its own decisions a transfer moves by an interval wherever the
# interval sums lie within their rounding difference of the theta threshold.
def check_double(rows, key):
    pairs = {"foreground": ("fixed", "double"), "background": ("fixed_bg", "double_bg"),
             "own": ("fixed", "own")}
    fixed, double = pairs[key]
    for row in rows:
        difference = row[fixed] - row[double]
        assert abs(difference) <= DOUBLE_MARGIN_DB, \
            f"delay {row['delay']}: {row[fixed]:.2f} dB against {row[double]:.2f} dB"


def print_spread(rows):
    for key, label in (("double", "same transfer frames"), ("own", "own transfers")):
        difference = np.array([row["fixed"] - row[key] for row in rows])
        print(f"FG fixed - double, {label}: median {np.median(difference):+.2f} dB,"
              f" range {difference.min():+.2f} to {difference.max():+.2f} dB,"
              f" {np.sum(np.abs(difference) > DOUBLE_MARGIN_DB)} of {len(rows)} paths"
              f" beyond {DOUBLE_MARGIN_DB} dB")


# -----------------------------------------------------------------------------
# Full tail, 100 ms and a random delay (CI)
# -----------------------------------------------------------------------------
def test_convergence_full_tail():
    check_target(converge(*SHORT_SWEEP))


def test_convergence_full_tail_foreground_double():
    check_double(converge(*SHORT_SWEEP), "foreground")


def test_convergence_full_tail_background_double():
    check_double(converge(*SHORT_SWEEP), "background")


# -----------------------------------------------------------------------------
# Full tail, eight paths up to 100 ms
# -----------------------------------------------------------------------------
@pytest.mark.slow
def test_convergence_full_tail_sweep():
    check_target(converge(*FULL_SWEEP))


@pytest.mark.slow
def test_convergence_full_tail_sweep_foreground_double():
    check_double(converge(*FULL_SWEEP), "foreground")


@pytest.mark.slow
def test_convergence_full_tail_sweep_background_double():
    check_double(converge(*FULL_SWEEP), "background")


# -----------------------------------------------------------------------------
# Full tail, 32 random paths
# -----------------------------------------------------------------------------
def random_rows():
    return [row for sweep in RANDOM_SWEEPS for row in converge(*sweep)]


@pytest.mark.slow
def test_convergence_random_paths():
    rows = random_rows()
    print_spread(rows)
    check_target(rows)
    check_double(rows, "foreground")
    check_double(rows, "background")


@pytest.mark.slow
@pytest.mark.xfail(reason=OWN_TRANSFERS, strict=False)
def test_convergence_random_paths_own_transfers():
    rows = [row for sweep in (SHORT_SWEEP, FULL_SWEEP) for row in converge(*sweep)]
    rows += random_rows()
    print_spread(rows)
    check_double(rows, "own")


# -----------------------------------------------------------------------------
# 256 taps, paths inside the tail
# -----------------------------------------------------------------------------
def test_convergence_256_taps():
    rows = converge(*REDUCED_SWEEP)
    check_target(rows)
    check_double(rows, "background")
