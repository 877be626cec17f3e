# =============================================================================
# test_top_adapt.py
# Top-level adaptation builds against the bit-exact model
# =============================================================================

import pytest
import runner

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
SHORT = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_SLOTS=4, NUM_GROUPS=8, FRAME_INIT=4096,
             QUANTUM_INIT=8)
CONVERGE = dict(SHORT, FRAME_INIT=2048)
SLOTS = dict(SHORT, QUANTUM_INIT=16)
CAPACITY = dict(NUM_CHANNELS=8, NUM_TAPS=1024, NUM_SLOTS=4, NUM_GROUPS=8, FRAME_INIT=8192,
                QUANTUM_INIT=16)
LONG = dict(CAPACITY, FRAME_INIT=4096)


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


def run(name, module, parameters, seed, **settings):
    environment = {key: str(value) for key, value in settings.items()}
    runner.run(name, "slec_top", sources(), [module], parameters=parameters, seed=seed,
               extra_env=environment)


# -----------------------------------------------------------------------------
# Transfer and convergence
# -----------------------------------------------------------------------------
def test_adapt_transfer():
    run("top_adapt_transfer", "tb_adapt_transfer", CONVERGE, seed=5101, ADAPT_FRAMES=72)


def test_adapt_state_after_transfer():
    run("top_adapt_state", "tb_adapt_transfer", CONVERGE, seed=5101, ADAPT_FRAMES=72,
        STATE_FG_VALID=1)


def test_adapt_converge_short():
    run("top_adapt_converge", "tb_adapt_converge", CONVERGE, seed=5201, ADAPT_FRAMES=120,
        MEASURE_FRAMES=30, ERLE_TARGET=30.0)


@pytest.mark.slow
def test_adapt_converge():
    run("top_adapt_converge_full", "tb_adapt_converge", CONVERGE, seed=5203,
        ADAPT_FRAMES=500, MEASURE_FRAMES=100, ERLE_TARGET=30.0)


# -----------------------------------------------------------------------------
# Slot handover
# -----------------------------------------------------------------------------
def test_adapt_slots():
    run("top_adapt_slots", "tb_adapt_slots", SLOTS, seed=5301, ADAPT_FRAMES=48)


# -----------------------------------------------------------------------------
# Capacity
# -----------------------------------------------------------------------------
def test_adapt_capacity_short():
    run("top_adapt_capacity", "tb_adapt_capacity", CAPACITY, seed=5401, ADAPT_FRAMES=32)


@pytest.mark.slow
def test_adapt_capacity():
    run("top_adapt_capacity_full", "tb_adapt_capacity", CAPACITY, seed=5402,
        ADAPT_FRAMES=96)


# -----------------------------------------------------------------------------
# Full tail with a 100 ms bulk delay
# -----------------------------------------------------------------------------
def test_adapt_long_delay_short():
    run("top_adapt_long_delay", "tb_adapt_long_delay", LONG, seed=5501,
        ADAPT_FRAMES=104)


@pytest.mark.slow
def test_adapt_long_delay():
    run("top_adapt_long_delay_full", "tb_adapt_long_delay", LONG, seed=5501,
        ADAPT_FRAMES=600, EXPECT_TRANSFER=1)
