# =============================================================================
# conftest.py
# Slow marker and start order of the test suite
# =============================================================================

import os
from pathlib import Path

# The first test of every top-level build comes early, one build apart, so
# that each worker compiles its own model while the other runs and neither
# waits on a build in progress. Longer runs follow, then the other top-level
# tests, ahead of the unit tests.
FIRST = (
    "test_top_tone.py::test_tone_default_build",
    "test_top_tone.py::test_tone_reduced_build",
    "test_top_near.py::test_near_talk_short[0]",
    "test_top_adapt.py::test_adapt_long_delay_short",
    "test_top.py::test_top_default",
    "test_top_nlp.py::test_nlp_noise[default-parameters0]",
    "test_top_nlp.py::test_nlp_noise[reduced-parameters1]",
    "test_top.py::test_top_reduced",
    "test_top_near.py::test_near_talk_short[1]",
    "test_top_near.py::test_near_reset[test_new_call_while_declared]",
    "test_top_adapt.py::test_adapt_capacity_short",
    "test_invariants.py::test_invariants",
)


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long target run, left out of CI")


def rank(item):
    for index, name in enumerate(FIRST):
        if item.nodeid.endswith(name):
            return index
    if Path(str(item.fspath)).parent.name.startswith("top"):
        return len(FIRST)
    return len(FIRST) + 1


# Slow runs are deselected unless a marker expression is given or SLEC_SLOW=1,
# so the plain CI command leaves them out.
def pytest_collection_modifyitems(config, items):
    if not (config.getoption("markexpr") or os.environ.get("SLEC_SLOW") == "1"):
        slow = [item for item in items if item.get_closest_marker("slow")]
        if slow:
            config.hook.pytest_deselected(items=slow)
            items[:] = [item for item in items if not item.get_closest_marker("slow")]
    items.sort(key=rank)
