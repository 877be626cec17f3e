# =============================================================================
# tb_bg.py
# slec_bg cocotb tests against the background model
# =============================================================================

import os
import random
import re
import sys
from collections import deque
from dataclasses import replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from slecmodel.adapt import background as bg  # noqa: E402

CFG_IPNLMS = 9
CFG_TAIL = 14
CFG_MU = 19
CFG_A = 27
CFG_FLOOR = 31
WRITE_DISTANCE = 15
TIMEOUT = 20000


def read_latency():
    """SLEC_BG_RD_LAT from the shared header."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "include" / "slec_defs.vh").read_text()
    match = re.search(r"`define\s+SLEC_BG_RD_LAT\s+(\d+)", text)
    assert match, "SLEC_BG_RD_LAT not found in slec_defs.vh"
    return int(match.group(1))


RD_LAT = read_latency()


def params(dut):
    return {
        "channels": int(dut.NUM_CHANNELS.value),
        "taps": int(dut.NUM_TAPS.value),
        "slots": int(dut.NUM_SLOTS.value),
        "ipnlms_en": bool(int(dut.IPNLMS_EN.value)),
    }


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word, width, count):
    values = []
    for index in range(count):
        value = (word >> (width * index)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return values


def rnd16(value):
    return max(-32768, min(32767, (value + 128) >> 8))


def cfg_word(cfg):
    return ((int(cfg.ipnlms) << CFG_IPNLMS) | (cfg.tail << CFG_TAIL) | (cfg.mu << CFG_MU)
            | ((cfg.proportion & 15) << CFG_A) | (cfg.floor << CFG_FLOOR))


# -----------------------------------------------------------------------------
# Environment: memory, ingress and sequencer models around the engine
def model_frame(state, cfg, coef, x_at, z, reset, ipnlms_en=True, power_sweep=False, lost_words=()):
    """One slot-frame of the model; coef is updated in place.

    Returns the errors, the level and the coefficient list after each sweep.
    """
    length = 64 * cfg.tail
    window = [x_at(j) for j in range(-length, 8)]
    model = np.array(coef, dtype=np.int64)
    config = replace(cfg, ipnlms=cfg.ipnlms and ipnlms_en)
    result = bg.run_slot(state, model, window, z, config, reset, keep_sweeps=True,
                         power_sweep=power_sweep, lost_words=lost_words)
    coef[:] = [int(v) for v in model]
    return result.errors, result.level, result.sweeps


# -----------------------------------------------------------------------------
class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.p = params(dut)
        self.rng = random.Random(seed)
        self.words = self.p["taps"] // 16
        self.mem = [[[0] * 16 for _ in range(self.words)] for _ in range(self.p["slots"])]
        self.bgv = [False] * self.p["slots"]
        self.park = [[[0] * 16 for _ in range(self.words)] for _ in range(self.p["channels"])]
        self.parkv = [False] * self.p["channels"]
        self.x = [[] for _ in range(self.p["channels"])]
        self.z = [[0] * 8 for _ in range(self.p["channels"])]
        self.frame = -1
        self.cfg = [bg.AdaptConfig(tail=self.p["taps"] // 64) for _ in range(self.p["channels"])]
        self.owner = [None] * self.p["slots"]
        self.pending_reset = [False] * self.p["slots"]
        self.pending_warm = [False] * self.p["slots"]
        self.warm_reads = [0] * self.p["slots"]
        self.parkv_due = None
        self.model_state = [bg.SlotState() for _ in range(self.p["slots"])]
        self.model_coef = [[0] * self.p["taps"] for _ in range(self.p["slots"])]
        self.expected_writes = deque()
        self.expected_levels = deque()
        self.expected_bgv = deque()
        self.errors = []
        self.read_pipe = deque([None] * RD_LAT)
        self.hist_queue = deque()
        self.sin_queue = deque()
        self.slot_queue = deque()
        self.ready_prob = 0.8
        self.rsp_prob = 0.7
        self.slot_prob = 0.8
        self.slot_offered = False
        self.in_reset = False
        self.frame_lost = False
        self.process_start = False
        self.apply_queue = deque()
        self.cycle = 0
        self.read_log = deque(maxlen=64)
        self.levels = []
        self.writes_seen = 0
        self.expected_park = deque()
        self.parkv_channel = None
        self.count_parkv = 0
        self.count_warm = 0

        # Uncorrectable reads: history words by (channel, frame they hold),
        # coefficient reads by slot as (sweep, word) of the coming frame
        self.bad_history = set()
        self.lost_next = {}
        self.lost_now = {}
        self.read_count = [0] * self.p["slots"]
        self.last_read = {}
        self.power_due = [False] * self.p["slots"]
        self.error_frames = 0

    def fail(self, message):
        if len(self.errors) < 10:
            self.errors.append(message)

    # -------------------------------------------------------------------------
    # Start-up
    # -------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(5):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await self.initialize()
        cocotb.start_soon(self.run())

    async def initialize(self):
        """Release reset and run the initialization stream from the unit's first
        cycle out of reset."""
        dut = self.dut
        dut.rst_n.value = 1

        # The unit leaves reset one edge after the release edge
        await FallingEdge(dut.clk)
        self.check_quiet("after the release edge")
        for index in range(self.p["channels"]):
            dut.init_valid.value = 1
            dut.init_index.value = index
            await FallingEdge(dut.clk)
        dut.init_valid.value = 0

    async def reset(self, cycles):
        """Reset in mid-traffic: every queue is dropped and every slot loses
        its BG-valid bit, as slec_mem does."""
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0

        # Inputs hold through the ordinary cycle after the entry edge, because
        # the units that drive them run it too
        await FallingEdge(dut.clk)
        self.drive_idle()
        for queue in (self.expected_writes, self.expected_park, self.expected_levels, self.expected_bgv,
                      self.hist_queue, self.sin_queue, self.slot_queue, self.apply_queue):
            queue.clear()
        self.read_pipe = deque([None] * RD_LAT)
        self.slot_offered = False
        self.process_start = False
        self.frame_lost = False
        self.bgv = [False] * self.p["slots"]
        self.parkv = [False] * self.p["channels"]
        self.warm_reads = [0] * self.p["slots"]
        self.parkv_due = None
        self.owner = [None] * self.p["slots"]
        self.power_due = [False] * self.p["slots"]
        self.last_read = {}
        self.model_state = [bg.SlotState() for _ in range(self.p["slots"])]
        self.cfg = [bg.AdaptConfig(tail=self.p["taps"] // 64) for _ in range(self.p["channels"])]
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check_quiet("in reset")
        self.in_reset = False
        await self.initialize()

    def check_quiet(self, when):
        dut = self.dut
        quiet = (int(dut.slot_ready.value), int(dut.bg_sin_req_valid.value),
                 int(dut.bg_hist_req_valid.value), int(dut.bg_coef_rd_req_valid.value),
                 int(dut.bg_coef_wr_valid.value), int(dut.fst_valid.value),
                 int(dut.bg_done.value))
        assert not any(quiet), f"port active {when}: {quiet}"

    def drive_idle(self):
        dut = self.dut
        for name in ("init_valid", "init_index", "apply_valid", "apply_channel", "apply_cfg",
                     "apply_new_call", "apply_tail_change", "seq_process_start",
                     "seq_frame_lost", "slot_valid", "slot_index", "slot_channel",
                     "slot_occupied", "slot_reset", "slot_warm", "slot_last", "bg_sin_req_ready",
                     "bg_sin_rsp_valid", "bg_sin_rsp_z", "bg_sin_rsp_flags",
                     "bg_hist_req_ready", "bg_hist_rsp_valid", "bg_hist_rsp_data",
                     "bg_hist_rsp_error", "bg_coef_rd_rsp_valid", "bg_coef_rd_rsp_data",
                     "bg_coef_rd_rsp_error"):
            getattr(dut, name).value = 0

    # -------------------------------------------------------------------------
    # Signal access
    # -------------------------------------------------------------------------
    def history_word(self, channel, lag):
        """Returns the word and its error flag; an uncorrectable word reads as zero."""
        if (channel, self.frame - lag) in self.bad_history:
            return 0, 1
        xs = self.x[channel]
        values = []
        for index in range(8):
            n = 8 * self.frame - 8 * lag + index
            values.append(xs[n] if 0 <= n < len(xs) else 0)
        return pack(values, 16), 0

    # -------------------------------------------------------------------------
    # Cycle loop, at the falling edge
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            self.step_apply()
            self.step_sequencer()
            self.step_slots()
            self.step_sin()
            self.step_hist()
            self.step_coef()
            self.step_outputs()

    def step_apply(self):
        dut = self.dut
        if self.apply_queue:
            channel, cfg = self.apply_queue.popleft()
            dut.apply_valid.value = 1
            dut.apply_channel.value = channel
            dut.apply_cfg.value = cfg_word(cfg)
        else:
            dut.apply_valid.value = 0

    def step_sequencer(self):
        dut = self.dut
        dut.seq_process_start.value = int(self.process_start)
        self.process_start = False
        dut.seq_frame_lost.value = int(self.frame_lost)

    def step_slots(self):
        dut = self.dut
        ready = int(dut.slot_ready.value)
        if self.slot_queue and (self.slot_offered or self.rng.random() < self.slot_prob):
            slot, channel, occupied, reset, warm, last = self.slot_queue[0]
            dut.slot_valid.value = 1
            dut.slot_index.value = slot
            dut.slot_channel.value = channel
            dut.slot_occupied.value = int(occupied)
            dut.slot_reset.value = int(reset)
            dut.slot_warm.value = int(warm)
            dut.slot_last.value = int(last)
            self.slot_offered = not ready
            if ready:
                self.slot_queue.popleft()
        else:
            dut.slot_valid.value = 0

    def step_sin(self):
        dut = self.dut
        ready = int(self.rng.random() < self.ready_prob)
        dut.bg_sin_req_ready.value = ready
        if int(dut.bg_sin_req_valid.value) and ready:
            self.sin_queue.append(int(dut.bg_sin_req_channel.value))
        if self.sin_queue and self.rng.random() < self.rsp_prob:
            channel = self.sin_queue.popleft()
            dut.bg_sin_rsp_valid.value = 1
            dut.bg_sin_rsp_z.value = pack(self.z[channel], 16)
            dut.bg_sin_rsp_flags.value = self.rng.randrange(16)
        else:
            dut.bg_sin_rsp_valid.value = 0

    def step_hist(self):
        dut = self.dut
        ready = int(self.rng.random() < self.ready_prob)
        dut.bg_hist_req_ready.value = ready
        if int(dut.bg_hist_req_valid.value) and ready:
            channel = int(dut.bg_hist_req_channel.value)
            lag = int(dut.bg_hist_req_lag.value)
            if lag > 128:
                self.fail(f"history lag {lag} out of range")
            self.hist_queue.append(self.history_word(channel, lag))
        if self.hist_queue and self.rng.random() < self.rsp_prob:
            data, error = self.hist_queue.popleft()
            dut.bg_hist_rsp_valid.value = 1
            dut.bg_hist_rsp_data.value = data
            dut.bg_hist_rsp_error.value = error
        else:
            # The flag means nothing without the valid
            dut.bg_hist_rsp_valid.value = 0
            dut.bg_hist_rsp_error.value = self.rng.randrange(2)

    def step_coef(self):
        dut = self.dut
        rd = None
        parkv_now = self.parkv_due == self.cycle
        if int(dut.bg_parkv_set_valid.value) != int(parkv_now):
            self.fail(f"park-valid set {int(dut.bg_parkv_set_valid.value)} at cycle {self.cycle}, "
                      f"expected {int(parkv_now)}")
        elif parkv_now:
            channel = int(dut.bg_parkv_set_channel.value)
            if channel != self.parkv_channel:
                self.fail(f"park-valid set for channel {channel}, expected {self.parkv_channel}")
            self.parkv[channel] = True
            self.count_parkv += 1
        if int(dut.bg_coef_rd_req_valid.value):
            slot = int(dut.bg_coef_rd_req_slot.value)
            word = int(dut.bg_coef_rd_req_word.value)
            self.last_read[(slot, word)] = self.cycle
            owner = self.owner[slot]
            words = 4 * self.cfg[owner].tail if owner is not None else self.words
            sweep = self.read_count[slot] // words
            self.read_count[slot] += 1
            lost = (sweep, word) in self.lost_now.get(slot, ())
            if int(dut.bg_coef_rd_req_warm.value):
                # Sweep 0 of a warm slot reads the park region of its owner
                channel = int(dut.bg_coef_rd_req_channel.value)
                if self.warm_reads[slot] == 0 or channel != self.owner[slot]:
                    self.fail(f"warm read of slot {slot} channel {channel} at cycle {self.cycle}")
                else:
                    self.warm_reads[slot] -= 1
                park = self.park[channel][word] if self.parkv[channel] else [0] * 16
                data = [value << 8 for value in park]
                self.count_warm += 1
            else:
                if self.warm_reads[slot]:
                    self.fail(f"sweep 0 of warm slot {slot} read the background at word {word}")
                data = self.mem[slot][word] if self.bgv[slot] else [0] * 16
            if lost:
                data = [0] * 16
            rd = (slot, word, pack(data, 24), int(lost))
        if int(dut.bg_coef_wr_valid.value):
            slot = int(dut.bg_coef_wr_slot.value)
            word = int(dut.bg_coef_wr_word.value)
            data = unpack(int(dut.bg_coef_wr_data.value), 24, 16)
            self.writes_seen += 1
            distance = self.cycle - self.last_read.get((slot, word), -1000)
            if distance != WRITE_DISTANCE:
                self.fail(f"write of slot {slot} word {word} {distance} cycles after its read")
            if rd is not None and (rd[1] & 1) == (word & 1):
                self.fail(f"read and write in one bank at cycle {self.cycle}")
            if not self.expected_writes:
                self.fail(f"unexpected write slot {slot} word {word}")
            else:
                exp_slot, exp_word, exp_data = self.expected_writes.popleft()
                if (slot, word, data) != (exp_slot, exp_word, exp_data):
                    diff = [(j, d, e) for j, (d, e) in enumerate(zip(data, exp_data)) if d != e]
                    self.fail(f"frame {self.frame} write slot {slot} word {word}, expected slot "
                              f"{exp_slot} word {exp_word}, lanes differing {diff[:4]}")
            self.mem[slot][word] = data
            channel = self.owner[slot]
            park = int(dut.bg_coef_wr_park.value)
            if park != int(self.expected_park.popleft() if self.expected_park else 0):
                self.fail(f"park flag {park} on the write of slot {slot} word {word}")
            if park:
                if int(dut.bg_coef_wr_channel.value) != channel:
                    self.fail(f"park write of slot {slot} names channel "
                              f"{int(dut.bg_coef_wr_channel.value)}, owner {channel}")
                self.park[channel][word] = [rnd16(value) for value in data]
                if word == 4 * self.cfg[channel].tail - 1:
                    self.parkv_due = self.cycle + 1
                    self.parkv_channel = channel
        self.read_pipe.append(rd)
        out = self.read_pipe.popleft()
        dut.bg_coef_rd_rsp_valid.value = int(out is not None)
        dut.bg_coef_rd_rsp_data.value = out[2] if out else self.rng.getrandbits(384)
        dut.bg_coef_rd_rsp_error.value = out[3] if out else self.rng.randrange(2)
        if int(dut.bg_bgv_set_valid.value):
            slot = int(dut.bg_bgv_set_slot.value)
            tail = int(dut.bg_bgv_set_tail.value)
            if not self.expected_bgv or self.expected_bgv[0] != (slot, tail):
                self.fail(f"unexpected BG-valid set of slot {slot} tail {tail}, expected "
                          f"{self.expected_bgv[0] if self.expected_bgv else None}")
            else:
                self.expected_bgv.popleft()
            self.bgv[slot] = True

    def step_outputs(self):
        dut = self.dut
        if int(dut.fst_valid.value):
            channel = int(dut.fst_channel.value)
            level = int(dut.fst_level.value)
            error = int(dut.fst_error.value)
            self.levels.append((self.frame, channel, level))
            self.error_frames += error
            if not self.expected_levels:
                self.fail(f"unexpected level of channel {channel}")
            else:
                expected = self.expected_levels.popleft()
                if (channel, level, error) != expected:
                    self.fail(f"frame {self.frame} level and error {(channel, level, error)} "
                              f"expected {expected}")
        elif int(dut.fst_error.value):
            self.fail(f"fst_error without fst_valid at cycle {self.cycle}")

    # -------------------------------------------------------------------------
    # Test actions
    # -------------------------------------------------------------------------
    async def apply(self, channel, cfg):
        self.apply_queue.append((channel, cfg))
        while self.apply_queue:
            await FallingEdge(self.dut.clk)
        self.cfg[channel] = bg.AdaptConfig(**vars(cfg))

    def grant(self, slot, channel, warm=None, from_park=False):
        """Give a slot to a channel. warm preloads the slot's background, and
        from_park makes sweep 0 read the channel's park region instead."""
        self.owner[slot] = channel
        self.pending_reset[slot] = True
        self.pending_warm[slot] = from_park
        taps = self.p["taps"]
        if from_park:
            self.bgv[slot] = False
            park = self.park[channel] if self.parkv[channel] else [[0] * 16] * self.words
            self.model_coef[slot] = [value << 8 for word in park for value in word]
        elif warm is None:
            self.bgv[slot] = False
            self.model_coef[slot] = [0] * taps
        else:
            coef = list(warm) + [0] * (taps - len(warm))
            self.mem[slot] = [coef[16 * w:16 * w + 16] for w in range(self.words)]
            self.bgv[slot] = True
            self.model_coef[slot] = coef

    def release(self, slot):
        self.owner[slot] = None

    async def run_frame(self, x_frames, z_frames, frame_lost=False, abort_after=None):
        """Process one period; x_frames and z_frames map channel to 8 samples."""
        dut = self.dut
        self.frame += 1
        for channel in range(self.p["channels"]):
            self.x[channel].extend(x_frames.get(channel, [0] * 8))
            self.z[channel] = list(z_frames.get(channel, [0] * 8))

        # Expected results, slot by slot
        self.lost_now = self.lost_next
        self.lost_next = {}
        self.read_count = [0] * self.p["slots"]
        for slot in range(self.p["slots"]):
            channel = self.owner[slot]
            if channel is None:
                continue
            cfg = self.cfg[channel]
            length = 64 * cfg.tail
            reset = self.pending_reset[slot] or frame_lost
            coef = self.model_coef[slot][:length]
            xs = self.x[channel]
            base = 8 * self.frame
            bad = self.bad_history

            def x_at(j, xs=xs, base=base, channel=channel, bad=bad):
                n = base + j
                if (channel, n // 8) in bad:
                    return 0
                return xs[n] if n >= 0 else 0

            # The window reads lags 0 to L / 8, and an uncorrectable word there
            # forces a power sweep in the slot's next frame
            history_error = any((channel, self.frame - lag) in bad for lag in range(length // 8 + 1))
            lost = sorted(self.lost_now.get(slot, ()))
            power_sweep = self.power_due[slot] and not reset
            self.power_due[slot] = history_error
            e_list, level, writes = model_frame(self.model_state[slot], cfg, coef, x_at,
                                                self.z[channel], reset, self.p["ipnlms_en"],
                                                power_sweep=power_sweep, lost_words=lost)
            self.model_coef[slot][:length] = coef
            for index, sweep in enumerate(writes):
                for word in range(length // 16):
                    self.expected_writes.append((slot, word, sweep[16 * word:16 * word + 16]))
                    self.expected_park.append(index == 7)
            if self.pending_warm[slot]:
                self.warm_reads[slot] = length // 16
            self.expected_levels.append((channel, level, int(history_error or bool(lost))))
            if reset:
                self.expected_bgv.append((slot, cfg.tail))

        # Slot stream
        for slot in range(self.p["slots"]):
            channel = self.owner[slot]
            occupied = channel is not None
            self.slot_queue.append((slot, channel if occupied else self.rng.randrange(self.p["channels"]),
                                    occupied, self.pending_reset[slot] and occupied,
                                    self.pending_warm[slot] and occupied,
                                    slot == self.p["slots"] - 1))
            self.pending_reset[slot] = False
            self.pending_warm[slot] = False
        self.frame_lost = frame_lost
        self.process_start = True
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if abort_after is not None:
            for _ in range(abort_after):
                await FallingEdge(dut.clk)
            return None
        cycles = 1
        while not int(dut.bg_done.value):
            await FallingEdge(dut.clk)
            cycles += 1
            if cycles > TIMEOUT:
                raise AssertionError(
                    f"frame {self.frame}: bg_done not seen, prefetch state "
                    f"{int(dut.pf_state_reg.value)}, sweep state {int(dut.run_state_reg.value)}, "
                    f"errors {self.errors}")
        self.frame_lost = False
        await FallingEdge(dut.clk)
        assert not self.errors, "\n".join(self.errors)
        assert not self.expected_writes, f"frame {self.frame}: {len(self.expected_writes)} writes missing"
        assert not self.expected_levels, f"frame {self.frame}: levels missing"
        assert not self.expected_bgv, f"frame {self.frame}: BG-valid set missing"
        assert not any(self.warm_reads), f"frame {self.frame}: warm reads missing {self.warm_reads}"
        return cycles


# -----------------------------------------------------------------------------
# Stimulus helpers
# -----------------------------------------------------------------------------
def noise(rng, sigma, count=8):
    return [max(-32768, min(32767, int(rng.gauss(0, sigma)))) for _ in range(count)]


def clipped(rng, count=8):
    return [rng.choice([32767, -32768, rng.randrange(-32768, 32768)]) for _ in range(count)]


def random_coefficients(rng, length, scale):
    return [max(-(1 << 23), min((1 << 23) - 1, int(rng.gauss(0, scale)))) for _ in range(length)]


def echo(env, channel, path, noise_level, rng):
    xs = env.x[channel]
    base = len(xs)
    out = []
    for k in range(8):
        total = 0.0
        for i, tap in enumerate(path):
            n = base - 8 + k - i
            if n >= 0 and tap:
                total += tap * xs[n]
        out.append(max(-32768, min(32767, int(total + rng.gauss(0, noise_level)))))
    return out


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_modes(dut):
    """NLMS and IPNLMS slots on random, clipped and floor-held inputs."""
    env = Env(dut, int(os.environ.get("BG_SEED", "7")))
    rng = env.rng
    await env.start()
    p = env.p
    max_tail = p["taps"] // 64
    slots = min(p["slots"], 4)

    for slot in range(slots):
        channel = 2 * slot + 1
        cfg = bg.AdaptConfig(mu=rng.choice([32, 128, 255]),
                             proportion=rng.choice([-8, -4, 0, 4, 7]),
                             floor=rng.choice([0, 1, 16, 400]),
                             tail=rng.randrange(1, max_tail + 1), ipnlms=(slot % 2 == 1))
        await env.apply(channel, cfg)
        warm = random_coefficients(rng, 64 * cfg.tail, 1 << 19) if slot != 2 else None
        env.grant(slot, channel, warm)

    for frame in range(12):
        x_frames = {}
        z_frames = {}
        for slot in range(slots):
            channel = env.owner[slot]
            if channel is None:
                continue
            kind = (frame + slot) % 4
            if kind == 0:
                x_frames[channel] = noise(rng, 4000)
            elif kind == 1:
                x_frames[channel] = clipped(rng)
            elif kind == 2:
                x_frames[channel] = noise(rng, 1.5)
            else:
                x_frames[channel] = noise(rng, 300)
            z_frames[channel] = clipped(rng) if kind == 1 else noise(rng, 2000)
        if frame == 4:
            env.release(1)
        if frame == 6:
            # Released and granted again in one BOUNDARY, so it resumes from park
            channel = env.owner[2]
            env.release(2)
            env.grant(2, channel, from_park=True)
        if frame == 8:
            # A channel that never held a slot has no park, so it starts from zero
            env.release(1)
            env.grant(1, 0, from_park=True)
        if frame == 11:
            env.release(2)
            env.grant(2, 6, from_park=True)
        if frame == 5:
            env.grant(1, 6, random_coefficients(rng, env.p["taps"], 1 << 18))
            await env.apply(6, bg.AdaptConfig(mu=200, proportion=2, floor=16, tail=max_tail,
                                              ipnlms=True))
        if frame == 7:
            env.pending_reset[0] = True
        if frame == 9:
            cfg = bg.AdaptConfig(**vars(env.cfg[env.owner[3]]))
            cfg.ipnlms = not cfg.ipnlms
            cfg.proportion = -cfg.proportion if cfg.proportion > -8 else 3
            await env.apply(env.owner[3], cfg)
        await env.run_frame(x_frames, z_frames, frame_lost=(frame == 10))
    dut._log.info("checked %d coefficient writes, %d warm reads, %d park-valid sets",
                  env.writes_seen, env.count_warm, env.count_parkv)
    assert env.count_warm > 0 and env.count_parkv > 0, "park path not exercised"


@cocotb.test()
async def empty_period(dut):
    """A period without an occupied slot still ends with bg_done."""
    env = Env(dut, 3)
    await env.start()
    cycles = await env.run_frame({}, {})
    assert cycles < 4 * env.p["slots"] + 20, f"empty period took {cycles} cycles"


@cocotb.test()
async def capacity(dut):
    """Cycles per slot-frame with every slot busy at the longest tail."""
    env = Env(dut, 11)
    rng = env.rng
    await env.start()
    env.ready_prob = 1.0
    env.rsp_prob = 1.0
    env.slot_prob = 1.0
    tail = env.p["taps"] // 64
    for slot in range(env.p["slots"]):
        cfg = bg.AdaptConfig(tail=tail, ipnlms=(slot % 2 == 0), proportion=0)
        await env.apply(slot, cfg)
        env.grant(slot, slot, random_coefficients(rng, 64 * tail, 1 << 18))
    figures = []
    for frame in range(3):
        x_frames = {c: noise(rng, 3000) for c in range(env.p["slots"])}
        z_frames = {c: noise(rng, 1000) for c in range(env.p["slots"])}
        cycles = await env.run_frame(x_frames, z_frames)
        figures.append(cycles / env.p["slots"])
    dut._log.info("cycles per slot-frame: reset frame %.1f, average %.1f, worst %.1f",
                  figures[0], sum(figures[1:]) / len(figures[1:]), max(figures))
    worst = max(figures)
    assert worst <= 1100, f"capacity target missed: {worst:.1f} cycles per slot-frame"


@cocotb.test()
async def convergence(dut):
    """Error level falls on a fixed sparse echo path at 64 taps."""
    env = Env(dut, 5)
    rng = env.rng
    await env.start()
    path = [0.0] * 64
    path[6], path[9], path[17], path[30] = 0.45, -0.3, 0.12, -0.05
    results = {}
    for ipnlms in (False, True):
        channel = int(ipnlms)
        await env.apply(channel, bg.AdaptConfig(tail=1, mu=128, ipnlms=ipnlms))
        env.grant(int(ipnlms), channel)
    levels = {0: [], 1: []}
    for frame in range(150):
        x_frames = {c: noise(rng, 2500) for c in (0, 1)}
        for c in (0, 1):
            env.x[c].extend(x_frames[c])
        z_frames = {c: echo(env, c, path, 2.0, rng) for c in (0, 1)}
        for c in (0, 1):
            del env.x[c][-8:]
        await env.run_frame(x_frames, z_frames)
    for frame, channel, level in env.levels:
        levels[channel].append(level)
    for channel in (0, 1):
        first = sum(levels[channel][:10])
        last = sum(levels[channel][-10:])
        results[channel] = (first, last)
        dut._log.info("channel %d level first %d last %d", channel, first, last)
        assert last * 10 < first, f"channel {channel} did not converge: {first} to {last}"


@cocotb.test()
async def reset_mid_period(dut):
    """Reset while slots are being adapted, then new calls from the first cycle."""
    env = Env(dut, 13)
    rng = env.rng
    await env.start()
    tail = env.p["taps"] // 64

    async def grant_all(warm_slot):
        for slot in range(2):
            cfg = bg.AdaptConfig(tail=tail, ipnlms=(slot == 1), proportion=3, mu=160)
            await env.apply(slot + 4, cfg)
            warm = random_coefficients(rng, 64 * tail, 1 << 19) if slot == warm_slot else None
            env.grant(slot, slot + 4, warm)

    await grant_all(0)
    for frame in range(2):
        await env.run_frame({4: noise(rng, 3000), 5: clipped(rng)}, {4: noise(rng, 900), 5: clipped(rng)})
    await env.run_frame({4: noise(rng, 3000), 5: noise(rng, 3000)}, {4: noise(rng, 900), 5: noise(rng, 900)},
                        abort_after=rng.randrange(100, 600))
    await env.reset(4)
    await grant_all(1)
    for frame in range(3):
        await env.run_frame({4: noise(rng, 2000), 5: noise(rng, 50)}, {4: noise(rng, 700), 5: noise(rng, 40)})


# -----------------------------------------------------------------------------
# Uncorrectable reads
# -----------------------------------------------------------------------------
async def grant_pair(env, rng, warm=True):
    """Slots 0 (NLMS) and 1 (IPNLMS) on channels 2 and 3 at the longest tail."""
    tail = env.p["taps"] // 64
    for slot in range(2):
        cfg = bg.AdaptConfig(tail=tail, ipnlms=(slot == 1), proportion=2, mu=160, floor=16)
        await env.apply(slot + 2, cfg)
        env.grant(slot, slot + 2, random_coefficients(rng, 64 * tail, 1 << 19) if warm else None)


async def run_noise(env, rng, frames, sigma=3000):
    for _ in range(frames):
        channels = [env.owner[slot] for slot in range(2)]
        await env.run_frame({c: noise(rng, sigma) for c in channels},
                            {c: noise(rng, 900) for c in channels})


@cocotb.test()
async def coefficient_errors(dut):
    """Uncorrectable background and warm reads: zero taps, rewritten, flagged."""
    env = Env(dut, 23)
    rng = env.rng
    await env.start()
    await grant_pair(env, rng)
    words = env.words
    await run_noise(env, rng, 3)
    assert env.error_frames == 0, "error flag without an uncorrectable read"

    # Sweeps 0, 3 and 7 of one frame, first and last words included
    env.lost_next = {0: {(3, 1)}, 1: {(0, 0), (7, words - 1), (5, words // 2)}}
    await run_noise(env, rng, 1)
    assert env.error_frames == 2, f"{env.error_frames} flagged slot-frames, expected 2"
    await run_noise(env, rng, 2)
    assert env.error_frames == 2, "error flag outlived its frame"

    # Warm read: the channel of slot 1 moves to slot 0 through its park region
    channel = env.owner[1]
    env.release(0)
    env.release(1)
    env.grant(0, channel, from_park=True)
    env.lost_next = {0: {(0, 2)}}
    await env.run_frame({channel: noise(rng, 3000)}, {channel: noise(rng, 900)})
    assert env.count_warm == words, f"{env.count_warm} warm reads"
    assert env.error_frames == 3, "uncorrectable warm read not flagged"
    await env.run_frame({channel: noise(rng, 3000)}, {channel: noise(rng, 900)})
    assert env.error_frames == 3, "error flag outlived its frame"


@cocotb.test()
async def history_errors(dut):
    """Uncorrectable history words in the window: zero samples, flag, power sweep."""
    env = Env(dut, 29)
    rng = env.rng
    await env.start()
    await grant_pair(env, rng)
    lags = env.p["taps"] // 8 + 1
    await run_noise(env, rng, lags + 2, sigma=200)

    # A loud frame whose newest word reads as zero in its own period only.
    # Without the power sweep of the next frame its square would never enter
    # P, and the steps of slot 0 would differ from the model.
    env.bad_history.add((env.owner[0], env.frame + 1))
    await run_noise(env, rng, 1, sigma=12000)
    env.bad_history.clear()
    assert env.error_frames == 1, f"{env.error_frames} flagged slot-frames, expected 1"
    cycles_plain = await env_frame_cycles(env, rng, sweep_due=True)
    cycles_after = await env_frame_cycles(env, rng, sweep_due=False)
    assert env.error_frames == 1, "error flag without an uncorrectable read"
    extra = cycles_plain - cycles_after
    dut._log.info("frame after the history error took %d cycles more", extra)
    assert extra > 4 * env.p["taps"] // 64, f"no power sweep after the history error ({extra} cycles)"

    # An older word of slot 1 stays uncorrectable, so every frame that still
    # holds it in the window is flagged and starts the next with a power sweep
    held = env.frame - 3
    env.bad_history.add((env.owner[1], held))
    flagged = 0
    for _ in range(lags + 1):
        in_window = env.frame + 1 - held < lags
        flagged += int(in_window)
        await run_noise(env, rng, 1)
    assert env.error_frames == 1 + flagged, \
        f"{env.error_frames - 1} flagged slot-frames, expected {flagged}"


async def env_frame_cycles(env, rng, sweep_due):
    """One frame with every port always ready, for a cycle count."""
    assert env.power_due[0] == sweep_due
    saved = (env.ready_prob, env.rsp_prob, env.slot_prob)
    env.ready_prob = env.rsp_prob = env.slot_prob = 1.0
    channels = [env.owner[slot] for slot in range(2)]
    cycles = await env.run_frame({c: noise(rng, 3000) for c in channels},
                                 {c: noise(rng, 900) for c in channels})
    env.ready_prob, env.rsp_prob, env.slot_prob = saved
    return cycles


# -----------------------------------------------------------------------------
# Sweep timing
# -----------------------------------------------------------------------------
# Start-to-start cycles of sweeps 0 to 6 with every port ready, from the
# sweep engine timing table of the microarchitecture specification
SWEEP_EXTRA_NLMS = 44
SWEEP_EXTRA_IPNLMS = 46


class SweepEnv(Env):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.sweep_starts = {}

    def step_coef(self):
        dut = self.dut
        if int(dut.bg_coef_rd_req_valid.value) and int(dut.bg_coef_rd_req_word.value) == 0:
            key = (self.frame, int(dut.bg_coef_rd_req_slot.value))
            self.sweep_starts.setdefault(key, []).append(self.cycle)
        super().step_coef()


@cocotb.test()
async def sweep_timing(dut):
    """Sweeps 0 to 6 of a slot start W + 44 cycles apart on NLMS and W + 46
    on IPNLMS, at every tail."""
    env = SweepEnv(dut, 13)
    rng = env.rng
    await env.start()
    env.ready_prob = env.rsp_prob = env.slot_prob = 1.0
    max_tail = env.p["taps"] // 64
    slots = min(env.p["slots"], 4)

    for slot in range(slots):
        cfg = bg.AdaptConfig(tail=1 + slot % max_tail, ipnlms=(slot % 2 == 1), proportion=0)
        await env.apply(slot, cfg)
        env.grant(slot, slot, random_coefficients(rng, 64 * cfg.tail, 1 << 18))

    frames = 3
    for _ in range(frames):
        await env.run_frame({c: noise(rng, 3000) for c in range(slots)},
                            {c: noise(rng, 1000) for c in range(slots)})

    for frame in range(frames):
        for slot in range(slots):
            cfg = env.cfg[slot]
            extra = SWEEP_EXTRA_IPNLMS if cfg.ipnlms and env.p["ipnlms_en"] else SWEEP_EXTRA_NLMS
            starts = env.sweep_starts.get((frame, slot), [])
            assert len(starts) == 8, f"frame {frame} slot {slot}: {len(starts)} sweeps"
            gaps = [later - earlier for earlier, later in zip(starts[:7], starts[1:])]
            expected = 4 * cfg.tail + extra
            assert gaps == [expected] * 7, \
                f"frame {frame} slot {slot}: sweep starts {gaps} cycles apart, expected {expected}"


# -----------------------------------------------------------------------------
# IPNLMS burst under a block of large taps
# -----------------------------------------------------------------------------
BURST_TAP = 300
BURST_LENGTH = 16
BURST_AMPLITUDE = 4000
BURST_COEF = 1 << 20
BURST_PATH = 0.11
BURST_SPACING = 768
BURST_FIRST_FRAME = 40


class BurstEnv(Env):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.peak = 0

    def step_coef(self):
        if int(self.dut.bg_coef_wr_valid.value):
            data = unpack(int(self.dut.bg_coef_wr_data.value), 24, 16)
            self.peak = max(self.peak, max(abs(value) for value in data))
        super().step_coef()


def burst_stimulus(taps):
    """Two equal bursts, each alone in the tail, and their echo."""
    first = 8 * BURST_FIRST_FRAME - (BURST_TAP - 20)
    second = first + BURST_SPACING
    assert second + BURST_TAP - BURST_LENGTH - taps >= first + BURST_LENGTH, \
        "first burst still in the tail when the second one meets the large taps"
    last_frame = (second + BURST_TAP + 2 * BURST_LENGTH) // 8 + 2
    x = [0] * (8 * last_frame + 8)
    for start in (first, second):
        x[start:start + BURST_LENGTH] = [BURST_AMPLITUDE] * BURST_LENGTH
    z = []
    for n in range(len(x)):
        total = sum(BURST_PATH * x[n - i] for i in range(BURST_TAP, BURST_TAP + BURST_LENGTH)
                    if n - i >= 0)
        z.append(max(-32768, min(32767, round(total))))
    coef = [0] * taps
    coef[BURST_TAP:BURST_TAP + BURST_LENGTH] = [BURST_COEF] * BURST_LENGTH
    return x, z, coef, last_frame


def burst_model(cfg, coef, x, z, last_frame, unweighted=False):
    """Frame levels and coefficient peak of the model alone."""
    coef = list(coef)
    state = bg.SlotState()
    levels = {}
    peak = 0
    weighted = bg.weighted_power

    # The unweighted rule replaces N by P. It is patched in only for this
    # run, to show that the stimulus diverges without the weighting.
    if unweighted:
        bg.weighted_power = lambda power, q, proportion, gain: power
    try:
        for frame in range(BURST_FIRST_FRAME, last_frame + 1):
            base = 8 * frame
            _, level, writes = model_frame(
                state, cfg, coef, lambda j, base=base: x[base + j] if base + j >= 0 else 0,
                z[base:base + 8], frame == BURST_FIRST_FRAME)
            levels[frame] = level
            peak = max(peak, max(max(abs(value) for value in sweep) for sweep in writes))
    finally:
        bg.weighted_power = weighted
    return levels, peak


@cocotb.test()
async def ipnlms_burst(dut):
    """A burst under 16 equal taps must not make the IPNLMS error grow."""
    env = BurstEnv(dut, 17)
    await env.start()
    taps = env.p["taps"]
    assert env.p["ipnlms_en"], "the burst case needs an IPNLMS_EN build"
    assert taps >= 2 * BURST_TAP, f"the burst case needs at least {2 * BURST_TAP} taps, got {taps}"

    # At 1,024 taps with A = 0 the unweighted rule gives g = 0.5 + 1024 / 32 =
    # 32.5 on the large taps, so one update would scale the error by -15.25.
    cfg = bg.AdaptConfig(tail=taps // 64, mu=128, proportion=0, floor=16, ipnlms=True)
    x, z, coef, last_frame = burst_stimulus(taps)
    gap = (BURST_FIRST_FRAME + last_frame) // 2

    # Reference runs
    frozen, _ = burst_model(bg.AdaptConfig(**{**vars(cfg), "mu": 0}), coef, x, z, last_frame)
    unweighted, unweighted_peak = burst_model(cfg, coef, x, z, last_frame, unweighted=True)
    first_frozen = sum(level for frame, level in frozen.items() if frame < gap)
    assert first_frozen > 0, "burst produced no error to correct"
    assert unweighted_peak >= (1 << 23) - 1, "stimulus does not diverge under the unweighted rule"
    dut._log.info("unweighted rule: burst levels %d then %d, coefficients saturate",
                  sum(v for f, v in unweighted.items() if f < gap),
                  sum(v for f, v in unweighted.items() if f >= gap))

    # History preloaded with silence and the first burst
    channel = 0
    await env.apply(channel, cfg)
    env.grant(0, channel, coef)
    env.x[channel] = x[:8 * BURST_FIRST_FRAME]
    env.frame = BURST_FIRST_FRAME - 1
    for frame in range(BURST_FIRST_FRAME, last_frame + 1):
        base = 8 * frame
        await env.run_frame({channel: x[base:base + 8]}, {channel: z[base:base + 8]})

    # Error and coefficient checks
    levels = {frame: level for frame, _, level in env.levels}
    first = sum(level for frame, level in levels.items() if frame < gap)
    second = sum(level for frame, level in levels.items() if frame >= gap)
    dut._log.info("burst levels %d then %d, without adaptation %d, coefficient peak %d",
                  first, second, first_frozen, env.peak)
    assert env.writes_seen == 8 * (last_frame - BURST_FIRST_FRAME + 1) * taps // 16
    assert first <= first_frozen, f"adaptation raised the burst error from {first_frozen} to {first}"
    assert second <= first, f"error grew from {first} to {second} on the repeated burst"
    assert env.peak < (1 << 23) - 1, f"coefficient saturated (peak {env.peak})"
