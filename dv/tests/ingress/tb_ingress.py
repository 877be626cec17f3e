# =============================================================================
# tb_ingress.py
# Cocotb tests of slec_ingress
# =============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model_ingress import (
    EV_LATE, EV_MISSING, FRAME_BEATS, LAW_ALAW, LAW_LINEAR, LAW_ULAW,
    STREAM_RIN, STREAM_SIN, IngressModel,
)

HKIND_FRAME = 0
HKIND_LOST = 1
HKIND_SILENT = 2
PASS_CODES = (EV_LATE, EV_MISSING)
TIMEOUT = 5000
TREADY_LOW_LIMIT = 16
RX_PASS_FLOOR = 40
# Cycles after rx_done in which both ports must stay open
OPEN_CYCLES = 4
# SLEC_SEED_OFFSET moves every test to other fixed seeds for longer runs. Cover
# points are required only on the default seeds, which CI runs.
SEED_OFFSET = int(os.environ.get("SLEC_SEED_OFFSET", "0"))
COVER_POINTS = ("zero_hit_hold", "zero_hit_job", "zero_direct", "late_take", "range_take",
                "move_complete")


# -----------------------------------------------------------------------------
# Agents, driven once per clock edge
# -----------------------------------------------------------------------------
class StreamAgent:
    """AXI4-Stream source with optional random gaps between beats."""

    def __init__(self, bench, prefix, rng):
        self.bench = bench
        self.rng = rng
        self.tdata = getattr(bench.dut, f"s_axis_{prefix}_tdata")
        self.tuser = getattr(bench.dut, f"s_axis_{prefix}_tuser")
        self.tlast = getattr(bench.dut, f"s_axis_{prefix}_tlast")
        self.tvalid = getattr(bench.dut, f"s_axis_{prefix}_tvalid")
        self.items = deque()
        self.gap_prob = 0.0
        self.gap = 0
        self.driving = False

    def clear(self):
        self.items.clear()
        self.driving = False
        self.gap = 0

    def idle(self):
        return not self.items and not self.driving

    def on_edge(self, accepted):
        if self.driving and accepted:
            self.driving = False
            self.items.popleft()
            if self.gap_prob and self.rng.random() < self.gap_prob:
                self.gap = self.rng.randint(1, 4)
        while self.items and self.items[0][0] == "wait":
            if self.items[0][1]():
                self.items.popleft()
            else:
                break
        if not self.driving and self.gap:
            self.gap -= 1
        elif not self.driving and self.items and self.items[0][0] == "beat":
            self.driving = True
        if self.driving:
            _, data, tuser, tlast = self.items[0]
            self.tdata.value = data
            self.tuser.value = tuser
            self.tlast.value = int(tlast)
            self.tvalid.value = 1
        else:
            self.tvalid.value = 0
            self.tdata.value = self.rng.getrandbits(32)
            self.tuser.value = self.rng.getrandbits(9)
            self.tlast.value = self.rng.getrandbits(1)


class PortAgent:
    """Send-in read port requester; responses are paired in request order."""

    def __init__(self, bench, prefix, rng):
        self.bench = bench
        self.rng = rng
        self.prefix = prefix
        self.req_valid = getattr(bench.dut, f"{prefix}_sin_req_valid")
        self.req_channel = getattr(bench.dut, f"{prefix}_sin_req_channel")
        self.requests = deque()
        self.outstanding = deque()
        self.responses = []
        self.driving = False
        self.gap_prob = 0.3

    def on_edge(self, accepted):
        if self.driving and accepted:
            self.outstanding.append(self.requests.popleft())
            self.driving = False
        if not self.driving and self.requests and self.rng.random() >= self.gap_prob:
            self.driving = True
        self.req_valid.value = int(self.driving)
        self.req_channel.value = self.requests[0][1] if self.driving else 0


