# =============================================================================
# top_builds.py
# Parameter sets shared by the top-level tests
# =============================================================================

import runner

ROOT = runner.ROOT

# -----------------------------------------------------------------------------
# Parameter sets
# -----------------------------------------------------------------------------
# A Verilator build of slec_top takes minutes, and any parameter, the frame
# and quantum reset values included, changes most of its C++. Top-level tests
# therefore pick one of these sets rather than a set of their own.
#
# The transfer rule refuses to enable a channel whose span (D + 1) x M / 8
# exceeds QUANTUM. A quantum of 64 frames takes the reset CH_XFER. The
# 256-tap and 1,024-tap sets keep quanta of 16 frames for their runs with
# MSEL 0 and D 1, and their tests with longer spans raise QUANTUM first.
SMALL = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_SLOTS=4, NUM_GROUPS=8, FRAME_INIT=2048,
             QUANTUM_INIT=64)
SMALL_REDUCED = dict(SMALL, TONE_EN=0, CNG_EN=0, IPNLMS_EN=0)
TAIL_256 = dict(SMALL, NUM_TAPS=256, FRAME_INIT=4096, QUANTUM_INIT=16)
TAIL_1024 = dict(SMALL, NUM_TAPS=1024, FRAME_INIT=8192, QUANTUM_INIT=16)

# Interval ends are staggered by channel number modulo 8, so four slot holders
# can end an interval in one BOUNDARY only with at least 25 channels. The
# capacity run of that quantum end enables 8 of these 32.
TAIL_1024_WIDE = dict(TAIL_1024, NUM_CHANNELS=32)

# The full-load run at full size and the 1 ms period. The quantum is the
# span of its channels, MSEL 0 and D 1, and so the shortest the rule allows.
FULL_SIZE = dict(NUM_CHANNELS=512, NUM_TAPS=1024, NUM_SLOTS=256, NUM_GROUPS=8,
                 FRAME_INIT=450000, QUANTUM_INIT=16)

# The SMALL build also carries the forceable signals of the invariant test,
# which forces faults into it, so that the top-level and reset tests share it.
# Forcing is inert until a test forces a signal.
FORCED = SMALL
FORCEABLE = ROOT / "dv" / "tests" / "invariants" / "forceable.vlt"

# Signals the testbenches reach below the top level
PUBLIC = ROOT / "dv" / "common" / "top_public.vlt"

# The reduced build at 16 channels, so that one period of send-out outgrows
# the egress FIFO when the overrun tests stall it
WIDE_REDUCED = dict(NUM_CHANNELS=16, NUM_TAPS=128, NUM_GROUPS=4, TONE_EN=0, CNG_EN=0,
                    IPNLMS_EN=0, FRAME_INIT=6144, QUANTUM_INIT=64)


def sources(parameters=None):
    checkers = sorted((ROOT / "dv" / "checkers").glob("*.sv"))
    files = runner.read_filelist(ROOT / "rtl" / "slec.f") + checkers + [PUBLIC]
    return files + [FORCEABLE] if parameters == SMALL else files


def run(name, modules, parameters, seed, testcase=None, **settings):
    """Run testbench modules on the build of one parameter set. The settings
    reach the testbench as environment variables."""
    environment = {key: str(value) for key, value in settings.items()}
    modules = [modules] if isinstance(modules, str) else list(modules)
    runner.run(name, "slec_top", sources(parameters), modules, parameters=parameters, seed=seed,
               extra_env=environment, testcase=testcase)
