# =============================================================================
# test_csr.py
# slec_csr unit test entry points
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [ROOT / "rtl" / "common" / "slec_ram_sp.v",
           ROOT / "rtl" / "common" / "slec_reset_stage.v"] + runner.read_filelist(
    ROOT / "rtl" / "slec_csr" / "slec_csr.f") + [
    ROOT / "dv" / "checkers" / "slec_csr_checker.sv",
]

BUILDS = [
    # channels, taps, groups, options
    (8, 64, 8, 1),
    (16, 256, 4, 0),
]

# QUANTUM at reset per build: equal to the transfer span of the reset CH_XFER
# (64 frames) and above it, so that channels enable with their reset CH_XFER
# and most CH_XFER writes to an enabled channel meet the transfer rule
QUANTUM_INIT = {8: 64, 16: 96}


@pytest.mark.parametrize("channels,taps,groups,options", BUILDS)
def test_csr(channels, taps, groups, options):
    quantum = QUANTUM_INIT[channels]
    parameters = {
        "NUM_CHANNELS": channels,
        "NUM_TAPS": taps,
        "NUM_GROUPS": groups,
        "TONE_EN": options,
        "CNG_EN": options,
        "IPNLMS_EN": options,
        "FRAME_INIT": 4096,
        "QUANTUM_INIT": quantum,
    }
    environment = {
        "CSR_CHANNELS": str(channels),
        "CSR_TAPS": str(taps),
        "CSR_GROUPS": str(groups),
        "CSR_OPTIONS": str(options),
        "CSR_FRAME_INIT": "4096",
        "CSR_QUANTUM_INIT": str(quantum),
        "CSR_SEED": str(channels * 7 + taps),
    }
    runner.run(
        f"csr/{channels}_{taps}",
        "slec_csr",
        SOURCES,
        "tb_csr",
        parameters=parameters,
        seed=channels * 7 + taps,
        test_dir=HERE,
        extra_env=environment,
    )