class PulseAgent:
    """Per-cycle drive of the sequencer and reception pass inputs."""

    PULSES = ("seq_tick", "seq_rx_start", "seq_hist_start", "rxcfg_valid", "rxcfg_last",
              "init_valid")

    def __init__(self, bench):
        self.bench = bench
        self.steps = deque()

    def on_edge(self):
        dut = self.bench.dut
        step = self.steps.popleft() if self.steps else {}
        for name in self.PULSES:
            if name not in step:
                getattr(dut, name).value = 0
        for name, value in step.items():
            if not name.startswith("_"):
                getattr(dut, name).value = value
        return step


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.n = int(dut.NUM_CHANNELS.value)
        self.rng = random.Random(seed)
        self.model = IngressModel(self.n)
        self.rin = StreamAgent(self, "rin", self.rng)
        self.sin = StreamAgent(self, "sin", self.rng)
        self.fg = PortAgent(self, "fg", self.rng)
        self.bg = PortAgent(self, "bg", self.rng)
        self.pulses = PulseAgent(self)
        self.hist_ready_prob = 1.0
        self.ev_ready_prob = 1.0
        self.ev_hold_low = 0
        self.sample = None
        self.cycle = 0
        self.period = 0
        self.rx_done_count = 0
        self.rx_done_cycles = []
        self.rx_start_count = 0
        self.closed_at_done = []
        self.rx_started = False
        self.rx_window = False
        self.tick_log = []
        self.release_cycle = 0
        self.in_reset = True
        self.hist_writes = []
        self.hist_advance = 0
        self.hist_done = 0
        self.levels = []
        self.events = []
        self.frames_ended = {"rin": 0, "sin": 0}
        self.tready_low = {"rin": 0, "sin": 0}
        self.tready_low_max = {"rin": 0, "sin": 0}
        self.cover = {}
        self.strict_cover = SEED_OFFSET == 0
        self.tick_cycle = 0
        self.rx_done_cycle = 0
        self.pass_cycles_max = 0
        self.errors = []

    # -------------------------------------------------------------------------
    # Clock loop
    # -------------------------------------------------------------------------
    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            s = self.sample or {}
            self.rin.on_edge(s.get("rin_fire", False))
            self.sin.on_edge(s.get("sin_fire", False))
            self.fg.on_edge(s.get("fg_fire", False))
            self.bg.on_edge(s.get("bg_fire", False))
            step = self.pulses.on_edge()
            if step.get("_release"):
                self.ev_hold_low = 0
                self.release_cycle = self.cycle
            dut.hist_wr_ready.value = int(self.rng.random() < self.hist_ready_prob)
            if self.ev_hold_low:
                self.ev_hold_low -= 1
                dut.ev_ready.value = 0
            else:
                dut.ev_ready.value = int(self.rng.random() < self.ev_ready_prob)
            await ReadOnly()
            self.observe()

    def observe(self):
        dut = self.dut
        s = {}
        for name in ("rin", "sin"):
            valid = int(getattr(dut, f"s_axis_{name}_tvalid").value)
            ready = int(getattr(dut, f"s_axis_{name}_tready").value)
            s[f"{name}_fire"] = bool(valid and ready)
            s[f"{name}_ready"] = ready
        s["fg_fire"] = bool(int(dut.fg_sin_req_valid.value) and int(dut.fg_sin_req_ready.value))
        s["bg_fire"] = bool(int(dut.bg_sin_req_valid.value) and int(dut.bg_sin_req_ready.value))
        self.sample = s
        rst_n = int(dut.rst_n.value)
        busy = int(dut.init_busy.value)
        tick = int(dut.seq_tick.value)

        done_before = self.rx_done_cycle == self.cycle - 1 and self.rx_done_count

        # TREADY may rise in the cycle that shows rx_done
        if int(dut.rx_done.value):
            self.rx_done_cycle = self.cycle
            self.rx_done_count += 1
            self.rx_done_cycles.append(self.cycle)
            self.closed_at_done = [name for name in ("rin", "sin") if not s[f"{name}_ready"]]
            self.rx_window = False

        # Stream beats and ticks, in the order the design sees them
        for stream, name in ((STREAM_RIN, "rin"), (STREAM_SIN, "sin")):
            if (not rst_n or busy) and s[f"{name}_ready"]:
                self.errors.append(f"cycle {self.cycle}: {name} TREADY high in reset or init")
            if s[f"{name}_fire"]:
                if self.rx_window:
                    self.errors.append(f"cycle {self.cycle}: {name} beat during reception pass")
                tdata = int(getattr(dut, f"s_axis_{name}_tdata").value)
                tuser = int(getattr(dut, f"s_axis_{name}_tuser").value)
                tlast = int(getattr(dut, f"s_axis_{name}_tlast").value)
                self.model.beat(stream, self.period, tdata, tuser, tlast)
                self.frames_ended[name] += tlast
            active = rst_n and not busy and not self.rx_window and self.period > 0
            if active and not s[f"{name}_ready"]:
                self.tready_low[name] += 1
                self.tready_low_max[name] = max(self.tready_low_max[name],
                                                self.tready_low[name])
            else:
                self.tready_low[name] = 0
        # A tick that meets the reception pass of the previous one opens no
        # period and starts no pass
        if tick:
            self.tick_log.append({"cycle": self.cycle, "stale": self.rx_window,
                                  "place": self.tick_place(done_before)})
            if not self.rx_window:
                self.tick_cycle = self.cycle
                self.period += 1
                self.rx_window = True
                self.rx_started = False
                self.model.tick(self.period)
        if int(dut.seq_rx_start.value):
            self.rx_start_count += 1
            self.rx_started = True

        # Cover points inside the receivers
        for unit in (dut.u_rin, dut.u_sin):
            hits = [name for name in COVER_POINTS if int(getattr(unit, name).value)]
            if int(unit.zero_hit_hold.value) and int(unit.engine_take.value):
                hits.append("zero_at_take")
            if int(unit.assembly_complete_reg.value) and tick:
                hits.append("complete_at_tick")
            for name in hits:
                self.cover[name] = self.cover.get(name, 0) + 1

        # Outputs
        if int(dut.hist_wr_valid.value) and int(dut.hist_wr_ready.value):
            self.hist_writes.append((int(dut.hist_wr_channel.value), int(dut.hist_wr_data.value)))
        if int(dut.hist_advance.value):
            self.hist_advance += 1
        if int(dut.hist_done.value):
            self.hist_done += 1
        if int(dut.fst_valid.value):
            self.levels.append((int(dut.fst_channel.value), int(dut.fst_x_level.value),
                                int(dut.fst_z_level.value), int(dut.fst_x_data.value),
                                int(dut.fst_z_data.value)))
        if int(dut.ev_valid.value) and int(dut.ev_ready.value):
            self.events.append((int(dut.ev_channel.value), int(dut.ev_stream.value),
                                int(dut.ev_code.value)))
        if int(dut.fg_sin_rsp_valid.value):
            self.take_response(self.fg, int(dut.fg_sin_rsp_z.value),
                               int(dut.fg_sin_rsp_raw.value), int(dut.fg_sin_rsp_flags.value))
        if int(dut.bg_sin_rsp_valid.value):
            self.take_response(self.bg, int(dut.bg_sin_rsp_z.value), None,
                               int(dut.bg_sin_rsp_flags.value))

    def tick_place(self, done_before):
        """Where a tick falls in the reception pass, for placing stimulus."""
        dut = self.dut
        drained = int(dut.rin_drained.value) and int(dut.sin_drained.value)
        if int(dut.rx_done.value):
            return "rx_done"
        if done_before:
            return "after rx_done"
        if int(dut.rx_finish.value):
            return "pass finish"
        if int(dut.rxcfg_valid.value):
            return "last channel" if int(dut.rxcfg_last.value) else "listing"
        if int(dut.rx_last_reg.value) and not drained:
            return "draining"
        if self.rx_window and not self.rx_started:
            return "before start"
        return "open"

    def take_response(self, port, z, raw, flags):
        if not port.outstanding:
            self.errors.append(f"cycle {self.cycle}: {port.prefix} response without request")
            return
        period, channel = port.outstanding.popleft()
        port.responses.append((period, channel, z, raw, flags))

    # -------------------------------------------------------------------------
    # Waiting
    # -------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, what, limit=TIMEOUT):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"time-out waiting for {what} at cycle {self.cycle}")

    # -------------------------------------------------------------------------
    # Reset and initialization stream
    # -------------------------------------------------------------------------
    async def reset(self):
        dut = self.dut
        self.in_reset = True
        self.rin.clear()
        self.sin.clear()
        dut.rst_n.value = 0
        dut.init_busy.value = 1
        await self.cycles(4)
        dut.rst_n.value = 1
        await self.cycles(2)
        for index in range(self.n):
            self.pulses.steps.append({"init_valid": 1, "init_index": index})
        self.pulses.steps.append({})
        await self.until(lambda: not self.pulses.steps, "init stream")
        await self.cycles(1)
        dut.init_busy.value = 0
        self.model = IngressModel(self.n)
        self.period = 0
        self.rx_window = False
        self.in_reset = False

    # -------------------------------------------------------------------------
    # Sequencer and reception pass
    # -------------------------------------------------------------------------
    def bank(self, period):
        return period % 3

    def pass_steps(self, period, cfg, gap=2, start_delay=0):
        """Steps of the tick that opens period and of its reception pass."""
        bank = self.bank(period)
        start = {"seq_rx_start": 1, "seq_rx_rin_bank": bank, "seq_rx_sin_bank": bank}
        if start_delay:
            steps = [{"seq_tick": 1}] + [{} for _ in range(start_delay - 1)] + [start]
        else:
            steps = [dict(start, seq_tick=1)]
        steps += [{} for _ in range(gap)]
        for channel in range(self.n):
            c = cfg.get(channel)
            steps.append({"rxcfg_valid": 1, "rxcfg_channel": channel,
                          "rxcfg_enable": int(bool(c and c["enable"])),
                          "rxcfg_law": c["law"] if c else 0,
                          "rxcfg_hpf": int(bool(c and c["hpf"])),
                          "rxcfg_new_call": int(bool(c and c["new_call"])),
                          "rxcfg_last": int(channel == self.n - 1)})
        return steps

    async def tick(self, cfg, gap=2, start_delay=0):
        """Open the next period with the given reception configuration."""
        period = self.period + 1
        self.model.set_cfg(period, cfg)
        self.pulses.steps.extend(self.pass_steps(period, cfg, gap, start_delay))
        done = self.rx_done_count
        await self.until(lambda: self.rx_done_count > done, "rx_done")
        assert self.period == period
        spent = self.rx_done_cycle - self.tick_cycle - start_delay
        self.pass_cycles_max = max(self.pass_cycles_max, spent)
        if self.ev_ready_prob == 1.0 and not self.ev_hold_low:
            assert spent <= max(self.n + 8, RX_PASS_FLOOR), \
                f"reception pass took {spent} cycles from the tick"

    async def run_steps(self, steps, what):
        """Drive steps, then wait for the end of every reception pass started."""
        self.pulses.steps.extend(steps)
        await self.until(lambda: not self.pulses.steps, "sequencer steps")
        await self.cycles(1)
        await self.until(lambda: self.rx_done_count >= self.rx_start_count,
                         f"end of the reception pass after {what}", limit=4 * self.n + 100)
        assert self.rx_done_count == self.rx_start_count, \
            f"{self.rx_done_count} rx_done for {self.rx_start_count} passes after {what}"

    async def check_open(self, what):
        """Both ports hold TREADY high from the cycle of the last rx_done."""
        assert not self.closed_at_done, \
            f"cycle {self.rx_done_cycle}: {self.closed_at_done} TREADY low at rx_done after {what}"
        for _ in range(OPEN_CYCLES):
            await self.cycles(1)
            closed = [name for name in ("rin", "sin") if not self.sample[f"{name}_ready"]]
            assert not closed, f"cycle {self.cycle}: {closed} TREADY low after {what}"

    # -------------------------------------------------------------------------
    # History pass
    # -------------------------------------------------------------------------
    async def hist_pass(self, kind, rin_bank, sin_bank):
        self.hist_writes = []
        self.levels = []
        advance = self.hist_advance
        done = self.hist_done
        self.pulses.steps.append({"seq_hist_start": 1, "seq_hist_kind": kind,
                                  "seq_hist_rin_bank": rin_bank})
        self.dut.seq_process_sin_bank.value = sin_bank
        await self.until(lambda: self.hist_done > done, "hist_done")
        assert self.hist_advance == advance + 1, "hist_advance missing before hist_done"
        return self.hist_writes, self.levels

    async def frame_pass(self, period):
        bank = self.bank(period)
        writes, levels = await self.hist_pass(HKIND_FRAME, bank, bank)
        exp_writes, exp_levels, exp_events = self.model.frame_pass(period)
        assert writes == exp_writes, f"period {period}: history words\n{writes}\n{exp_writes}"
        assert levels == exp_levels, f"period {period}: levels\n{levels}\n{exp_levels}"
        self.expected_pass_events += exp_events

    async def read_ports(self, period, channels=None):
        channels = list(range(self.n)) if channels is None else channels
        fg_list = channels[:]
        bg_list = channels[:]
        self.rng.shuffle(fg_list)
        self.rng.shuffle(bg_list)
        self.fg.responses = []
        self.bg.responses = []
        self.fg.requests.extend((period, c) for c in fg_list)
        self.bg.requests.extend((period, c) for c in bg_list)
        await self.until(lambda: len(self.fg.responses) == len(fg_list) and
                         len(self.bg.responses) == len(bg_list), "read port responses")
        for port in (self.fg, self.bg):
            for p, channel, z, raw, flags in port.responses:
                exp_z, exp_raw, exp_flags = self.model.read_port(p, channel)
                assert z == exp_z, f"{port.prefix} z period {p} ch {channel}: {z:x} {exp_z:x}"
                assert flags == exp_flags, \
                    f"{port.prefix} flags period {p} ch {channel}: {flags:x} {exp_flags:x}"
                if raw is not None:
                    assert raw == exp_raw, \
                        f"{port.prefix} raw period {p} ch {channel}: {raw:x} {exp_raw:x}"

    # -------------------------------------------------------------------------
    # Frame stimulus
    # -------------------------------------------------------------------------
    def linear_samples(self, style):
        if style == "extreme":
            return [self.rng.choice([-32768, 32767, -32767, 0]) for _ in range(8)]
        if style == "dc":
            base = self.rng.randint(-20000, 20000)
            return [max(-32768, min(32767, base + self.rng.randint(-300, 300)))
                    for _ in range(8)]
        return [self.rng.randint(-32768, 32767) for _ in range(8)]

    def frame_beats(self, law, channel, style="random"):
        if law == LAW_LINEAR:
            samples = [s & 0xFFFF for s in self.linear_samples(style)]
            datas = [samples[2 * k] | (samples[2 * k + 1] << 16) for k in range(4)]
        else:
            codes = [self.rng.getrandbits(8) for _ in range(8)]
            datas = [sum(codes[4 * k + j] << (8 * j) for j in range(4)) for k in range(2)]
        return [("beat", d, channel, k == len(datas) - 1) for k, d in enumerate(datas)]

    def beats_of(self, count, channel, last=True):
        return [("beat", self.rng.getrandbits(32), channel, last and k == count - 1)
                for k in range(count)]

    def check_errors(self):
        assert not self.errors, "\n".join(self.errors[:20])

    def check_events(self):
        for stream in (STREAM_RIN, STREAM_SIN):
            seen = [(code, ch) for ch, st, code in self.events
                    if st == stream and code not in PASS_CODES]
            expected = self.model.streams[stream].events
            assert seen == expected, f"stream {stream} events\n{seen}\n{expected}"
        seen = [e for e in self.events if e[2] in PASS_CODES]
        assert seen == self.expected_pass_events, \
            f"pass events\n{seen}\n{self.expected_pass_events}"


