# =============================================================================
# test_top_disable.py
# Disabled channels against the block model
# =============================================================================

from top_builds import SMALL, TAIL_256, run


def test_adapt_disable_while_holding():
    run("top_adapt_disable", "tb_adapt_disable", SMALL, seed=7301, ADAPT_FRAMES=16,
        testcase="test_disable_while_holding")


def test_adapt_disable_early_in_call():
    """Disabled five periods into its call, before the history of the
    64-tap build is full."""
    run("top_adapt_disable_early", "tb_adapt_disable", SMALL, seed=7301, ADAPT_FRAMES=5,
        testcase="test_disable_while_holding")


def test_adapt_tail_change_while_disabled():
    run("top_adapt_tail_disabled", "tb_adapt_disable", TAIL_256, seed=7302, ADAPT_FRAMES=24,
        STATE_FG_VALID=1, testcase="test_tail_change_while_disabled")
