# =============================================================================
# conftest.py
# Slow marker and start order of the test suite
# =============================================================================

import os
from pathlib import Path

# Longest runs start first, and tests that share a model are kept apart, so
# that two workers end together and neither waits on the other's build. Other
# top-level tests follow them, ahead of the unit tests.
FIRST = (
    "test_top.py::test_top_default",
    "test_top.py::test_top_reduced",
    "test_top_adapt.py::test_adapt_long_delay_short",
    "test_top_adapt.py::test_adapt_converge_short",
    "test_top_tone.py::test_tone_default_build",
    "test_top_tone.py::test_tone_reduced_build",
    "test_top_adapt.py::test_adapt_capacity_short",
    "test_top_adapt.py::test_adapt_slots",
    "test_invariants.py::test_invariants",
    "test_top_adapt.py::test_adapt_transfer",
    "test_top_adapt.py::test_adapt_state_after_transfer",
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
