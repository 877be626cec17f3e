# =============================================================================
# test_top_reset.py
# Top-level reset builds and their cocotb suites
# =============================================================================

import pytest
import runner

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
DEFAULT = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_GROUPS=8, FRAME_INIT=4096, QUANTUM_INIT=4)
REDUCED = dict(NUM_CHANNELS=16, NUM_TAPS=128, NUM_GROUPS=4, TONE_EN=0, CNG_EN=0,
               IPNLMS_EN=0, FRAME_INIT=6144, QUANTUM_INIT=2)
BUILDS = [pytest.param("default", DEFAULT, 5101, id="default"),
          pytest.param("reduced", REDUCED, 5102, id="reduced")]
MODULES = ["tb_reset_entry", "tb_reset_release"]


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


# -----------------------------------------------------------------------------
# Suites
# -----------------------------------------------------------------------------
# The timing run checks every cycle that section 8 of the interface
# specification names, one cocotb test at a time. The function run repeats
# the same stimulus with those checks only logged, so that register values,
# model agreement and the first accesses are judged apart from the timing.
CASES = [
    ("tb_reset_entry", "test_entry_outputs"),
    ("tb_reset_entry", "test_entry_beats"),
    ("tb_reset_entry", "test_entry_random_points"),
    ("tb_reset_release", "test_first_accesses"),
    ("tb_reset_release", "test_release_idle_ports"),
]


@pytest.mark.reset_timing
@pytest.mark.parametrize("module, case", CASES, ids=[case for _, case in CASES])
@pytest.mark.parametrize("name, parameters, seed", BUILDS)
def test_reset_timing(name, parameters, seed, module, case):
    runner.run(f"top_reset_{case[5:]}_{name}", "slec_top", sources(), [module],
               parameters=parameters, seed=seed, testcase=case,
               extra_env={"RESET_TIMING": "1"})


@pytest.mark.parametrize("name, parameters, seed", BUILDS)
def test_reset_function(name, parameters, seed):
    runner.run(f"top_reset_function_{name}", "slec_top", sources(), MODULES,
               parameters=parameters, seed=seed, extra_env={"RESET_TIMING": "0"})
