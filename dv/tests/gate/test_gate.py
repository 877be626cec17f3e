# =============================================================================
# test_gate.py
# Block netlist: reset from X and one top-level test
# =============================================================================

import fcntl
import hashlib
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV / "common"), str(DV / "tb"), str(DV / "model")]

import runner  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

ROOT = runner.ROOT
WORK = runner.BUILD / "gate"

# The default top-level build, so that Icarus runs a few periods in minutes.
GATE = dict(NUM_CHANNELS=8, NUM_TAPS=64, NUM_SLOTS=4, NUM_GROUPS=8, TONE_EN=1, CNG_EN=1,
            IPNLMS_EN=1, FRAME_INIT=4096, QUANTUM_INIT=64)

MACROS = ("fakeram7_2048x39", "fakeram7_256x256", "fakeram_256x128", "fakeram7_64x256",
          "fakeram7_256x32")
MACRO_MODELS = runner.read_filelist(ROOT / "rtl" / "common" / "sim" / "fakeram_sim.f")
SHELL = HERE / "slec_gate_top.v"
INCLUDE = ROOT / "rtl" / "include"


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
# Yosys maps the block to generic gates with SYNTHESIS defined, as the layout
# flow reads it, so RAM wrappers of 4,096 bits or more take the fakeram macros.
# The macros stay black boxes and are simulated by their models. Initial values
# are dropped, so every flop and memory word starts unknown.
#
# The netlist keeps the hierarchy and leaves the smaller arrays as behavioural
# memories instead of flops and multiplexers. Icarus did not finish compiling
# the flat netlist in 87 minutes, and compiles this one in a few. Internal nets
# are split into bits, because Icarus compiles per-bit drivers of a vector net
# almost twice as slowly.
def synthesize():
    params = " ".join(f"-G {name}={value}" for name, value in GATE.items())
    blackboxes = " ".join(f"--blackboxed-module {macro}" for macro in MACROS)
    commands = (
        "read_slang -D SYNTHESIS -I rtl/include -f rtl/slec.f "
        "-f rtl/common/sim/fakeram_sim.f --top slec_top --keep-hierarchy "
        f"{params} {blackboxes}\n"
        "hierarchy -top slec_top\n"
        "attrmap -remove init\n"
        "synth -noabc -top slec_top -run begin:fine\n"
        "opt -fast -full\n"
        "techmap\n"
        "opt -fast\n"
        "stat\n"
        "delete t:$scopeinfo\n"
        "attrmap -remove init\n"
        "rename slec_top slec_top_netlist\n"
        "opt_clean\n"
        "splitnets\n")

    sources = runner.read_filelist(ROOT / "rtl" / "slec.f")
    digest = hashlib.sha256(commands.encode())
    for path in sources + sorted(INCLUDE.glob("*.vh")):
        digest.update(Path(path).read_bytes())
    key = digest.hexdigest()[:16]

    WORK.mkdir(parents=True, exist_ok=True)
    netlist = WORK / f"slec_top_netlist_{key}.v"
    with open(WORK / "netlist.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if netlist.exists():
            return netlist
        script = WORK / "netlist.ys"
        script.write_text(commands + f"write_verilog -noattr {netlist}.tmp\n")
        with open(WORK / "netlist.log", "w") as log:
            subprocess.run(["yosys", "-q", "-l", str(WORK / "yosys.log"), "-s", str(script)],
                           cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=True)
        Path(f"{netlist}.tmp").rename(netlist)
    return netlist


# -----------------------------------------------------------------------------
# Simulation image
# -----------------------------------------------------------------------------
# One Icarus image holds both testbenches, because compiling the netlist takes
# most of the run. The reset check runs only with +xcheck, and its copy of the
# netlist stays idle in the cocotb run.
def compile_image():
    netlist = synthesize()
    simulator = get_runner("icarus")
    build_dir = WORK / f"icarus_{netlist.stem.rsplit('_', 1)[1]}"
    xcheck = [f"-Pslec_gate_xcheck.{name}={value}" for name, value in GATE.items()]
    with open(WORK / "image.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        simulator.build(
            sources=[str(netlist), str(SHELL), str(HERE / "slec_gate_xcheck.v"),
                     *map(str, MACRO_MODELS)],
            includes=[str(INCLUDE)],
            parameters=GATE,
            build_args=["-s", "slec_gate_xcheck", *xcheck],
            hdl_toplevel="slec_gate_top",
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )
    return simulator, build_dir


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.mark.slow
def test_gate_reset_from_x():
    """Every control output is known after reset and the initialization
    stream, with every flop and macro word starting unknown."""
    _, build_dir = compile_image()
    result = subprocess.run(["vvp", "-n", str(build_dir / "sim.vvp"), "-none", "+xcheck"],
                            capture_output=True, text=True, check=True)
    (WORK / "xcheck.log").write_text(result.stdout)
    assert "PASS" in result.stdout and "FAIL" not in result.stdout, result.stdout[-4000:]


def run_cocotb(module, seed):
    simulator, build_dir = compile_image()
    results = simulator.test(
        test_module=module,
        hdl_toplevel="slec_gate_top",
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=WORK,
        seed=seed,
        results_xml=str(WORK / f"results_{module}.xml"),
    )
    cases = ElementTree.parse(results).findall(".//testcase")
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    assert cases, "no cocotb test ran"
    assert not failed, f"failed {failed}"


@pytest.mark.slow
def test_gate_top():
    """Send-out and register reads of a few periods match the model."""
    run_cocotb("tb_gate", seed=4401)


@pytest.mark.slow
def test_gate_ecc_invalid():
    """Injections into invalid data after reset from X are never counted
    and leave no unknown bit in the log, IRQ_STATUS or irq."""
    run_cocotb("tb_gate_ecc", seed=4402)