async def start(dut, seed):
    bench = Bench(dut, seed + 1000 * SEED_OFFSET)
    bench.expected_pass_events = []
    dut.rst_n.value = 0
    dut.init_busy.value = 1
    for name in ("seq_tick", "seq_rx_start", "seq_hist_start", "rxcfg_valid", "init_valid",
                 "fg_sin_req_valid", "bg_sin_req_valid", "s_axis_rin_tvalid",
                 "s_axis_sin_tvalid"):
        getattr(dut, name).value = 0
    for name in ("seq_rx_rin_bank", "seq_rx_sin_bank", "seq_hist_rin_bank",
                 "seq_process_sin_bank", "seq_hist_kind", "init_index", "rxcfg_channel",
                 "rxcfg_enable", "rxcfg_law", "rxcfg_hpf", "rxcfg_new_call", "rxcfg_last"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    cocotb.start_soon(bench.loop())
    await bench.reset()
    return bench


def random_cfg(bench, new_call_all=False, enable_prob=0.85, laws=(0, 1, 2)):
    cfg = {}
    for channel in range(bench.n):
        cfg[channel] = {"enable": bench.rng.random() < enable_prob,
                        "law": bench.rng.choice(laws),
                        "hpf": bench.rng.random() < 0.6,
                        "new_call": new_call_all or bench.rng.random() < 0.1}
    return cfg


def keep_cfg(previous, bench, change_prob=0.15):
    cfg = {}
    for channel, c in previous.items():
        c = dict(c, new_call=False)
        if bench.rng.random() < change_prob:
            c["law"] = bench.rng.choice((LAW_LINEAR, LAW_ALAW, LAW_ULAW))
        if bench.rng.random() < change_prob:
            c["hpf"] = not c["hpf"]
        if bench.rng.random() < 0.05:
            was = c["enable"]
            c["enable"] = not was
            c["new_call"] = not was
        cfg[channel] = c
    return cfg


async def finish(bench, cfg):
    """Close the last period, commit it and compare every event."""
    await bench.tick(cfg)
    await bench.frame_pass(bench.period - 1)
    await bench.read_ports(bench.period - 1)
    bench.ev_ready_prob = 1.0
    await bench.cycles(40)
    bench.check_events()
    bench.check_errors()
    bench.dut._log.info("longest reception pass from the tick: %d cycles",
                        bench.pass_cycles_max)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_laws_and_filter(dut):
    """All three laws, mixed per channel, HPF on and off, random gaps."""
    bench = await start(dut, 11)
    bench.rin.gap_prob = 0.3
    bench.sin.gap_prob = 0.3
    cfg = random_cfg(bench, new_call_all=True)
    for _ in range(8):
        await bench.tick(cfg)
        period = bench.period
        for agent in (bench.rin, bench.sin):
            order = list(range(bench.n))
            bench.rng.shuffle(order)
            for channel in order:
                if bench.rng.random() < 0.9:
                    style = bench.rng.choice(["random", "dc", "extreme"])
                    agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel, style))
        if period > 1:
            await bench.frame_pass(period - 1)
            await bench.read_ports(period - 1)
        await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")
        await bench.cycles(20)
        cfg = keep_cfg(cfg, bench)
    await finish(bench, cfg)
    for name in ("rin", "sin"):
        assert bench.tready_low_max[name] <= TREADY_LOW_LIMIT, \
            f"{name} TREADY low for {bench.tready_low_max[name]} cycles"


