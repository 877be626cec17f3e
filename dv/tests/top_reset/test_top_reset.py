# =============================================================================
# test_top_reset.py
# Top-level reset builds and their cocotb suites
# =============================================================================

import pytest
import top_builds

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# The reset tests share the builds of the top-level suites: the default build
# with the invariant test's forceable signals, and the reduced build at 16
# channels.
BUILDS = [pytest.param("default", top_builds.FORCED, 5101, id="default"),
          pytest.param("reduced", top_builds.WIDE_REDUCED, 5102, id="reduced")]

# -----------------------------------------------------------------------------
# Suites
# -----------------------------------------------------------------------------
# Each case checks every cycle that section 8 of the interface specification
# names, together with register values, model agreement and the first
# accesses after reset.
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
    top_builds.run(f"top_reset_{case[5:]}_{name}", module, parameters, seed, testcase=case,
                   RESET_TIMING=1)


# A one-cycle pulse after a transfer, on the forced build with adaptation in
# the model
def test_reset_pulse_foreground():
    top_builds.run("top_reset_pulse_foreground", "tb_reset_foreground", top_builds.FORCED,
                   seed=5103)
