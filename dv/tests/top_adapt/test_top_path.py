# =============================================================================
# test_top_path.py
# Path change on a channel evicted and granted again
# =============================================================================

from top_builds import SMALL, run


def test_adapt_path_change_regrant_later():
    run("top_adapt_path_regrant", "tb_adapt_path", SMALL, seed=5701, CONVERGE_FRAMES=130,
        AFTER_FRAMES=60)