@cocotb.test()
async def test_back_to_back(dut):
    """Back-to-back beats, several frames per channel, TREADY gaps bounded."""
    bench = await start(dut, 12)
    cfg = random_cfg(bench, new_call_all=True, enable_prob=1.0)
    for _ in range(4):
        await bench.tick(cfg)
        period = bench.period
        start_cycle = bench.cycle
        frames = 0
        for agent in (bench.rin, bench.sin):
            for channel in range(bench.n):
                agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel))
                frames += 1
        if period > 1:
            await bench.frame_pass(period - 1)
            await bench.read_ports(period - 1)
        await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")
        spent = bench.cycle - start_cycle
        assert spent <= 20 * bench.n, f"{frames} frames took {spent} cycles"
        cfg = keep_cfg(cfg, bench, change_prob=0.3)
    await finish(bench, cfg)
    for name in ("rin", "sin"):
        assert bench.tready_low_max[name] <= TREADY_LOW_LIMIT, \
            f"{name} TREADY low for {bench.tready_low_max[name]} cycles"
    dut._log.info("longest TREADY low %s", bench.tready_low_max)


@cocotb.test()
async def test_input_errors(dut):
    """Malformed, out-of-range, disabled, duplicate, late and missing frames."""
    bench = await start(dut, 13)
    bench.rin.gap_prob = 0.2
    bench.sin.gap_prob = 0.2
    cfg = random_cfg(bench, new_call_all=True, enable_prob=0.75)
    for _ in range(10):
        await bench.tick(cfg, start_delay=bench.rng.choice([0, 0, 1, 3, 6]))
        period = bench.period
        late_items = {}
        for agent in (bench.rin, bench.sin):
            order = list(range(bench.n)) * 2
            bench.rng.shuffle(order)
            items = []
            for channel in order:
                law = cfg[channel]["law"]
                need = FRAME_BEATS[law]
                choice = bench.rng.random()
                if choice < 0.45:
                    items += bench.frame_beats(law, channel)
                elif choice < 0.52:
                    items += bench.beats_of(bench.rng.choice([1, 3, 6 - need]), channel)
                elif choice < 0.58:
                    items += bench.beats_of(bench.rng.randint(5, 9), channel)
                elif choice < 0.64:
                    other = (channel + 1) % bench.n
                    items += bench.beats_of(bench.rng.randint(1, need), channel, last=False)
                    items += bench.frame_beats(cfg[other]["law"], other)
                elif choice < 0.70:
                    items += bench.beats_of(need, bench.rng.randint(bench.n, 511))
                elif choice < 0.74:
                    items += bench.beats_of(bench.rng.randint(1, 5), bench.n + channel,
                                            last=False)
                    items += bench.beats_of(1, bench.n + channel + 1)
            agent.items.extend(items)
            if bench.rng.random() < 0.7:
                channel = bench.rng.randrange(bench.n)
                law = cfg[channel]["law"]
                beats = bench.frame_beats(law, channel)
                cut = bench.rng.randint(1, len(beats) - 1)
                late_items[agent] = (beats[:cut], beats[cut:])
        if period > 1:
            await bench.frame_pass(period - 1)
            await bench.read_ports(period - 1)
        await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")
        for agent, (head, tail) in late_items.items():
            agent.items.extend(head)
            agent.items.append(("wait", lambda p=period: bench.period > p))
            agent.items.extend(tail)
        await bench.until(lambda: all(not a.items or a.items[0][0] == "wait"
                                      for a in (bench.rin, bench.sin)), "late frame heads")
        await bench.cycles(6)
        cfg = keep_cfg(cfg, bench, change_prob=0.2)
    await finish(bench, cfg)
    dut._log.info("cover %s", bench.cover)
    for name in ("late_take", "range_take", "move_complete"):
        assert bench.cover.get(name, 0) or not bench.strict_cover, \
            f"{name} never reached: {bench.cover}"


