# =============================================================================
# test_mem.py
# slec_mem unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = (runner.read_filelist(ROOT / "rtl" / "common" / "common.f")
           + runner.read_filelist(ROOT / "rtl" / "slec_mem" / "slec_mem.f")
           + [ROOT / "dv" / "checkers" / "slec_mem_checker.sv"])


MACRO_MODELS = runner.read_filelist(ROOT / "rtl" / "common" / "sim" / "fakeram_sim.f")


@pytest.mark.parametrize("channels,taps,tiled", [(8, 64, False), (16, 128, False),
                                                 (16, 256, True)])
def test_mem(channels, taps, tiled):
    """The tiled build runs the macro array of the synthesis path on macro models."""
    runner.run(
        f"mem_{channels}_{taps}" + ("_tiled" if tiled else ""),
        "slec_mem",
        SOURCES + (MACRO_MODELS if tiled else []),
        "tb_mem",
        parameters={"NUM_CHANNELS": channels, "NUM_TAPS": taps},
        defines={"SYNTHESIS": 1} if tiled else {},
        seed=channels + taps,
        test_dir=HERE,
        extra_env={"MEM_CHANNELS": str(channels), "MEM_TAPS": str(taps),
                   "MEM_SEED": str(channels * 1000 + taps),
                   "MEM_SATURATION": str(int(channels == 8))},
    )


@pytest.mark.parametrize("width,depth,latency", [(128, 528, 1), (384, 64, 1), (256, 512, 1),
                                                 (40, 100, 1), (39, 4100, 1), (128, 528, 3),
                                                 (384, 64, 3), (40, 100, 3), (39, 4100, 3),
                                                 (128, 4096, 3), (312, 4100, 3), (156, 528, 3),
                                                 (468, 64, 3)])
@pytest.mark.parametrize("synthesis", [True, False])
def test_ram_tile(width, depth, latency, synthesis):
    """The synthesis tiling and the behavioural model must return the same cycles."""
    runner.run(
        f"ram_tile_{width}_{depth}_{latency}" + ("_tiled" if synthesis else ""),
        "slec_ram_sp",
        runner.read_filelist(ROOT / "rtl" / "common" / "common.f") + MACRO_MODELS,
        "tb_ram_tile",
        parameters={"WIDTH": width, "DEPTH": depth, "READ_LATENCY": latency},
        defines={"SYNTHESIS": 1} if synthesis else {},
        seed=width + depth,
        test_dir=HERE,
        extra_env={"TILE_WIDTH": str(width), "TILE_DEPTH": str(depth),
                   "TILE_LATENCY": str(latency)},
    )
