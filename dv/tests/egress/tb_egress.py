# =============================================================================
# tb_egress.py
# slec_egress cocotb tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from g711_ref import SILENCE, compress

LINEAR, ALAW, ULAW = 0, 1, 2
FLAG_SIN_MISSING = 1 << 0
FLAG_SIN_LATE = 1 << 1
SAMPLES = 8
TIMEOUT_CYCLES = 200000


# -----------------------------------------------------------------------------
# Reference send-out
# -----------------------------------------------------------------------------
def expected_beats(frame):
    """Beats (tdata, tuser, tlast) for one cancelled frame."""
    law = frame["law"]
    absent = frame["flags"] & (FLAG_SIN_MISSING | FLAG_SIN_LATE)
    if frame["mute"] or (frame["bypass"] and absent):
        values = [0] * SAMPLES if law == LINEAR else [SILENCE[law]] * SAMPLES
    elif frame["bypass"]:
        values = [r & (0xFFFF if law == LINEAR else 0xFF)
                  for r in frame["raw"]]
    elif law == LINEAR:
        values = [e & 0xFFFF for e in frame["data"]]
    else:
        values = [compress(law, e) for e in frame["data"]]

    if law == LINEAR:
        words = [values[2 * k] | values[2 * k + 1] << 16 for k in range(4)]
    else:
        words = [values[4 * k] | values[4 * k + 1] << 8 |
                 values[4 * k + 2] << 16 | values[4 * k + 3] << 24
                 for k in range(2)]
    return [(w, frame["channel"], k == len(words) - 1)
            for k, w in enumerate(words)]


def pack(lanes):
    word = 0
    for i, v in enumerate(lanes):
        word |= (v & 0xFFFF) << (16 * i)
    return word


def random_frame(rng, channels, law=None, bypass=None, mute=None):
    law = rng.choice([LINEAR, ALAW, ULAW]) if law is None else law
    pick = rng.random()
    if pick < 0.1:
        data = [rng.choice([-32768, 32767, -1, 0, 1]) for _ in range(SAMPLES)]
    else:
        data = [rng.randint(-32768, 32767) for _ in range(SAMPLES)]
    if law == LINEAR:
        raw = [rng.randint(0, 0xFFFF) for _ in range(SAMPLES)]
    else:
        # Codes sit in the low byte; the high byte carries junk to prove
        # it is ignored
        raw = [rng.randint(0, 0xFF) | rng.randint(0, 0xFF) << 8
               for _ in range(SAMPLES)]
    return {
        "channel": rng.randrange(channels),
        "data": data,
        "raw": raw,
        "flags": rng.choice([0, 0, 0, 1, 2, 4, 8, 3, 15]),
        "law": law,
        "bypass": rng.random() < 0.25 if bypass is None else bypass,
        "mute": rng.random() < 0.15 if mute is None else mute,
    }


# -----------------------------------------------------------------------------
# Harness
# -----------------------------------------------------------------------------
class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = 1 << len(dut.cf_channel)
        self.pending = []
        self.sent = []
        self.received = []
        self.ready_prob = 1.0
        self.valid_prob = 1.0
        self.in_reset = False

    async def start(self):
        self.dut.rst_n.value = 0
        self.drive_idle()
        self.dut.m_axis_sout_tready.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def drive_idle(self):
        dut = self.dut
        dut.cf_valid.value = 0
        dut.cf_channel.value = 0
        dut.cf_data.value = 0
        dut.cf_raw.value = 0
        dut.cf_flags.value = 0
        dut.cf_law.value = 0
        dut.cf_bypass.value = 0
        dut.cf_mute.value = 0

    def drive(self, frame):
        dut = self.dut
        dut.cf_valid.value = 1
        dut.cf_channel.value = frame["channel"]
        dut.cf_data.value = pack(frame["data"])
        dut.cf_raw.value = pack(frame["raw"])
        dut.cf_flags.value = frame["flags"]
        dut.cf_law.value = frame["law"]
        dut.cf_bypass.value = int(frame["bypass"])
        dut.cf_mute.value = int(frame["mute"])

    async def run(self):
        """Drive and sample at the falling edge, where every input is set
        for the next rising edge and every output is stable."""
        dut = self.dut
        current = None
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                current = None
                self.drive_idle()
                dut.m_axis_sout_tready.value = 0
                assert int(dut.m_axis_sout_tvalid.value) == 0, \
                    "TVALID high in reset"
                assert int(dut.cf_ready.value) == 0, "cf_ready high in reset"
                continue

            # Send-out beats
            ready = int(self.rng.random() < self.ready_prob)
            dut.m_axis_sout_tready.value = ready
            if ready and int(dut.m_axis_sout_tvalid.value):
                self.received.append((int(dut.m_axis_sout_tdata.value),
                                      int(dut.m_axis_sout_tuser.value),
                                      bool(int(dut.m_axis_sout_tlast.value))))

            # Cancelled frames, held until accepted
            if current is None:
                if self.pending and self.rng.random() < self.valid_prob:
                    current = self.pending.pop(0)
                    self.drive(current)
                else:
                    self.drive_idle()
            if current is not None and int(dut.cf_ready.value):
                self.sent.append(current)
                current = None

    async def drain(self, frames):
        beats = sum(len(expected_beats(f)) for f in frames)
        for _ in range(TIMEOUT_CYCLES):
            if not self.pending and len(self.received) >= beats:
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(
                f"time-out: {len(self.received)} of {beats} beats")
        for _ in range(20):
            await RisingEdge(self.dut.clk)

    def check(self, frames):
        expected = [b for f in frames for b in expected_beats(f)]
        assert len(self.received) == len(expected), \
            f"{len(self.received)} beats, expected {len(expected)}"
        for n, (got, want) in enumerate(zip(self.received, expected)):
            assert got == want, \
                f"beat {n}: got {got[0]:#010x}/{got[1]}/{got[2]}, " \
                f"expected {want[0]:#010x}/{want[1]}/{want[2]}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def seed_of(dut):
    return cocotb.RANDOM_SEED


