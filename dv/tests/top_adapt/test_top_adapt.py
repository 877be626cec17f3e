# =============================================================================
# test_top_adapt.py
# Top-level adaptation builds against the bit-exact model
# =============================================================================

import pytest
from top_builds import FULL_SIZE, SMALL, TAIL_1024, TAIL_1024_WIDE, run


# -----------------------------------------------------------------------------
# Transfer and convergence
# -----------------------------------------------------------------------------
def test_adapt_transfer():
    run("top_adapt_transfer", "tb_adapt_transfer", SMALL, seed=5101, ADAPT_FRAMES=72)


def test_adapt_state_after_transfer():
    run("top_adapt_state", "tb_adapt_transfer", SMALL, seed=5101, ADAPT_FRAMES=72,
        STATE_FG_VALID=1)


def test_adapt_converge_short():
    run("top_adapt_converge", "tb_adapt_converge", SMALL, seed=5201, ADAPT_FRAMES=120,
        MEASURE_FRAMES=30, ERLE_TARGET=30.0)


@pytest.mark.slow
def test_adapt_converge():
    """The 0.5 s target at length. test_adapt_converge_short checks the same
    target after fewer frames."""
    run("top_adapt_converge_full", "tb_adapt_converge", SMALL, seed=5203,
        ADAPT_FRAMES=500, MEASURE_FRAMES=100, ERLE_TARGET=30.0)


# -----------------------------------------------------------------------------
# Slot handover
# -----------------------------------------------------------------------------
# The first quantum after reset lasts 64 frames and the run's quanta 16, so
# that slots change hands at frames 64, 80 and 96
def test_adapt_slots():
    run("top_adapt_slots", "tb_adapt_slots", SMALL, seed=5301, ADAPT_FRAMES=96)


# -----------------------------------------------------------------------------
# Capacity
# -----------------------------------------------------------------------------
def test_adapt_capacity_short():
    run("top_adapt_capacity", "tb_adapt_capacity", TAIL_1024, seed=5401, ADAPT_FRAMES=32)


@pytest.mark.slow
def test_adapt_capacity():
    """Cycle budgets over more frames. test_adapt_capacity_short checks the
    same budgets in CI."""
    run("top_adapt_capacity_full", "tb_adapt_capacity", TAIL_1024, seed=5402,
        ADAPT_FRAMES=96)


@pytest.mark.slow
def test_adapt_capacity_fg_charged():
    """The frames of test_adapt_capacity, each charged with the copies of its
    own BOUNDARY on the foreground as well."""
    run("top_adapt_capacity_fg", "tb_adapt_capacity", TAIL_1024, seed=5402,
        ADAPT_FRAMES=96, FG_CHARGED=1)


@pytest.mark.slow
def test_adapt_capacity_ipnlms():
    """The frames of test_adapt_capacity with every channel on IPNLMS, each
    frame charged with the copies of its own BOUNDARY."""
    run("top_adapt_capacity_ipnlms", "tb_adapt_capacity", TAIL_1024, seed=5402,
        ADAPT_FRAMES=96, FG_CHARGED=1, IPNLMS=1)


@pytest.mark.slow
def test_adapt_quantum_end_ipnlms():
    """The quantum-end frame in which every slot transfers and passes to a
    waiting channel, with every foreground valid and every channel on
    IPNLMS. Eight channels of the wide build carry calls."""
    run("top_adapt_quantum_end", "tb_adapt_quantum_end", TAIL_1024_WIDE, seed=5403,
        ADAPT_FRAMES=72, IPNLMS=1, STATE_FG_VALID=1)


@pytest.mark.slow
def test_adapt_quantum_end_nlms():
    """The same quantum end with every channel on NLMS."""
    run("top_adapt_quantum_end_nlms", "tb_adapt_quantum_end", TAIL_1024_WIDE, seed=5403,
        ADAPT_FRAMES=72, STATE_FG_VALID=1)


# -----------------------------------------------------------------------------
# Full tail with a 100 ms bulk delay
# -----------------------------------------------------------------------------
def test_adapt_long_delay_short():
    run("top_adapt_long_delay", "tb_adapt_long_delay", TAIL_1024, seed=5501,
        ADAPT_FRAMES=104)


@pytest.mark.slow
def test_adapt_long_delay():
    """Send-out and a transfer with a 100 ms bulk delay over 600 frames.
    test_adapt_long_delay_short checks send-out on the same path in CI."""
    run("top_adapt_long_delay_full", "tb_adapt_long_delay", TAIL_1024, seed=5501,
        ADAPT_FRAMES=600, EXPECT_TRANSFER=1)


# -----------------------------------------------------------------------------
# Full load at full size
# -----------------------------------------------------------------------------
@pytest.mark.slow
def test_adapt_full_load():
    """512 channels, 1,024 taps and every slot held, through the quantum end
    that hands every slot over with every foreground valid. The periods
    before it run at 320,000 cycles to shorten the run. The limit leaves 16
    periods for the wait on that quantum end."""
    run("top_adapt_full_load", "tb_adapt_full_load", FULL_SIZE, seed=5701, ADAPT_FRAMES=88,
        WARM_CYCLES=320000, STATE_FG_VALID=1)
