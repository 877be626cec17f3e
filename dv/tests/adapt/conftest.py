# =============================================================================
# conftest.py
# Import paths of the adaptation tests
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parents[1], HERE.parents[1] / "model", HERE.parents[1] / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