@cocotb.test()
async def codec_sweep(dut):
    """Every 16-bit sample through both compressors."""
    h = Harness(dut, seed_of(dut))
    await h.start()
    frames = []
    for law in (ALAW, ULAW):
        for base in range(-32768, 32768, SAMPLES):
            frame = random_frame(h.rng, h.channels, law=law, bypass=False,
                                 mute=False)
            frame["data"] = list(range(base, base + SAMPLES))
            frames.append(frame)
    h.pending = list(frames)
    await h.drain(frames)
    h.check(frames)


@cocotb.test()
async def random_modes_backpressure(dut):
    """Random laws, bypass, mute and flags under random backpressure."""
    h = Harness(dut, seed_of(dut) + 1)
    await h.start()
    frames = []
    for ready_prob, valid_prob in ((1.0, 1.0), (0.5, 0.8), (0.15, 1.0),
                                   (0.9, 0.2)):
        batch = [random_frame(h.rng, h.channels) for _ in range(600)]
        h.ready_prob = ready_prob
        h.valid_prob = valid_prob
        h.pending.extend(batch)
        frames.extend(batch)
        await h.drain(frames)
    h.check(frames)


@cocotb.test()
async def stall_propagates(dut):
    """A stalled send-out port stops cf_ready once the FIFO is claimed."""
    h = Harness(dut, seed_of(dut) + 2)
    await h.start()
    h.ready_prob = 0.0
    frames = [random_frame(h.rng, h.channels) for _ in range(40)]
    h.pending = list(frames)
    for _ in range(500):
        await RisingEdge(dut.clk)
    accepted = len(h.sent)
    depth = int(dut.FIFO_DEPTH.value)
    assert accepted == depth, \
        f"{accepted} frames accepted against a stalled port, FIFO {depth}"
    assert int(dut.cf_ready.value) == 0, "cf_ready high while stalled"
    h.ready_prob = 0.6
    await h.drain(frames)
    h.check(frames)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-frame, then a frame offered in the first cycle after."""
    h = Harness(dut, seed_of(dut) + 3)
    await h.start()
    h.ready_prob = 0.5
    for cut in (37, 151, 402):
        h.pending = [random_frame(h.rng, h.channels) for _ in range(200)]
        for _ in range(cut):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        # The unit runs one ordinary cycle from the entry edge
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        h.in_reset = True
        for _ in range(h.rng.randint(2, 6)):
            await RisingEdge(dut.clk)
        h.pending = []
        h.sent = []
        h.received = []

        # The frame is on cf_* in the cycle that reset ends
        frames = [random_frame(h.rng, h.channels) for _ in range(30)]
        await FallingEdge(dut.clk)
        h.drive(frames[0])
        dut.rst_n.value = 1
        h.in_reset = False
        h.pending = list(frames)

        # Still idle in the cycle after the release edge
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.m_axis_sout_tvalid.value) == 0, "TVALID high after the release edge"
        assert int(dut.cf_ready.value) == 0, "cf_ready high after the release edge"
        await h.drain(frames)
        h.check(frames)
