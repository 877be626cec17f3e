# =============================================================================
# test_top_disable.py
# Disabled channels against the block model
# =============================================================================

import pytest
from top_builds import SMALL, TAIL_256, run


@pytest.mark.xfail(reason="known issue: the last PROCESS of a disabled holder adapts on a history "
                   "with a zero frame, while the model keeps the history, so park tap 16 of "
                   "channel 1 reads 0xca against 0x65", strict=True)
def test_adapt_disable_while_holding():
    run("top_adapt_disable", "tb_adapt_disable", SMALL, seed=7301, ADAPT_FRAMES=16,
        testcase="test_disable_while_holding")


def test_adapt_tail_change_while_disabled():
    run("top_adapt_tail_disabled", "tb_adapt_disable", TAIL_256, seed=7302, ADAPT_FRAMES=24,
        STATE_FG_VALID=1, testcase="test_tail_change_while_disabled")
