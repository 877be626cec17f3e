# =============================================================================
# test_top_tone.py
# Top-level tone disabler builds against the block model
# =============================================================================

import pytest
import runner

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
DEFAULT = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_SLOTS=4, NUM_GROUPS=8, FRAME_INIT=4096,
               QUANTUM_INIT=8)
REDUCED = dict(DEFAULT, TONE_EN=0, CNG_EN=0, IPNLMS_EN=0)


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


def run(name, module, parameters, seed, testcase=None, **settings):
    environment = {key: str(value) for key, value in settings.items()}
    runner.run(name, "slec_top", sources(), [module], parameters=parameters, seed=seed,
               extra_env=environment, testcase=testcase)


CASES = ["test_answer_tone", "test_tone_without_reversal", "test_never_disabled",
         "test_second_frequency", "test_new_call_and_reset"]


# -----------------------------------------------------------------------------
# Short settings, both builds
# -----------------------------------------------------------------------------
def test_tone_default_build():
    run("top_tone", "tb_top_tone", DEFAULT, seed=6101, testcase=CASES)


def test_tone_default_release():
    run("top_tone_release", "tb_top_tone", DEFAULT, seed=6101,
        testcase="test_release_after_silence")


@pytest.mark.xfail(reason="known issue: the model logs no tone-disabled frame for a tone that "
                   "starts while the channel holds a slot", strict=False)
def test_tone_default_holding_slot():
    run("top_tone_holding", "tb_top_tone", DEFAULT, seed=6101,
        testcase="test_tone_while_holding_slot")


def test_tone_reduced_build():
    run("top_tone_reduced", "tb_top_tone", REDUCED, seed=6102)


# -----------------------------------------------------------------------------
# Reset settings
# -----------------------------------------------------------------------------
@pytest.mark.slow
def test_tone_reset_settings():
    run("top_tone_reset_settings", "tb_top_tone_default", DEFAULT, seed=6103)
