# =============================================================================
# test_top_cover.py
# Top-level builds of the cover point tests
# =============================================================================

from top_builds import SMALL, TAIL_256, WIDE_REDUCED, run


def test_handover_from_floor():
    run("top_cover_floor", "tb_cover_slots", SMALL, seed=6101, testcase="test_handover_from_floor",
        ADAPT_FRAMES=160)


def test_regrant_unused_slot():
    run("top_cover_regrant", "tb_cover_slots", SMALL, seed=6201,
        testcase="test_regrant_unused_slot", ADAPT_FRAMES=160)


def test_overrun_nlp_stall():
    run("top_cover_overrun", "tb_cover_overrun", WIDE_REDUCED, seed=6301)


def test_changes_while_holding():
    run("top_cover_changes", "tb_cover_slots", TAIL_256, seed=6401,
        testcase="test_changes_while_holding", ADAPT_FRAMES=24)
