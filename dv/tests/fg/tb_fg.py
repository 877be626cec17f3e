# =============================================================================
# tb_fg.py
# Foreground engine tests against a convolution model
# =============================================================================

import os
import random
import re
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

ROOT = Path(__file__).resolve().parents[3]
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
TIMEOUT_CYCLES = 200_000


def read_defines():
    """Macro values from the shared header, failing when one is missing."""
    text = (ROOT / "rtl/include/slec_defs.vh").read_text()
    values = {}
    for name, value in re.findall(r"`define\s+(SLEC_\w+)\s+(\S+)", text):
        match = re.fullmatch(r"(?:\d+'[dh])?([0-9A-Fa-f_]+)", value)
        if match:
            base = 16 if "'h" in value else 10
            values[name] = int(match.group(1).replace("_", ""), base)
    for name in ("SLEC_FG_RD_LAT", "SLEC_CFG_ENABLE", "SLEC_CFG_LAW_LSB",
                 "SLEC_CFG_BYPASS", "SLEC_CFG_MUTE", "SLEC_CFG_TAIL_LSB",
                 "SLEC_CFG_W"):
        assert name in values, f"{name} not found in slec_defs.vh"
    return values


DEFS = read_defines()
LAT = DEFS["SLEC_FG_RD_LAT"]


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
def sat16(value):
    return max(SAMPLE_MIN, min(SAMPLE_MAX, value))


def unpack(word, count):
    """Signed 16-bit fields of a packed word, field 0 in the low bits."""
    fields = [(word >> (16 * n)) & 0xFFFF for n in range(count)]
    return [f - 0x10000 if f & 0x8000 else f for f in fields]


def pack(samples):
    word = 0
    for n, sample in enumerate(samples):
        word |= (sample & 0xFFFF) << (16 * n)
    return word