@cocotb.test()
async def test_pass_kinds_and_backpressure(dut):
    """FRAME, LOST and SILENT passes with history and event backpressure."""
    bench = await start(dut, 14)
    bench.rin.gap_prob = 0.5
    bench.sin.gap_prob = 0.5
    bench.hist_ready_prob = 0.5
    bench.ev_ready_prob = 0.4
    cfg = random_cfg(bench, new_call_all=True, enable_prob=0.9)
    for _ in range(7):
        await bench.tick(cfg)
        period = bench.period
        for agent in (bench.rin, bench.sin):
            for channel in range(bench.n):
                if bench.rng.random() < 0.6:
                    agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel))
                if bench.rng.random() < 0.1:
                    agent.items.extend(bench.beats_of(3, channel))
        if period > 2:
            old = period - 2
            bank = bench.bank(old)
            writes, levels = await bench.hist_pass(HKIND_LOST, bank, bench.bank(period - 1))
            expect, events = bench.model.lost_pass(old)
            assert writes == expect, f"LOST pass of period {old}"
            assert levels == [], "LOST pass sent frame levels"
            bench.expected_pass_events += events
            writes, levels = await bench.hist_pass(HKIND_SILENT, bank, bench.bank(period - 1))
            assert writes == [(c, 0) for c in range(bench.n)], "SILENT pass data"
            assert levels == [], "SILENT pass sent frame levels"
        if period > 1:
            # One event fits in the output register, so a stall needs two
            stall = period == 4 and len(bench.model.frame_pass(period - 1)[2]) >= 2
            assert stall or period != 4 or not bench.strict_cover, "no events to hold back"
            if stall:
                bench.ev_hold_low = 300
                pass_start = bench.cycle
            await bench.frame_pass(period - 1)
            if stall:
                assert bench.cycle - pass_start >= 200, "pass did not wait for ev_ready"
            await bench.read_ports(period - 1)
        await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")
        await bench.cycles(10)
        cfg = keep_cfg(cfg, bench)
    await finish(bench, cfg)


