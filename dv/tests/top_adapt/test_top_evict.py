# =============================================================================
# test_top_evict.py
# Top-level build for the transfer in the eviction frame
# =============================================================================

from top_builds import SMALL, run


def test_adapt_evict():
    run("top_adapt_evict", "tb_adapt_evict", SMALL, seed=5601, ADAPT_FRAMES=120)


def test_adapt_evict_statistics():
    run("top_adapt_evict_stats", "tb_adapt_evict", SMALL, seed=5601, ADAPT_FRAMES=120,
        ALL_STATISTICS=1)
