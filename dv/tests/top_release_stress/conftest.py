# =============================================================================
# conftest.py
# Import paths of the release stress test
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
for folder in (HERE, HERE.parent / "top_quantum_rule", HERE.parent / "top_adapt", DV,
               DV / "model", DV / "common", DV / "tb"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