@cocotb.test()
async def test_lost_pass_events(dut):
    """A LOST pass raises the receive-in LATE and MISSING events of its bank."""
    bench = await start(dut, 19)
    cfg = {c: {"enable": True, "law": LAW_LINEAR, "hpf": False, "new_call": True}
           for c in range(bench.n)}
    late, rin_missing, sin_missing = 1, 2, 3
    await bench.tick(cfg)
    cfg = {c: dict(v, new_call=False) for c, v in cfg.items()}

    # Channel 1 receive-in ends after the tick
    for agent, absent in ((bench.rin, rin_missing), (bench.sin, sin_missing)):
        for channel in range(bench.n):
            if channel not in (late, absent):
                agent.items.extend(bench.frame_beats(LAW_LINEAR, channel))
    bench.sin.items.extend(bench.frame_beats(LAW_LINEAR, late))
    beats = bench.frame_beats(LAW_LINEAR, late)
    bench.rin.items.extend(beats[:2])
    bench.rin.items.append(("wait", lambda: bench.period > 1))
    bench.rin.items.extend(beats[2:])
    await bench.until(lambda: bench.sin.idle() and bench.rin.items[0][0] == "wait",
                      "frames before the tick")
    await bench.cycles(6)
    await bench.tick(cfg)
    await bench.until(lambda: bench.rin.idle(), "late frame")

    # Send-in flags of the bank are not events of a LOST pass
    writes, levels = await bench.hist_pass(HKIND_LOST, bench.bank(1), bench.bank(2))
    expect, events = bench.model.lost_pass(1)
    assert writes == expect, "LOST pass history words"
    assert levels == [], "LOST pass sent frame levels"
    assert events == [(late, STREAM_RIN, EV_LATE), (rin_missing, STREAM_RIN, EV_MISSING)]
    bench.expected_pass_events += events
    await bench.cycles(4)
    seen = [event for event in bench.events if event[2] in PASS_CODES]
    assert seen == events, f"LOST pass events {seen}"
    await finish(bench, cfg)


@cocotb.test()
async def test_commit_budget(dut):
    """FRAME pass with every frame missing stays within four cycles per channel."""
    bench = await start(dut, 15)
    cfg = {c: {"enable": True, "law": LAW_ALAW, "hpf": True, "new_call": True}
           for c in range(bench.n)}
    await bench.tick(cfg)
    await bench.tick(dict((c, dict(v, new_call=False)) for c, v in cfg.items()))
    begin = bench.cycle
    await bench.frame_pass(1)
    spent = bench.cycle - begin
    assert spent <= 4 * bench.n + 12, f"FRAME pass took {spent} cycles for {bench.n} channels"
    dut._log.info("FRAME pass with all frames missing: %d cycles", spent)
    await finish(bench, cfg)