def test_register_header():
    """The C register header agrees with the register model."""
    sys.path.insert(0, str(HERE))
    import re

    import csr_model as m

    text = (ROOT / "include" / "slec_regs.h").read_text()
    defines = {name: int(value, 16) for name, value in
               re.findall(r"#define\s+(SLEC_\w+)\s+0x([0-9A-Fa-f]+)u\b", text)}
    expected = {
        "SLEC_ID": m.ID, "SLEC_BUILD": m.BUILD, "SLEC_SLOTS": m.SLOTS,
        "SLEC_FRAME_CYCLES": m.FRAME_CYCLES, "SLEC_QUANTUM": m.QUANTUM,
        "SLEC_STATUS": m.STATUS, "SLEC_IRQ_STATUS": m.IRQ_STATUS,
        "SLEC_IRQ_ENABLE": m.IRQ_ENABLE, "SLEC_EVENT": m.EVENT,
        "SLEC_EVENT_STATUS": m.EVENT_STATUS, "SLEC_OVERRUN_COUNT": m.OVERRUN_COUNT,
        "SLEC_LOST_COUNT": m.LOST_COUNT, "SLEC_RANGE_COUNT": m.RANGE_COUNT,
        "SLEC_TONE_FREQ": m.TONE_FREQ, "SLEC_TONE_RELEASE": m.TONE_RELEASE,
        "SLEC_RB_ADDR": m.RB_ADDR, "SLEC_RB_DATA": m.RB_DATA,
        "SLEC_ID_VALUE": m.ID_VALUE,
        "SLEC_CH_CFG_BASE": m.CFG_BASE, "SLEC_CH_STAT_BASE": m.STAT_BASE,
        "SLEC_CH_CTRL": m.CH_CTRL, "SLEC_CH_ADAPT": m.CH_ADAPT,
        "SLEC_CH_XFER": m.CH_XFER, "SLEC_CH_TIME": m.CH_TIME, "SLEC_CH_CMD": m.CH_CMD,
        "SLEC_CH_DETECT": m.CH_DETECT, "SLEC_CH_NLP": m.CH_NLP, "SLEC_CH_TONE": m.CH_TONE,
        "SLEC_CH_STAT2_BASE": m.STAT2_BASE, "SLEC_ST_NOISE": m.ST_NOISE,
        "SLEC_ST_NEAR_FRAMES": m.ST_NEAR_FRAMES, "SLEC_ST_NEAR_CLIPPED": m.ST_NEAR_CLIPPED,
        "SLEC_IRQ_ALL": (1 << m.IRQ_BITS) - 1,
        "SLEC_ECC_SCRUB": m.ECC_SCRUB, "SLEC_ECC_CLEAR": m.ECC_CLEAR,
        "SLEC_INJECT_ADDR": m.INJECT_ADDR, "SLEC_INJECT_BITS": m.INJECT_BITS,
        "SLEC_INJECT_CTRL": m.INJECT_CTRL, "SLEC_ECC_SCRUB_RESET": m.SCRUB_RESET,
        "SLEC_ST_STATE": m.ST_STATE, "SLEC_ST_ERL": m.ST_ERL, "SLEC_ST_ERLE": m.ST_ERLE,
        "SLEC_ST_SLOT_TIME": m.ST_SLOT_TIME, "SLEC_ST_XFER_COUNT": m.ST_XFER_COUNT,
        "SLEC_ST_FRAMES": m.ST_FRAMES, "SLEC_ST_ERRORS": m.ST_ERRORS,
    }
    channel = m.Channel(1024 // 64)
    expected["SLEC_CH_ADAPT_RESET"] = channel.adapt
    expected["SLEC_CH_XFER_RESET"] = channel.xfer
    expected["SLEC_CH_TIME_RESET"] = channel.time
    expected["SLEC_CH_DETECT_RESET"] = channel.detect
    expected["SLEC_CH_NLP_RESET"] = channel.nlp
    expected["SLEC_CH_TONE_RESET"] = channel.tone
    expected["SLEC_TONE_FREQ_RESET"] = m.RESET["TONE_FREQ"]
    expected["SLEC_TONE_RELEASE_RESET"] = m.RESET["TONE_RELEASE"]
    for name, value in expected.items():
        assert name in defines, f"{name} missing from the header"
        assert defines[name] == value, f"{name} = 0x{defines[name]:x}, expected 0x{value:x}"

    # Log registers, one per memory
    for name, base in (("ECC_COUNT", m.ECC_COUNT), ("ECC_CAPTURE", m.ECC_CAPTURE)):
        found = re.search(rf"#define\s+SLEC_{name}\(m\)\s+\(0x([0-9A-Fa-f]+)u \+ 4u \*", text)
        assert found and int(found.group(1), 16) == base, f"SLEC_{name}(m) missing or wrong"
    for register, mask in (("INJECT_ADDR", m.INJECT_ADDR_MASK),
                           ("INJECT_BITS", m.INJECT_BITS_MASK)):
        union = 0
        for n, v in defines.items():
            if n.startswith(f"SLEC_{register}_") and n.endswith("_MASK"):
                union |= v
        assert union == mask, f"{register} fields 0x{union:x}, expected 0x{mask:x}"

    # Field masks of each channel register cover exactly its writable bits
    for register, mask in (("CTRL", m.CTRL_MASK), ("ADAPT", m.ADAPT_MASK),
                           ("XFER", m.XFER_MASK), ("TIME", m.TIME_MASK),
                           ("DETECT", m.DETECT_MASK), ("NLP", m.NLP_MASK),
                           ("TONE", m.TONE_MASK)):
        fields = [v for n, v in defines.items()
                  if n.startswith(f"SLEC_CH_{register}_") and n.endswith("_MASK")]
        union = 0
        for value in fields:
            assert not union & value, f"CH_{register} fields overlap"
            union |= value
        assert union == mask, f"CH_{register} fields 0x{union:x}, expected 0x{mask:x}"
