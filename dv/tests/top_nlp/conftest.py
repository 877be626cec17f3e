# =============================================================================
# conftest.py
# Import paths and the slow marker of the NLP tests
# =============================================================================

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
for folder in (HERE, HERE.parent / "top_near", HERE.parent / "top_adapt", DV, DV / "model",
               DV / "common", DV / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long target run, left out of CI")


# Slow runs are deselected unless a marker expression is given or SLEC_SLOW=1,
# so the plain CI command leaves them out.
def pytest_collection_modifyitems(config, items):
    if config.getoption("markexpr") or os.environ.get("SLEC_SLOW") == "1":
        return
    keep, drop = [], []
    for entry in items:
        in_here = HERE in Path(str(entry.fspath)).resolve().parents
        (drop if in_here and entry.get_closest_marker("slow") else keep).append(entry)
    if drop:
        config.hook.pytest_deselected(items=drop)
        items[:] = keep
