# =============================================================================
# test_fg.py
# Foreground engine unit test entry points
# =============================================================================

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv/common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl/common/common.f")
           + runner.read_filelist(ROOT / "rtl/slec_fg/slec_fg.f")
           + [ROOT / "dv/checkers/slec_fg_checker.sv"])


def test_fg_8ch_1024():
    runner.run("slec_fg/8ch_1024", "slec_fg", SOURCES, "tb_fg",
               parameters={"NUM_CHANNELS": 8, "NUM_TAPS": 1024},
               seed=1, test_dir=HERE,
               extra_env={"SLEC_FG_SEED": "1"})


def test_fg_16ch_256():
    runner.run("slec_fg/16ch_256", "slec_fg", SOURCES, "tb_fg",
               parameters={"NUM_CHANNELS": 16, "NUM_TAPS": 256},
               seed=2, test_dir=HERE,
               extra_env={"SLEC_FG_SEED": "2"})