def expected_frame(channel_state, tail_blocks):
    """Replica, error and level of one channel-frame.

    The history words hold x(8(p-k)) .. x(8(p-k)+7) at lag k, so sample
    x(8p+m) is taken from lag -floor(m/8), position m mod 8.
    """
    taps = 64 * tail_blocks
    coef = []
    for word in channel_state["coef"][: taps // 16]:
        coef += unpack(word, 16)
    h = np.array(coef, dtype=np.int64)

    # x(8p - taps) .. x(8p + 7), oldest first
    lags = taps // 8
    history = []
    for lag in range(lags, -1, -1):
        history += unpack(channel_state["hist"][lag], 8)
    x = np.array(history, dtype=np.int64)

    z = unpack(channel_state["z"], 8)
    errors = []
    for o in range(8):
        newest = taps + o
        window = x[newest - taps + 1: newest + 1][::-1]
        acc = int(np.dot(h, window))
        assert -(1 << 47) <= acc < (1 << 47)
        y = sat16((acc + (1 << 14)) >> 15) if channel_state["fgv"] else 0
        errors.append(sat16(z[o] - y))
    return errors, sum(abs(e) for e in errors)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class Environment:
    """Clocked models of the memory, send-in and egress ports."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.channels = int(dut.NUM_CHANNELS.value)
        self.tail_max = int(dut.NUM_TAPS.value) // 64
        self.cycle = 0
        self.in_reset = True
        self.cf_ready_rate = 1.0
        self.cf_stall_rate = 0.0
        self.cf_stall_max = 0
        self.cf_stall_left = 0
        self.sin_ready_rate = 1.0
        self.sin_latency = (1, 1)
        self.state = [self.blank_channel() for _ in range(self.channels)]
        self.config = [None] * self.channels
        self.clear_traffic()

    @staticmethod
    def blank_channel():
        return {"coef": [0] * 64, "hist": [0] * 129, "fgv": False,
                "z": 0, "raw": 0, "flags": 0}

    def clear_traffic(self):
        self.fgv_due = {}
        self.coef_due = {}
        self.hist_due = {}
        self.sin_due = []
        self.sin_last_release = 0
        self.frames = []
        self.levels = []
        self.done_cycles = []
        self.requests = {"fgv": [], "coef": [], "hist": [], "sin": []}
        self.start_cycle = None

    def drive_idle(self):
        dut = self.dut
        for name in ("init_valid", "apply_valid", "apply_new_call",
                     "apply_tail_change", "seq_process_start",
                     "fg_sin_req_ready", "fg_sin_rsp_valid",
                     "fg_fgv_rsp_valid", "fg_fgv_rsp_set",
                     "fg_coef_rsp_valid", "fg_hist_rsp_valid", "cf_ready"):
            getattr(dut, name).value = 0
        dut.init_index.value = 0
        dut.apply_channel.value = 0
        dut.apply_cfg.value = 0
        dut.fg_sin_rsp_z.value = 0
        dut.fg_sin_rsp_raw.value = 0
        dut.fg_sin_rsp_flags.value = 0
        dut.fg_coef_rsp_data.value = 0
        dut.fg_hist_rsp_data.value = 0

    async def clock_loop(self):
        """Sample the engine's outputs and drive the port models each cycle.

        Everything happens on the falling edge. The engine's outputs are
        registered, so the values seen here are the ones taken at the next
        rising edge, and inputs driven here are stable for it.
        """
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.drive_idle()
                continue
            now = self.cycle

            # Fixed-latency memory requests
            if int(dut.fg_fgv_req_valid.value):
                channel = int(dut.fg_fgv_req_channel.value)
                self.requests["fgv"].append(channel)
                self.fgv_due[now + LAT] = int(self.state[channel]["fgv"])
            if int(dut.fg_coef_req_valid.value):
                channel = int(dut.fg_coef_req_channel.value)
                word = int(dut.fg_coef_req_word.value)
                self.requests["coef"].append((channel, word))
                self.coef_due[now + LAT] = self.state[channel]["coef"][word]
            if int(dut.fg_hist_req_valid.value):
                channel = int(dut.fg_hist_req_channel.value)
                lag = int(dut.fg_hist_req_lag.value)
                self.requests["hist"].append((channel, lag))
                data = self.state[channel]["hist"][lag] if lag <= 128 else 0
                self.hist_due[now + LAT] = data

            # Send-in request port, responses in order after a random delay
            ready = self.rng.random() < self.sin_ready_rate
            if ready and int(dut.fg_sin_req_valid.value):
                channel = int(dut.fg_sin_req_channel.value)
                self.requests["sin"].append(channel)
                release = max(self.sin_last_release + 1,
                              now + self.rng.randint(*self.sin_latency))
                self.sin_last_release = release
                self.sin_due.append((release, channel))
            dut.fg_sin_req_ready.value = int(ready)

            # Cancelled frames and levels, with random gaps and long stalls
            if self.cf_stall_left == 0 and self.rng.random() < self.cf_stall_rate:
                self.cf_stall_left = self.rng.randint(1, self.cf_stall_max)
            if self.cf_stall_left:
                self.cf_stall_left -= 1
                ready = False
            else:
                ready = self.rng.random() < self.cf_ready_rate
            if ready and int(dut.cf_valid.value):
                self.frames.append({
                    "cycle": now,
                    "channel": int(dut.cf_channel.value),
                    "data": int(dut.cf_data.value),
                    "raw": int(dut.cf_raw.value),
                    "flags": int(dut.cf_flags.value),
                    "law": int(dut.cf_law.value),
                    "bypass": int(dut.cf_bypass.value),
                    "mute": int(dut.cf_mute.value),
                })
            dut.cf_ready.value = int(ready)
            if int(dut.fst_valid.value):
                self.levels.append((int(dut.fst_channel.value),
                                    int(dut.fst_level.value)))
            if int(dut.fg_done.value):
                self.done_cycles.append(now)

            # Responses due in this cycle
            fgv = self.fgv_due.pop(now, None)
            dut.fg_fgv_rsp_valid.value = int(fgv is not None)
            dut.fg_fgv_rsp_set.value = fgv or 0
            coef = self.coef_due.pop(now, None)
            dut.fg_coef_rsp_valid.value = int(coef is not None)
            dut.fg_coef_rsp_data.value = coef or 0
            hist = self.hist_due.pop(now, None)
            dut.fg_hist_rsp_valid.value = int(hist is not None)
            dut.fg_hist_rsp_data.value = hist or 0
            if self.sin_due and self.sin_due[0][0] <= now:
                _, channel = self.sin_due.pop(0)
                entry = self.state[channel]
                dut.fg_sin_rsp_valid.value = 1
                dut.fg_sin_rsp_z.value = entry["z"]
                dut.fg_sin_rsp_raw.value = entry["raw"]
                dut.fg_sin_rsp_flags.value = entry["flags"]
            else:
                dut.fg_sin_rsp_valid.value = 0

    # -------------------------------------------------------------------------
    # Sequences
    # -------------------------------------------------------------------------
    async def reset(self, cycles=5):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0

        # The memory ports keep answering through the entry edge, because the
        # memory unit runs one ordinary cycle from it as the engine does
        await FallingEdge(dut.clk)
        self.in_reset = True
        self.drive_idle()
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.clear_traffic()
        self.in_reset = False

    async def init_stream(self):
        dut = self.dut
        # The unit leaves reset one edge after the release edge
        await FallingEdge(dut.clk)
        for channel in range(self.channels):
            dut.init_valid.value = 1
            dut.init_index.value = channel
            await FallingEdge(dut.clk)
        dut.init_valid.value = 0
        self.config = [None] * self.channels

    def config_word(self, config):
        value = 0
        if config is not None:
            value |= int(config["enable"]) << DEFS["SLEC_CFG_ENABLE"]
            value |= config["law"] << DEFS["SLEC_CFG_LAW_LSB"]
            value |= int(config["bypass"]) << DEFS["SLEC_CFG_BYPASS"]
            value |= int(config["mute"]) << DEFS["SLEC_CFG_MUTE"]
            value |= config["tail"] << DEFS["SLEC_CFG_TAIL_LSB"]
        # Fields the engine ignores carry noise
        noise = self.rng.getrandbits(DEFS["SLEC_CFG_W"])
        for bit in ("SLEC_CFG_ENABLE", "SLEC_CFG_BYPASS", "SLEC_CFG_MUTE"):
            noise &= ~(1 << DEFS[bit])
        noise &= ~(0x3 << DEFS["SLEC_CFG_LAW_LSB"])
        noise &= ~(0x1F << DEFS["SLEC_CFG_TAIL_LSB"])
        return value | noise

    async def apply_pass(self, configs):
        """One apply broadcast, every channel once, one per cycle."""
        dut = self.dut
        for channel, config in enumerate(configs):
            dut.apply_valid.value = 1
            dut.apply_channel.value = channel
            dut.apply_cfg.value = self.config_word(config)
            dut.apply_new_call.value = self.rng.getrandbits(1)
            dut.apply_tail_change.value = self.rng.getrandbits(1)
            await FallingEdge(dut.clk)
        dut.apply_valid.value = 0
        dut.apply_new_call.value = 0
        dut.apply_tail_change.value = 0
        self.config = list(configs)

    async def process(self):
        """Run one PROCESS phase and return the cycles it took."""
        dut = self.dut
        self.frames = []
        self.levels = []
        self.done_cycles = []
        self.requests = {"fgv": [], "coef": [], "hist": [], "sin": []}
        await FallingEdge(dut.clk)
        dut.seq_process_start.value = 1
        await FallingEdge(dut.clk)
        dut.seq_process_start.value = 0
        start = self.cycle
        while not self.done_cycles:
            await FallingEdge(dut.clk)
            assert self.cycle - start < TIMEOUT_CYCLES, "fg_done never came"
        cycles = self.done_cycles[0] - start + 1
        await falling_edges(dut, 8)
        return cycles

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def random_word(self, fields, kind="random"):
        if kind == "random":
            samples = [self.rng.randint(SAMPLE_MIN, SAMPLE_MAX)
                       for _ in range(fields)]
        elif kind == "small":
            samples = [self.rng.randint(-2048, 2047) for _ in range(fields)]
        elif kind == "sparse":
            samples = [self.rng.randint(SAMPLE_MIN, SAMPLE_MAX)
                       if self.rng.random() < 0.1 else 0
                       for _ in range(fields)]
        else:
            samples = [kind] * fields
        return pack(samples)

    def load_channel(self, channel, coef_kind="random", hist_kind="random",
                     fgv=True, z=None):
        entry = self.state[channel]
        entry["coef"] = [self.random_word(16, coef_kind) for _ in range(64)]
        entry["hist"] = [self.random_word(8, hist_kind) for _ in range(129)]
        entry["fgv"] = fgv
        entry["z"] = self.random_word(8) if z is None else pack([z] * 8)
        entry["raw"] = self.rng.getrandbits(128)
        entry["flags"] = self.rng.getrandbits(4)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_frame(self):
        enabled = [c for c, config in enumerate(self.config)
                   if config is not None and config["enable"]]
        got = [f["channel"] for f in self.frames]
        assert got == enabled, f"cancelled frames for {got}, expected {enabled}"
        assert [c for c, _ in self.levels] == enabled, \
            f"levels for {[c for c, _ in self.levels]}, expected {enabled}"
        assert len(self.done_cycles) == 1, \
            f"fg_done pulsed {len(self.done_cycles)} times"
        if self.frames:
            assert self.done_cycles[0] > self.frames[-1]["cycle"], \
                "fg_done before the last frame was accepted"
        assert self.requests["sin"] == enabled, "send-in requests out of order"
        assert self.requests["fgv"] == enabled, "FG-valid queries out of order"

        for frame, (_, level) in zip(self.frames, self.levels):
            channel = frame["channel"]
            config = self.config[channel]
            entry = self.state[channel]
            errors, expected_level = expected_frame(entry, config["tail"])
            got_errors = unpack(frame["data"], 8)
            assert got_errors == errors, \
                f"channel {channel}: e {got_errors}, expected {errors}"
            assert level == expected_level, \
                f"channel {channel}: level {level}, expected {expected_level}"
            assert frame["raw"] == entry["raw"], f"channel {channel}: raw"
            assert frame["flags"] == entry["flags"], f"channel {channel}: flags"
            assert frame["law"] == config["law"], f"channel {channel}: law"
            assert frame["bypass"] == int(config["bypass"]), \
                f"channel {channel}: bypass"
            assert frame["mute"] == int(config["mute"]), f"channel {channel}: mute"

        # Each needed word is read once, and nothing for a skipped channel
        expected_coef = []
        expected_hist = []
        for channel in enabled:
            if self.state[channel]["fgv"]:
                tail = self.config[channel]["tail"]
                expected_coef += [(channel, w) for w in range(4 * tail)]
                expected_hist += [(channel, k) for k in range(8 * tail + 1)]
        assert self.requests["coef"] == expected_coef, "coefficient reads differ"
        assert self.requests["hist"] == expected_hist, "history reads differ"

    def random_config(self, enable=True, tail=None):
        return {
            "enable": enable,
            "law": self.rng.randint(0, 2),
            "bypass": self.rng.random() < 0.2,
            "mute": self.rng.random() < 0.2,
            "tail": tail if tail is not None else self.rng.randint(1, self.tail_max),
        }


async def falling_edges(dut, count):
    for _ in range(count):
        await FallingEdge(dut.clk)


async def start(dut, seed):
    env = Environment(dut, seed)
    env.drive_idle()
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(env.clock_loop())
    await env.reset()
    await env.init_stream()
    return env


def test_seed():
    return int(os.environ.get("SLEC_FG_SEED", "1"))


def tails_available(env, wanted):
    tails = [t for t in wanted if t <= env.tail_max]
    assert tails, f"no tail of {wanted} fits NUM_TAPS"
    return tails


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_tails_random(dut):
    """Tails of 64, 256 and 1,024 taps, random data, backpressure."""
    env = await start(dut, test_seed() + 11)
    env.cf_ready_rate = 0.6
    env.cf_stall_rate = 0.002
    env.cf_stall_max = 1500
    env.sin_ready_rate = 0.5
    env.sin_latency = (1, 20)
    tails = tails_available(env, (1, 4, 16))
    for frame in range(4):
        configs = []
        for channel in range(env.channels):
            tail = tails[(channel + frame) % len(tails)]
            configs.append(env.random_config(tail=tail))
            env.load_channel(channel, fgv=True)
        await env.apply_pass(configs)
        await env.process()
        env.check_frame()


@cocotb.test()
async def test_saturation(dut):
    """Extreme coefficients and samples drive the replica and error to the rails."""
    env = await start(dut, test_seed() + 23)
    env.cf_ready_rate = 0.8
    env.sin_latency = (1, 6)
    extremes = (SAMPLE_MAX, SAMPLE_MIN)
    tails = tails_available(env, (1, 4, 16))
    for frame in range(4):
        configs = []
        for channel in range(env.channels):
            tail = tails[(channel + frame) % len(tails)]
            configs.append(env.random_config(tail=tail))
            coef = env.rng.choice(extremes + ("random",))
            hist = env.rng.choice(extremes + ("random",))
            z = env.rng.choice(extremes + (None,))
            env.load_channel(channel, coef_kind=coef, hist_kind=hist, z=z)
        await env.apply_pass(configs)
        await env.process()
        env.check_frame()


@cocotb.test()
async def test_rounding(dut):
    """Small and sparse values that land on the rounding boundary."""
    env = await start(dut, test_seed() + 29)
    env.cf_ready_rate = 0.9
    for frame in range(3):
        configs = []
        for channel in range(env.channels):
            configs.append(env.random_config())
            kind = env.rng.choice(("small", "sparse"))
            env.load_channel(channel, coef_kind=kind, hist_kind="small")
        await env.apply_pass(configs)
        await env.process()
        env.check_frame()


@cocotb.test()
async def test_fgv_clear(dut):
    """Channels whose FG-valid bit is clear pass send-in through unchanged."""
    env = await start(dut, test_seed() + 37)
    env.cf_ready_rate = 0.7
    env.cf_stall_rate = 0.02
    env.cf_stall_max = 120
    env.sin_latency = (1, 10)
    for frame in range(4):
        configs = []
        for channel in range(env.channels):
            configs.append(env.random_config())
            env.load_channel(channel, fgv=env.rng.random() < 0.4)
        if frame == 0:
            for channel in range(env.channels):
                env.state[channel]["fgv"] = False
        await env.apply_pass(configs)
        await env.process()
        env.check_frame()
        for frame_seen in env.frames:
            channel = frame_seen["channel"]
            if not env.state[channel]["fgv"]:
                assert frame_seen["data"] == env.state[channel]["z"]


@cocotb.test()
async def test_sparse(dut):
    """Sparse enables, including none at all and only the last channel."""
    env = await start(dut, test_seed() + 41)
    env.cf_ready_rate = 0.5
    env.cf_stall_rate = 0.01
    env.cf_stall_max = 300
    env.sin_latency = (1, 15)
    last = env.channels - 1
    patterns = [[], [last], [0], [1, last], [3]]
    patterns += [sorted(env.rng.sample(range(env.channels), 2)) for _ in range(3)]
    for enabled in patterns:
        configs = []
        for channel in range(env.channels):
            on = channel in enabled
            configs.append(env.random_config(enable=on) if on or env.rng.random() < 0.5
                           else None)
            env.load_channel(channel, fgv=env.rng.random() < 0.8)
        await env.apply_pass(configs)
        cycles = await env.process()
        env.check_frame()
        if not enabled:
            assert cycles < env.channels + 32, f"empty PROCESS took {cycles} cycles"


@cocotb.test()
async def test_reset_mid_process(dut):
    """Reset during PROCESS, then an apply in the first cycle after reset."""
    env = await start(dut, test_seed() + 53)
    env.cf_ready_rate = 0.7
    configs = [env.random_config() for _ in range(env.channels)]
    for channel in range(env.channels):
        env.load_channel(channel)
    await env.apply_pass(configs)
    dut.seq_process_start.value = 1
    await FallingEdge(dut.clk)
    dut.seq_process_start.value = 0
    await falling_edges(dut, 150)
    await env.reset(cycles=3)

    # Apply in the first cycle after reset, before the init stream
    await env.apply_pass(configs[:1])
    await env.init_stream()
    assert not env.done_cycles, "fg_done from the aborted PROCESS"
    configs = [env.random_config() for _ in range(env.channels)]
    await env.apply_pass(configs)
    await env.process()
    env.check_frame()


@cocotb.test()
async def test_capacity(dut):
    """Cycles per channel-frame at the longest tail with no backpressure."""
    env = await start(dut, test_seed() + 67)
    tail = env.tail_max
    taps = 64 * tail
    configs = [env.random_config(tail=tail) for _ in range(env.channels)]
    for channel in range(env.channels):
        configs[channel]["bypass"] = False
        configs[channel]["mute"] = False
        env.load_channel(channel)
    await env.apply_pass(configs)
    totals = []
    gaps = []
    for _ in range(2):
        cycles = await env.process()
        env.check_frame()
        totals.append(cycles)
        accepts = [f["cycle"] for f in env.frames]
        gaps += [b - a for a, b in zip(accepts, accepts[1:])]
    per_frame = max(totals) / env.channels
    steady = max(gaps)
    dut._log.info(
        "capacity: %d channels x %d taps, PROCESS %d cycles, "
        "%.1f cycles per channel-frame, steady state %d",
        env.channels, taps, max(totals), per_frame, steady)
    out = os.environ.get("SLEC_FG_CAPACITY_FILE")
    if out:
        Path(out).write_text(
            f"channels {env.channels}\ntaps {taps}\nprocess_cycles {max(totals)}\n"
            f"per_channel_frame {per_frame:.2f}\nsteady_state {steady}\n")
    assert steady <= taps // 2 + 4, f"steady state {steady} cycles per channel-frame"
    if taps == 1024:
        assert per_frame <= 560, f"{per_frame} cycles per channel-frame"