@cocotb.test()
async def test_new_call_at_tick(dut):
    """New calls at a tick that meets frames still waiting to be filtered."""
    bench = await start(dut, 17)
    cfg = random_cfg(bench, new_call_all=True, enable_prob=1.0)
    for round_index in range(24):
        await bench.tick(cfg, gap=bench.rng.randint(1, 4))
        period = bench.period
        ended = dict(bench.frames_ended)
        for agent in (bench.rin, bench.sin):
            for channel in bench.rng.sample(range(bench.n), bench.n):
                agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel))
        if period > 1:
            await bench.frame_pass(period - 1)
            await bench.read_ports(period - 1)
        target = bench.n - 2 - round_index % 3
        await bench.until(lambda: bench.frames_ended["rin"] - ended["rin"] >= target and
                          bench.frames_ended["sin"] - ended["sin"] >= target, "frames ended")
        await bench.cycles(bench.rng.randint(0, 12))
        cfg = {c: dict(v, new_call=True, hpf=True) for c, v in cfg.items()}
    await bench.tick(cfg)
    await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")
    await finish(bench, cfg)
    dut._log.info("cover %s", bench.cover)
    for name in ("zero_hit_hold", "zero_hit_job", "zero_at_take"):
        assert bench.cover.get(name, 0) or not bench.strict_cover, \
            f"new call never reached {name}: {bench.cover}"


