# =============================================================================
# test_top_evict.py
# Top-level build for the transfer in the eviction frame
# =============================================================================

import pytest
import runner

EVICT = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_SLOTS=4, NUM_GROUPS=8, FRAME_INIT=2048,
             QUANTUM_INIT=8)


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


def run(name, seed, **settings):
    environment = {key: str(value) for key, value in settings.items()}
    runner.run(name, "slec_top", sources(), ["tb_adapt_evict"], parameters=EVICT, seed=seed,
               extra_env=environment)


def test_adapt_evict():
    run("top_adapt_evict", seed=5601, ADAPT_FRAMES=120)


@pytest.mark.xfail(strict=True, reason="known issue: in a traffic-free period ST_ERL of the "
                   "channel whose interval ended at that BOUNDARY still reads the previous "
                   "interval in the quiet part of the period, and the model's value a "
                   "period later")
def test_adapt_evict_statistics():
    run("top_adapt_evict_stats", seed=5601, ADAPT_FRAMES=120, ALL_STATISTICS=1)
