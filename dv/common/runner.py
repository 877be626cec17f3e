# =============================================================================
# runner.py
# Verilator build and cocotb run for the test suites
# =============================================================================

import fcntl
import hashlib
import os
import resource
import shutil
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import VerilatorControlFile, get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("SLEC_BUILD", ROOT / "build"))

# Mutation runs point rtl/ at a mutated copy of the tree
RTL_COPY = os.environ.get("SLEC_RTL_COPY")

# make lint checks the design alone with -Wall. The simulation builds also
# compile the bound checkers, public-signal files and test tops, so their width,
# unused, file-name and timescale warnings are silenced here and never fatal.
VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-WIDTHEXPAND",
    "-Wno-WIDTHTRUNC",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "-Wno-PINCONNECTEMPTY",
    "-Wno-TIMESCALEMOD",
    "-Wno-DECLFILENAME",
    "-O2",
]

# gcc optimization of the model's per-cycle code
OPT_FAST = "-O1"

# Coverage counters, set by make test
COVERAGE = os.environ.get("SLEC_COVERAGE", "0") == "1"
if COVERAGE:
    VERILATOR_ARGS += ["--coverage-line", "--coverage-user"]

# The C++ compile takes as many jobs as this process may use cores, not the
# machine's count, so that a build under taskset does not oversubscribe.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = len(os.sched_getaffinity(0))

# Every model compiles the same Verilator runtime, so ccache keeps one copy
# of its objects for the whole suite and for the mutant builds.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros")


def read_filelist(path):
    """Expand a .f list into source paths, relative to the repository."""
    sources = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(ROOT / line[3:].strip())
        elif line.startswith("+incdir+"):
            continue
        else:
            sources.append(rtl_path(line))
    return sources


def rtl_path(relative):
    """Resolve a repository-relative path, honouring a mutated rtl/ copy."""
    if RTL_COPY and relative.startswith("rtl/"):
        return Path(RTL_COPY) / relative[len("rtl/"):]
    return ROOT / relative


def redirect(source):
    """Map a source under rtl/ onto the mutated copy when one is active."""
    path = Path(source).resolve()
    if RTL_COPY and path.is_relative_to(ROOT / "rtl"):
        return Path(RTL_COPY) / path.relative_to(ROOT / "rtl")
    return path


# A control file named *_public.vlt lists the signals a testbench reaches, and
# replaces the --public-flat-rw that cocotb passes for every signal.
class Verilator(cocotb_tools.runner.Verilator):
    """The cocotb Verilator runner, compiling the model at -O1, because gcc
    at Verilator's default -Os takes more than twice as long on a top-level
    model."""

    def _build_command(self):
        verilate, compile_model = super()._build_command()
        if any(Path(source).name.endswith("_public.vlt") for source in verilate):
            verilate = [argument for argument in verilate if argument != "--public-flat-rw"]
        return [verilate, compile_model + [f"OPT_FAST={OPT_FAST}"]]


def _build(runner, sources, parameters, defines, toplevel, build_dir):
    runner.build(
        sources=[VerilatorControlFile(str(s)) if Path(s).suffix == ".vlt" else str(s)
                 for s in sources],
        includes=[str(rtl_path("rtl/include"))],
        defines=defines or {},
        parameters=parameters or {},
        build_args=VERILATOR_ARGS,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        always=True,
        timescale=("1ns", "1ps"),
    )


def build_key(toplevel, sources, parameters, defines):
    """Digest of everything that shapes a Verilator model."""
    digest = hashlib.sha256()
    for item in (toplevel, repr(sorted((parameters or {}).items())),
                 repr(sorted((defines or {}).items())), repr(VERILATOR_ARGS), OPT_FAST):
        digest.update(item.encode())
    headers = sorted(Path(rtl_path("rtl/include")).glob("*.vh"))
    for path in list(sources) + headers:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()[:16]


def child_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def log_time(kind, name, start, cpu_start):
    """Append the wall and CPU seconds of one build or run to build/timing.tsv."""
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "timing.tsv", "a") as log:
        log.write(f"{kind}\t{name}\t{time.monotonic() - start:.1f}\t"
                  f"{child_seconds() - cpu_start:.1f}\n")


def model(name, toplevel, sources, parameters, defines):
    """Build a model once per digest; tests with the same build share it."""
    key = build_key(toplevel, sources, parameters, defines)
    model_dir = BUILD / "models" / f"{toplevel}_{key}"
    model_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(model_dir.parent / f"{toplevel}_{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = model_dir / "built"
        if not stamp.exists():
            runner = Verilator()
            start = time.monotonic()
            cpu_start = child_seconds()
            try:
                _build(runner, sources, parameters, defines, toplevel, model_dir)
            except (SystemExit, Exception) as error:
                raise RuntimeError(f"BUILD_FAILED {name}: {error}") from None
            stamp.write_text(key + "\n")
            log_time("build", model_dir.name, start, cpu_start)
    return model_dir


def run(name, toplevel, sources, test_module, parameters=None, seed=1,
        defines=None, test_dir=None, extra_env=None, testcase=None):
    """Build toplevel (or reuse its model) and run test_module against it.

    Fails the calling pytest test when any cocotb test fails or none ran.
    """
    sources = [redirect(s) for s in sources]
    model_dir = model(name, toplevel, sources, parameters, defines)
    work_dir = BUILD / name
    work_dir.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    cpu_start = child_seconds()
    results = get_runner("verilator").test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=model_dir,
        test_dir=test_dir or work_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        + ([f"+verilator+coverage+file+{work_dir / 'coverage.dat'}"] if COVERAGE else []),
        extra_env=extra_env or {},
        testcase=testcase,
        results_xml=str(work_dir / "results.xml"),
    )
    log_time("run", name, start, cpu_start)
    tree = ElementTree.parse(results)
    cases = tree.findall(".//testcase")
    failed = [c.get("name") for c in cases
              if c.find("failure") is not None or c.find("error") is not None]
    assert cases, f"{name}: no cocotb test ran"
    assert not failed, f"{name}: failed {failed}"
