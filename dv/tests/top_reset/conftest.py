# =============================================================================
# conftest.py
# Import paths of the top-level reset tests
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
for folder in (HERE, HERE.parent / "top_adapt", DV, DV / "model", DV / "common", DV / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


def pytest_configure(config):
    config.addinivalue_line("markers", "reset_timing: checks the cycle timing of reset "
                            "entry and release")
