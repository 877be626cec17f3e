# =============================================================================
# test_top_evict.py
# Top-level build for the transfer in the eviction frame
# =============================================================================

import pytest
from top_builds import SMALL, run


def test_adapt_evict():
    run("top_adapt_evict", "tb_adapt_evict", SMALL, seed=5601, ADAPT_FRAMES=120)


@pytest.mark.xfail(strict=True, reason="known issue: in a traffic-free period ST_ERL of the "
                   "channel whose interval ended at that BOUNDARY still reads the previous "
                   "interval in the quiet part of the period, and the model's value a "
                   "period later")
def test_adapt_evict_statistics():
    run("top_adapt_evict_stats", "tb_adapt_evict", SMALL, seed=5601, ADAPT_FRAMES=120,
        ALL_STATISTICS=1)