@cocotb.test()
async def test_abort_at_tick(dut):
    """A TUSER change and a one-beat frame that wait for the engine across a tick."""
    bench = await start(dut, 18)
    cfg = {c: {"enable": True, "law": LAW_LINEAR, "hpf": True, "new_call": True}
           for c in range(bench.n)}
    aborted, single = 2, 3
    for round_index in range(8):
        await bench.tick(cfg)
        period = bench.period
        if period > 1:
            await bench.frame_pass(period - 1)
            await bench.read_ports(period - 1)
        ended = dict(bench.frames_ended)
        for agent in (bench.rin, bench.sin):
            agent.items.extend(bench.frame_beats(cfg[0]["law"], 0))
            agent.items.extend(bench.frame_beats(cfg[1]["law"], 1))
            agent.items.extend(bench.beats_of(2, aborted, last=False))
            agent.items.extend(bench.beats_of(1, single))
        await bench.until(lambda: bench.frames_ended["rin"] - ended["rin"] >= 3 and
                          bench.frames_ended["sin"] - ended["sin"] >= 3, "frames ended")
        cfg = {c: dict(v, new_call=False) for c, v in cfg.items()}
        for channel in (aborted, single):
            enable = (round_index % 2 == 1)
            cfg[channel] = dict(cfg[channel], enable=enable, new_call=enable)
    await finish(bench, cfg)
    dut._log.info("cover %s", bench.cover)
    assert bench.cover.get("complete_at_tick", 0) or not bench.strict_cover, \
        f"no one-beat frame met a tick: {bench.cover}"


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset with frames in flight, then normal operation from the first cycle."""
    bench = await start(dut, 16)
    cfg = random_cfg(bench, new_call_all=True, enable_prob=1.0)
    await bench.tick(cfg)
    for agent in (bench.rin, bench.sin):
        for channel in range(bench.n):
            agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel))
    await bench.cycles(bench.rng.randint(5, 15))
    await bench.reset()
    bench.expected_pass_events = []
    bench.events = []
    bench.errors = []

    # Beats offered from the first cycle after the stream ends
    cfg = random_cfg(bench, new_call_all=True, enable_prob=1.0)
    for agent in (bench.rin, bench.sin):
        for channel in range(bench.n):
            agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel))
    await bench.cycles(5)
    assert bench.model.streams[0].events == [] and bench.period == 0
    await bench.tick(cfg)
    await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")
    cfg = keep_cfg(cfg, bench)
    await bench.tick(cfg)
    await bench.frame_pass(1)
    await bench.read_ports(1)
    await finish(bench, cfg)


# -----------------------------------------------------------------------------
# Ticks that meet a reception pass
# -----------------------------------------------------------------------------
# Second ticks, in cycles after the step that carries rxcfg_last. With the
# receivers drained the pass finishes in the next cycle and shows rx_done in
# the one after, so the last two offsets find the ports open.
PASS_END_TICKS = {-1: "listing", 0: "last channel", 1: "pass finish", 2: "rx_done",
                  3: "after rx_done"}
MEETS_PASS = ("before start", "listing", "last channel", "draining", "pass finish")

# One-beat frames behind a stalled event output. The first event waits in the
# output register, the second in the receiver, and the third drop holds the
# engine, so the receivers do not drain.
STALLED_FRAMES = 3
# Cycles from the last channel of the pass to the release of the events
RELEASE_AFTER_LAST = 6


def place_tick(steps, index, step):
    """Merge step into steps at index, padding with idle cycles."""
    steps += [{} for _ in range(index + 1 - len(steps))]
    steps[index] = dict(steps[index], **step)
    return steps


def check_ticks(bench, since, place):
    """The second tick landed where it was aimed, and only a tick that
    found the ports open started a period."""
    log = bench.tick_log[since:]
    assert len(log) == 2, f"{len(log)} ticks"
    assert log[1]["place"] == place, f"tick aimed at {place} fell at {log[1]['place']}"
    assert not log[0]["stale"], "first tick met a pass"
    assert log[1]["stale"] == (place in MEETS_PASS), f"tick at {place}: {log[1]}"


def check_pass_times(bench, since):
    """Every pass ended within its bound from the tick that started it."""
    taken = [entry["cycle"] for entry in bench.tick_log[since:] if not entry["stale"]]
    for tick, done in zip(taken, bench.rx_done_cycles[-len(taken):]):
        spent = done - tick
        assert spent <= max(bench.n + 8, RX_PASS_FLOOR), \
            f"reception pass took {spent} cycles from the tick at cycle {tick}"


async def offer_frames(bench, cfg, skip=()):
    for agent in (bench.rin, bench.sin):
        for channel in range(bench.n):
            if channel not in skip:
                agent.items.extend(bench.frame_beats(cfg[channel]["law"], channel))
    await bench.until(lambda: bench.rin.idle() and bench.sin.idle(), "streams idle")


@cocotb.test()
async def test_tick_at_pass_end(dut):
    """Ticks from the last channel of a reception pass to the cycle after rx_done."""
    bench = await start(dut, 21)
    cfg = random_cfg(bench, new_call_all=True, enable_prob=1.0)
    await bench.tick(cfg)
    cfg = keep_cfg(cfg, bench)
    for offset, place in PASS_END_TICKS.items():
        since = len(bench.tick_log)
        period = bench.period + 1
        bench.model.set_cfg(period, cfg)
        steps = bench.pass_steps(period, cfg)
        second = len(steps) - 1 + offset
        if place in MEETS_PASS:
            place_tick(steps, second, {"seq_tick": 1})
        else:
            bench.model.set_cfg(period + 1, cfg)
            for index, step in enumerate(bench.pass_steps(period + 1, cfg)):
                place_tick(steps, second + index, step)
        await bench.run_steps(steps, f"a tick at {place}")
        check_ticks(bench, since, place)
        check_pass_times(bench, since)
        await bench.check_open(f"a tick at {place}")

        # The open period takes frames, and the next tick gets its own pass
        await offer_frames(bench, cfg)
        cfg = keep_cfg(cfg, bench)
        await bench.tick(cfg)
        await bench.frame_pass(bench.period - 1)
        await bench.read_ports(bench.period - 1)
    await finish(bench, cfg)


@cocotb.test()
async def test_tick_in_pass_mid_frame(dut):
    """Ticks that meet a reception pass, before it starts and while it lists
    channels, with a frame that began before the previous tick still open."""
    bench = await start(dut, 22)
    cfg = {c: {"enable": True, "law": LAW_LINEAR, "hpf": True, "new_call": True}
           for c in range(bench.n)}
    await bench.tick(cfg)
    cfg = {c: dict(v, new_call=False) for c, v in cfg.items()}
    straddle = 2
    for place, start_delay, at in (("listing", 0, 3), ("before start", 6, 3)):
        period = bench.period
        await offer_frames(bench, cfg, skip=(straddle,))

        # The tails wait until the ports have been seen open
        tails_held = [True]
        for agent in (bench.rin, bench.sin):
            beats = bench.frame_beats(LAW_LINEAR, straddle)
            agent.items.extend(beats[:2])
            agent.items.append(("wait", lambda: not tails_held[0]))
            agent.items.extend(beats[2:])
        await bench.until(lambda: all(a.items[0][0] == "wait" for a in (bench.rin, bench.sin)),
                          "frame heads")
        await bench.cycles(4)

        since = len(bench.tick_log)
        bench.model.set_cfg(period + 1, cfg)
        steps = bench.pass_steps(period + 1, cfg, start_delay=start_delay)
        place_tick(steps, at, {"seq_tick": 1})
        await bench.run_steps(steps, f"a tick at {place}")
        check_ticks(bench, since, place)
        check_pass_times(bench, since)
        await bench.check_open(f"a tick at {place}")

        # The open frame ends in the period of the first tick
        tails_held[0] = False
        await offer_frames(bench, cfg, skip=(straddle,))
        await bench.tick(cfg)
        for closed in (period, period + 1):
            await bench.frame_pass(closed)
            await bench.read_ports(closed)
    await finish(bench, cfg)


@cocotb.test()
async def test_tick_while_pass_drains(dut):
    """Ticks that meet a reception pass whose channels are all listed while
    the receivers still hold a frame behind stalled events."""
    bench = await start(dut, 23)
    cfg = {c: {"enable": True, "law": LAW_LINEAR, "hpf": False, "new_call": True}
           for c in range(bench.n)}
    await bench.tick(cfg)
    cfg = {c: dict(v, new_call=False) for c, v in cfg.items()}

    # The first round measures the finish after the release and places nothing
    finish_after = None
    for shift, place in ((None, None), (-2, "draining"), (-1, "draining"),
                         (0, "pass finish")):
        bench.ev_hold_low = TIMEOUT
        ended = bench.frames_ended["rin"]
        for channel in range(STALLED_FRAMES):
            bench.rin.items.extend(bench.beats_of(1, channel))
        await bench.until(lambda: bench.frames_ended["rin"] - ended >= STALLED_FRAMES,
                          "one-beat frames")
        await bench.cycles(8)

        since = len(bench.tick_log)
        period = bench.period + 1
        bench.model.set_cfg(period, cfg)
        steps = bench.pass_steps(period, cfg)
        release = len(steps) - 1 + RELEASE_AFTER_LAST
        place_tick(steps, release, {"_release": True})
        if shift is not None:
            place_tick(steps, release + finish_after + shift, {"seq_tick": 1})
        what = "the release of events" if place is None else f"a tick at {place}"
        await bench.run_steps(steps, what)
        if place is None:
            finish_after = bench.rx_done_cycle - 1 - bench.release_cycle
            assert finish_after > 0, f"pass finished {finish_after} cycles after the release"
        else:
            check_ticks(bench, since, place)
        await bench.check_open(what)
    await finish(bench, cfg)
