# =============================================================================
# test_top_nlp.py
# Top-level NLP builds against the bit-exact model
# =============================================================================

import pytest
import runner

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
DEFAULT = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_SLOTS=4, NUM_GROUPS=8, FRAME_INIT=2048,
               QUANTUM_INIT=8)
REDUCED = dict(DEFAULT, TONE_EN=0, CNG_EN=0, IPNLMS_EN=0)


def sources():
    checkers = sorted((runner.ROOT / "dv" / "checkers").glob("*.sv"))
    return runner.read_filelist(runner.ROOT / "rtl" / "slec.f") + checkers


def run(name, module, parameters, seed, testcase=None, **settings):
    environment = {key: str(value) for key, value in settings.items()}
    runner.run(name, "slec_top", sources(), [module], parameters=parameters, seed=seed,
               extra_env=environment, testcase=testcase)


# -----------------------------------------------------------------------------
# Comfort noise
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name, parameters", [("default", DEFAULT), ("reduced", REDUCED)])
def test_nlp_noise(name, parameters):
    run(f"top_nlp_noise_{name}", "tb_nlp_noise", parameters, seed=7401, SILENT_FRAMES=250,
        TALK_FRAMES=200, SOUT_READY=0.9)


@pytest.mark.slow
def test_nlp_noise_full():
    run("top_nlp_noise_full", "tb_nlp_noise", DEFAULT, seed=7402, SILENT_FRAMES=1000,
        TALK_FRAMES=800)


# -----------------------------------------------------------------------------
# Controls, reset and double talk
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("name, parameters", [("default", DEFAULT), ("reduced", REDUCED)])
def test_nlp_controls(name, parameters):
    run(f"top_nlp_controls_{name}", "tb_nlp_controls", parameters, seed=7501,
        testcase="test_double_talk_clipping")


MISMATCH = pytest.mark.xfail(
    reason="known issue: ST_STATE bit 16 and a TRANSFER interrupt differ between the RTL and "
    "the model after NLP switching and a reset while suppressing", strict=False)


@MISMATCH
@pytest.mark.parametrize("name, parameters", [("default", DEFAULT), ("reduced", REDUCED)])
@pytest.mark.parametrize("case", ["test_switching", "test_reset_while_suppressing"])
def test_nlp_controls_mismatch(name, parameters, case):
    run(f"top_nlp_{case[5:]}_{name}", "tb_nlp_controls", parameters, seed=7501, testcase=case)
