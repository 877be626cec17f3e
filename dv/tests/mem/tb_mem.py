# =============================================================================
# tb_mem.py
# slec_mem cocotb tests
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from mem_model import (CODE_BITS, CODES, COPY_CLEAR, COPY_TRANSFER, DATA_BITS,
                       MEM_BG, MEM_FG, MEM_HIST, MEM_PARK, RB_BG, RB_FG,
                       RB_HIST, RB_PARK, MemModel)

IDLE, COMMIT, PROCESS, BOUNDARY = 0, 1, 2, 3
LAT = 5
BG_LAT = 5
SCRUB_RESET = 32
CFG_ENABLE = 0
CFG_TAIL_LSB = 14
CFG_W = 87
RB_TIMEOUT = 400
STAT_STATE = 0
STATE_FG_VALID_BIT = 3
STATE_PARK_VALID_BIT = 4
STATE_MEM_MASK = (1 << STATE_FG_VALID_BIT) | (1 << STATE_PARK_VALID_BIT)
MASK24 = (1 << 24) - 1


def to_int(signal):
    return int(signal.value)


class Bench:
    """Drives every port of slec_mem once per cycle and checks the answers."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.channels = int(os.environ["MEM_CHANNELS"])
        self.taps = int(os.environ["MEM_TAPS"])
        self.slots = self.channels // 2
        self.model = MemModel(self.channels, self.taps, self.slots)
        self.fg_words = self.model.fg_words
        self.hist_words = self.model.hist_words
        self.max_tail = self.taps // 64
        self.cycle = 0
        self.in_reset = False
        self.reset_edge_pending = False
        self.reset_step = 0
        self.phase = IDLE
        self.expect = {}
        self.rb_pending = None
        self.rb_open = None
        self.bg_hist_pending = None
        self.counts = {}
        self.copy_queue = []
        self.copy_open = 0
        self.trace = []
        self.state_view = [0] * self.channels
        self.stat_ready_rate = 0.7
        self.last_park_cycle = -10
        self.park_last_word = None
        self.park_last_cycle = -10
        self.stat_rng = random.Random(int(os.environ.get("MEM_SEED", "1")) + 1)
        self.tail_rng = random.Random(int(os.environ.get("MEM_SEED", "1")) + 2)
        self.scrub_words = SCRUB_RESET
        self.inject = None
        self.last_phase = IDLE
        self.pulses = [0, 0]


    def count(self, name, amount=1):
        self.counts[name] = self.counts.get(name, 0) + amount

    # -------------------------------------------------------------------------
    # Port defaults
    # -------------------------------------------------------------------------
    def quiet(self):
        d = self.dut
        for name in ("init_valid", "apply_valid", "apply_new_call",
                     "apply_tail_change", "hist_wr_valid", "hist_advance",
                     "fg_fgv_req_valid", "fg_coef_req_valid",
                     "fg_hist_req_valid", "bg_hist_req_valid",
                     "bg_coef_rd_req_valid", "bg_coef_rd_req_warm",
                     "bg_coef_wr_valid", "bg_coef_wr_park", "bg_bgv_set_valid",
                     "bg_parkv_set_valid", "parkv_clr_valid", "bgv_clr_valid",
                     "copy_cmd_valid", "rb_req_valid", "ecc_clear_valid"):
            getattr(d, name).value = 0
        d.seq_phase.value = self.phase
        d.rst_n.value = 0 if self.in_reset else 1
        d.ecc_scrub_words.value = self.scrub_words
        request = self.inject or {}
        d.inject_valid.value = int(self.inject is not None and not self.in_reset)
        d.inject_mem.value = request.get("memory", 0)
        d.inject_index.value = request.get("index", 0)
        d.inject_word.value = request.get("word", 0)
        positions = request.get("positions", ())
        d.inject_first.value = positions[0] if positions else 0
        d.inject_first_en.value = int(len(positions) > 0)
        d.inject_second.value = positions[1] if len(positions) > 1 else 0
        d.inject_second_en.value = int(len(positions) > 1)


    def zero_payloads(self):
        d = self.dut
        for name in ("init_index", "apply_channel", "apply_cfg",
                     "hist_wr_channel", "hist_wr_data", "fg_fgv_req_channel",
                     "fg_coef_req_channel", "fg_coef_req_word",
                     "fg_hist_req_channel", "fg_hist_req_lag",
                     "bg_hist_req_channel", "bg_hist_req_lag",
                     "bg_coef_rd_req_slot", "bg_coef_rd_req_word",
                     "bg_coef_rd_req_channel", "bg_coef_wr_slot",
                     "bg_coef_wr_word", "bg_coef_wr_data", "bg_coef_wr_channel",
                     "bg_bgv_set_slot", "bg_bgv_set_tail", "bg_parkv_set_channel",
                     "parkv_clr_channel", "ecc_clear_mask",
                     "bgv_clr_slot", "copy_cmd_kind",
                     "copy_cmd_channel", "copy_cmd_slot", "copy_cmd_tail",
                     "rb_req_kind", "rb_req_index", "rb_req_element"):
            getattr(self.dut, name).value = 0

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def step(self, drive):
        """One cycle: check responses, drive, sample handshakes, update model."""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.check_responses()
        self.quiet()
        self.dut.mem_stat_ready.value = int(self.stat_rng.random() < self.stat_ready_rate)
        actions = drive() or {}
        self.drive_pending()
        self.idle_entry()
        await ReadOnly()
        self.settle(actions)
        self.take_state_update()
        self.take_ecc_outputs()

    def idle_entry(self):
        """The injection and scrub visits of an IDLE act at its first cycle.

        IDLE phases of the ECC tests are long enough for every visit, so the
        model takes them all at once. The IDLE in which the unit leaves reset
        makes no visits."""
        if self.in_reset:
            self.last_phase = IDLE
            return
        if self.phase == IDLE and self.last_phase != IDLE:
            if self.inject is not None and not self.inject.get("started"):
                request = self.inject
                self.model.inject(request["memory"], request["index"], request["word"],
                                  request["positions"])
                request["started"] = True
            self.model.scrub(self.scrub_words)
        self.last_phase = self.phase

    def take_ecc_outputs(self):
        d = self.dut
        if self.in_reset:
            return
        self.pulses[0] += to_int(d.ecc_corrected)
        self.pulses[1] += to_int(d.ecc_uncorrectable)
        if to_int(d.inject_done):
            assert self.inject is not None and self.inject.get("started"), \
                f"cycle {self.cycle}: inject_done without an injection in this IDLE"
            self.inject = None
            self.count("inject_done")

    def check_log(self):
        """ECC_COUNT and ECC_CAPTURE of every memory against the model."""
        d = self.dut
        counts = to_int(d.ecc_count)
        captures = to_int(d.ecc_capture)
        for memory in range(4):
            got = counts >> (32 * memory) & 0xFFFFFFFF
            expected = self.model.ecc_count(memory)
            assert got == expected, (f"cycle {self.cycle}: memory {memory} count {got:#x}, "
                                     f"expected {expected:#x}")
            got = captures >> (32 * memory) & 0xFFFFFFFF
            expected = self.model.captures[memory]
            assert got == expected, (f"cycle {self.cycle}: memory {memory} capture {got:#x}, "
                                     f"expected {expected:#x}")
        self.count("log_check")


    def take_state_update(self):
        """Keep the ST_STATE bits that a register block would hold from the updates."""
        d = self.dut
        if self.in_reset:
            # Checked from the second reset step, after the entry edge
            assert self.reset_step < 2 or to_int(d.mem_stat_valid) == 0, \
                "mem_stat_valid high in reset"
            return
        if not (to_int(d.mem_stat_valid) and to_int(d.mem_stat_ready)):
            return
        channel = to_int(d.mem_stat_channel)
        value = to_int(d.mem_stat_value)
        assert to_int(d.mem_stat_id) == STAT_STATE, "mem_stat_id is not STATE"
        assert value & ~STATE_MEM_MASK == 0, f"mem_stat_value {value:#x} outside the mem bits"
        assert value != self.state_view[channel], (
            f"cycle {self.cycle}: channel {channel} update {value:#x} repeats the last one")
        self.state_view[channel] = value
        self.count("mem_stat")

    async def check_state_view(self):
        """After the scan has passed every channel, the updates match the model's flags."""
        self.stat_ready_rate = 1.0
        for _ in range(2 * self.channels + 8):
            await self.step(lambda: {})
        self.stat_ready_rate = 0.7
        for channel in range(self.channels):
            expected = (int(self.model.fgv[channel]) << STATE_FG_VALID_BIT
                        | int(self.model.parkv[channel]) << STATE_PARK_VALID_BIT)
            assert self.state_view[channel] == expected, (
                f"channel {channel}: reported {self.state_view[channel]:#x}, flags {expected:#x}")

    def expect_at(self, delay, port, value):
        self.expect.setdefault(self.cycle + delay, []).append((port, value))

    def check_responses(self):
        d = self.dut
        due = self.expect.pop(self.cycle, [])
        due_ports = {port for port, _ in due}
        for port, value in due:
            valid, data, error = {
                "fgv": (d.fg_fgv_rsp_valid, d.fg_fgv_rsp_set, None),
                "coef": (d.fg_coef_rsp_valid, d.fg_coef_rsp_data, None),
                "fg_hist": (d.fg_hist_rsp_valid, d.fg_hist_rsp_data, None),
                "bg_hist": (d.bg_hist_rsp_valid, d.bg_hist_rsp_data, d.bg_hist_rsp_error),
                "bg_coef": (d.bg_coef_rd_rsp_valid, d.bg_coef_rd_rsp_data, d.bg_coef_rd_rsp_error),
            }[port]
            assert to_int(valid) == 1, f"cycle {self.cycle}: no {port} response"
            if error is not None:
                value, flagged = value
                assert to_int(error) == int(flagged), (
                    f"cycle {self.cycle}: {port} error flag {to_int(error)}, expected {int(flagged)}")
                self.count(port + "_error", int(flagged))
            got = to_int(data)
            if got != value and os.environ.get("MEM_TRACE"):
                for line in self.trace[-60:]:
                    self.dut._log.info(line)
            assert got == value, (f"cycle {self.cycle}: {port} returned "
                                  f"{got:#x}, expected {value:#x}")
            self.count(port)
            if got:
                self.count(port + "_nonzero")
        for port, valid in (("fgv", d.fg_fgv_rsp_valid),
                            ("coef", d.fg_coef_rsp_valid),
                            ("fg_hist", d.fg_hist_rsp_valid),
                            ("bg_hist", d.bg_hist_rsp_valid),
                            ("bg_coef", d.bg_coef_rd_rsp_valid)):
            if port not in due_ports and not self.reset_edge_pending:
                assert to_int(valid) == 0, f"cycle {self.cycle}: stray {port} response"

        if self.rb_open is not None:
            self.rb_open["candidates"] |= self.rb_values(self.rb_open["request"])
            if to_int(d.rb_rsp_valid):
                got = (to_int(d.rb_rsp_data), to_int(d.rb_rsp_error))
                assert got in self.rb_open["candidates"], (
                    f"cycle {self.cycle}: readback {self.rb_open['request']} returned "
                    f"{got:#x}, expected one of {sorted(self.rb_open['candidates'])}")
                self.count("rb")
                if got[0]:
                    self.count("rb_nonzero")
                if got[1]:
                    self.count("rb_error")
                self.model.readback(*self.rb_open["request"], log=True)
                self.count(f"rb_kind{self.rb_open['request'][0]}")
                self.rb_open = None
            else:
                assert self.cycle - self.rb_open["start"] < RB_TIMEOUT, "readback never answered"
        elif not self.reset_edge_pending:
            assert to_int(d.rb_rsp_valid) == 0, f"cycle {self.cycle}: stray readback response"
        self.reset_edge_pending = False

        if to_int(d.copy_done) and not self.reset_edge_pending:
            assert self.copy_open > 0, f"cycle {self.cycle}: stray copy_done"
            self.copy_open -= 1
            self.model.copy(*self.copy_queue.pop(0))
            self.count("copy_done")

    def rb_values(self, request):
        """Readback values allowed now: before and after each queued copy."""
        value, error = self.model.readback(*request)
        values = {(value & MASK24, int(error))}
        if self.copy_queue:
            future = self.model.clone()
            for command in self.copy_queue:
                future.copy(*command, log=False)
                value, error = future.readback(*request)
                values.add((value & MASK24, int(error)))
        return values

    def settle(self, actions):
        """Handshakes of this cycle, in the order the interface defines."""
        d = self.dut
        if self.in_reset:
            # Checked from the second reset step, after the entry edge
            for name in ("hist_wr_ready", "bg_hist_req_ready", "rb_req_ready", "copy_cmd_ready"):
                assert self.reset_step < 2 or to_int(getattr(d, name)) == 0, \
                    f"{name} high in reset"
            return
        m = self.model
        if os.environ.get("MEM_TRACE"):
            self.trace.append(f"{self.cycle} phase {self.phase} {actions} bgv {m.bgv}")
        if "apply" in actions:
            m.apply(*actions["apply"])
        if "hist_wr" in actions and to_int(d.hist_wr_ready):
            m.hist_write(*actions["hist_wr"])
            actions["hist_wr_fire"] = True
        if "bg_wr" in actions:
            m.bg_write(*actions["bg_wr"])
        if "park_wr" in actions:
            m.park_write(*actions["park_wr"])
            self.count("park_write")
        if "parkv_set" in actions:
            m.parkv_set(actions["parkv_set"])
            self.count("parkv_set")
        if "parkv_clr" in actions:
            channel = actions["parkv_clr"]
            if m.fgv[channel] and m.parkv[channel]:
                self.count("parkv_clr_fgv")
            m.parkv_clear(channel)
            self.count("parkv_clr")
        if "bgv_set" in actions:
            m.bgv_set(*actions["bgv_set"])
        if "bgv_clr" in actions:
            m.bgv_clear(actions["bgv_clr"])
        if "init" in actions:
            m.init(actions["init"])
            self.state_view[actions["init"]] = 0
        if "fg_hist" in actions:
            assert to_int(d.hist_wr_ready) == 0 and to_int(d.bg_hist_req_ready) == 0
        if "copy" in actions and to_int(d.copy_cmd_ready):
            self.copy_queue.append(actions["copy"])
            self.copy_open += 1
            actions["copy_fire"] = True
            self.count("copy_cmd")

        # Reads see every event of their own cycle
        if "fgv" in actions:
            self.expect_at(LAT, "fgv", m.fg_valid(actions["fgv"]))
        if "coef" in actions:
            self.expect_at(LAT, "coef", m.fg_coef(*actions["coef"]))
        if "fg_hist" in actions:
            self.expect_at(LAT, "fg_hist", m.history(*actions["fg_hist"])[0])
        if "bg_coef" in actions:
            self.expect_at(BG_LAT, "bg_coef", m.bg_coef(*actions["bg_coef"]))
        if "warm" in actions:
            value = m.warm_coef(*actions["warm"])
            self.expect_at(BG_LAT, "bg_coef", value)
            self.count("warm")
            if value[0]:
                self.count("warm_nonzero")
        if self.bg_hist_pending is not None and to_int(d.bg_hist_req_ready):
            self.expect_at(LAT, "bg_hist", m.history(*self.bg_hist_pending))
            self.bg_hist_pending = None
        if self.rb_pending is not None and to_int(d.rb_req_ready):
            assert self.rb_open is None
            self.rb_open = {"request": self.rb_pending, "start": self.cycle,
                            "candidates": self.rb_values(self.rb_pending)}
            self.rb_pending = None
        self.actions = actions

    # -------------------------------------------------------------------------
    # Stimulus pieces
    # -------------------------------------------------------------------------
    def drive_pending(self):
        d = self.dut
        if self.bg_hist_pending is not None:
            d.bg_hist_req_valid.value = 1
            d.bg_hist_req_channel.value = self.bg_hist_pending[0]
            d.bg_hist_req_lag.value = self.bg_hist_pending[1]
        if self.rb_pending is not None:
            d.rb_req_valid.value = 1
            d.rb_req_kind.value = self.rb_pending[0]
            d.rb_req_index.value = self.rb_pending[1]
            d.rb_req_element.value = self.rb_pending[2]

    def new_readback(self, rate):
        if self.rb_pending is not None or self.rb_open is not None:
            return
        if self.rng.random() >= rate:
            return
        kind = self.rng.choice([RB_FG, RB_BG, RB_HIST, RB_PARK, RB_HIST, RB_BG])
        limit = self.slots if kind == RB_BG else self.channels
        index = self.rng.randrange(limit) if self.rng.random() < 0.9 else self.rng.randrange(512)
        if kind == RB_HIST:
            top = self.hist_words * 8
            element = self.rng.randrange(min(top, 64)) if self.rng.random() < 0.6 else self.rng.randrange(top)
        else:
            element = self.rng.randrange(self.taps)
        if self.rng.random() < 0.05:
            element = self.rng.randrange(2048)
        self.rb_pending = (kind, index, element)

    def random_lag(self):
        pick = self.rng.random()
        if pick < 0.6:
            return self.rng.randrange(min(self.hist_words, 4))
        if pick < 0.95:
            return self.rng.randrange(self.hist_words)
        return self.rng.randrange(256)

    def drive_process(self, allow_bg_writes=True):
        d, rng = self.dut, self.rng
        actions = {}
        if rng.random() < 0.3:
            ch = rng.randrange(self.channels)
            d.fg_fgv_req_valid.value = 1
            d.fg_fgv_req_channel.value = ch
            actions["fgv"] = ch
        valid = [c for c in range(self.channels) if self.model.fgv[c]]
        ch = rng.choice(valid) if valid and rng.random() < 0.5 else rng.randrange(self.channels)
        known = [w for w in range(self.fg_words)
                 if not self.model.fgv[ch] or self.model.fg[ch][w] is not None]
        # Words beyond the applied tail read as zero, so most reads stay inside it
        inside = [w for w in known if w < 4 * self.model.tail[ch]]
        if inside and rng.random() < 0.8:
            known = inside
        if known and rng.random() < 0.4:
            word = rng.choice(known)
            d.fg_coef_req_valid.value = 1
            d.fg_coef_req_channel.value = ch
            d.fg_coef_req_word.value = word
            actions["coef"] = (ch, word)
        if rng.random() < 0.35:
            ch, lag = rng.randrange(self.channels), self.random_lag()
            d.fg_hist_req_valid.value = 1
            d.fg_hist_req_channel.value = ch
            d.fg_hist_req_lag.value = lag
            actions["fg_hist"] = (ch, lag)
        if self.bg_hist_pending is None and rng.random() < 0.5:
            self.bg_hist_pending = (rng.randrange(self.channels), self.random_lag())
        # The park path is used only in PROCESS. A warm read never follows a
        # park write by less than two cycles, as in slec_bg.
        in_process = self.phase == PROCESS
        read_word = None
        warm_read = False
        if rng.random() < 0.4:
            slot, read_word = rng.randrange(self.slots), rng.randrange(self.fg_words)
            d.bg_coef_rd_req_valid.value = 1
            d.bg_coef_rd_req_slot.value = slot
            d.bg_coef_rd_req_word.value = read_word
            channel = rng.randrange(self.channels)
            d.bg_coef_rd_req_channel.value = channel
            known = self.model.park[channel][read_word] is not None or not self.model.parkv[channel]
            if (in_process and known and self.cycle - self.last_park_cycle >= 2
                    and rng.random() < 0.4):
                d.bg_coef_rd_req_warm.value = 1
                actions["warm"] = (channel, read_word)
                warm_read = True
            else:
                actions["bg_coef"] = (slot, read_word)
        if (self.park_last_word is not None and self.park_last_cycle == self.cycle - 1
                and in_process and rng.random() < 0.7):
            d.bg_parkv_set_valid.value = 1
            d.bg_parkv_set_channel.value = self.park_last_word
            actions["parkv_set"] = self.park_last_word
        self.park_last_word = None
        if allow_bg_writes and rng.random() < 0.3:
            slot, word = rng.randrange(self.slots), rng.randrange(self.fg_words)
            channel = rng.randrange(self.channels)
            tail = min(self.model.tail[channel] * 4, self.fg_words)
            park = in_process and not warm_read and rng.random() < 0.5
            if park and tail and rng.random() < 0.3:
                word = tail - 1
            if read_word is not None and (word ^ read_word) & 1 == 0:
                word ^= 1
            data = self.background_word()
            d.bg_coef_wr_valid.value = 1
            d.bg_coef_wr_slot.value = slot
            d.bg_coef_wr_word.value = word
            d.bg_coef_wr_data.value = data
            d.bg_coef_wr_channel.value = channel
            actions["bg_wr"] = (slot, word, data)
            if park:
                d.bg_coef_wr_park.value = 1
                actions["park_wr"] = (channel, word, data)
                self.last_park_cycle = self.cycle
                if word == self.model.tail[channel] * 4 - 1:
                    self.park_last_word = channel
                    self.park_last_cycle = self.cycle
        if rng.random() < 0.03:
            slot = rng.randrange(self.slots)
            tail = self.tail_rng.randint(1, self.max_tail)
            d.bg_bgv_set_valid.value = 1
            d.bg_bgv_set_slot.value = slot
            d.bg_bgv_set_tail.value = tail
            actions["bgv_set"] = (slot, tail)
        if rng.random() < 0.02:
            slot = rng.randrange(self.slots)
            d.bgv_clr_valid.value = 1
            d.bgv_clr_slot.value = slot
            actions["bgv_clr"] = slot
        self.new_readback(0.15)
        self.drive_pending()
        return actions

    def drive_apply(self, actions, channel):
        d, rng = self.dut, self.rng
        enable = rng.random() < 0.85
        new_call = rng.random() < 0.08
        tail_change = rng.random() < 0.04
        tail = rng.randint(1, self.max_tail) if tail_change or self.model.tail[channel] == 0 \
            else self.model.tail[channel]
        noise = rng.getrandbits(CFG_W)
        cfg = noise & ~((1 << CFG_ENABLE) | (0x1F << CFG_TAIL_LSB))
        cfg |= int(enable) << CFG_ENABLE | tail << CFG_TAIL_LSB
        d.apply_valid.value = 1
        d.apply_channel.value = channel
        d.apply_cfg.value = cfg
        d.apply_new_call.value = int(new_call)
        d.apply_tail_change.value = int(tail_change)
        actions["apply"] = (channel, enable, tail, new_call or tail_change)
        self.count("apply_reset", int(new_call or tail_change))

    def drive_park_clear(self, actions, rate):
        """The scheduler's park clear of a path change, mostly on parked channels."""
        d, rng = self.dut, self.rng
        if rng.random() >= rate:
            return
        parked = [c for c in range(self.channels) if self.model.parkv[c]]
        channel = rng.choice(parked) if parked and rng.random() < 0.8 \
            else rng.randrange(self.channels)
        d.parkv_clr_valid.value = 1
        d.parkv_clr_channel.value = channel
        actions["parkv_clr"] = channel

    def drive_bgv(self, slot, tail=None):
        tail = tail or self.max_tail
        self.dut.bg_bgv_set_valid.value = 1
        self.dut.bg_bgv_set_slot.value = slot
        self.dut.bg_bgv_set_tail.value = tail
        return {"bgv_set": (slot, tail)}

    def drive_hist_write(self, actions, channel, data):
        d = self.dut
        d.hist_wr_valid.value = 1
        d.hist_wr_channel.value = channel
        d.hist_wr_data.value = data
        actions["hist_wr"] = (channel, data)

    # -------------------------------------------------------------------------
    # Phases
    # -------------------------------------------------------------------------
    async def reset(self, cycles=4):
        self.in_reset = True
        self.reset_edge_pending = True
        self.expect.clear()
        self.rb_pending = None
        self.rb_open = None
        self.bg_hist_pending = None
        self.copy_queue.clear()
        self.copy_open = 0
        self.inject = None
        for index in range(cycles):
            self.reset_step = index + 1
            await self.step(lambda: self.drive_process(allow_bg_writes=False))
            self.bg_hist_pending = None
            self.rb_pending = None
            self.expect.clear()

            # The unit runs one ordinary cycle from the entry edge, so the
            # second step may still see responses
            if index == 0:
                self.reset_edge_pending = True
        self.model.reset()
        self.state_view = [0] * self.channels
        self.in_reset = False

        # The release edge still resets the unit
        await self.step(lambda: {})

    async def init_stream(self, with_traffic=True):
        """Init stream, with fixed-latency reads and readback from its first cycle."""
        self.phase = IDLE
        for index in range(self.channels):
            def drive(index=index):
                actions = self.drive_process(allow_bg_writes=False) if with_traffic else {}
                self.dut.init_valid.value = 1
                self.dut.init_index.value = index
                actions["init"] = index
                return actions
            await self.step(drive)

    def background_word(self):
        """Random coefficients with the rounding and saturation edges mixed in."""
        edges = [0x7FFFFF, 0x7FFF80, 0x7FFF7F, 0x800000, 0x800080, 0xFFFF80,
                 0xFFFF7F, 0x000080, 0x00007F, 0x000000, 0xFFFFFF]
        lanes = [self.rng.choice(edges) if self.rng.random() < 0.3
                 else self.rng.getrandbits(24) for _ in range(16)]
        word = 0
        for j, value in enumerate(lanes):
            word |= value << (24 * j)
        return word

    async def fill_background(self):
        """Write every background and park word once so that later reads have known data."""
        self.phase = PROCESS
        for channel in range(self.channels):
            for word in range(self.fg_words):
                def drive(channel=channel, word=word):
                    data = self.background_word()
                    slot = channel % self.slots
                    d = self.dut
                    d.bg_coef_wr_valid.value = 1
                    d.bg_coef_wr_slot.value = slot
                    d.bg_coef_wr_word.value = word
                    d.bg_coef_wr_data.value = data
                    d.bg_coef_wr_park.value = 1
                    d.bg_coef_wr_channel.value = channel
                    return {"bg_wr": (slot, word, data), "park_wr": (channel, word, data)}
                await self.step(drive)

    async def commit(self, passes=1, overlap=False):
        self.phase = COMMIT
        rng = self.rng
        if overlap:
            # Apply and history passes in lockstep, one channel per cycle
            for channel in range(self.channels):
                data = rng.getrandbits(128)
                while True:
                    def drive(channel=channel, data=data):
                        actions = {}
                        self.drive_apply(actions, channel)
                        self.drive_hist_write(actions, channel, data)
                        self.drive_park_clear(actions, 0.08)
                        self.new_readback(0.1)
                        self.drive_pending()
                        return actions
                    await self.step(drive)
                    assert self.actions.get("hist_wr_fire"), "history write refused in COMMIT"
                    self.count("overlap_write")
                    break
            await self.advance()
            passes -= 1
        else:
            channel = 0
            while channel < self.channels:
                def drive(channel=channel):
                    actions = {}
                    if rng.random() < 0.8:
                        self.drive_apply(actions, channel)
                    self.drive_park_clear(actions, 0.08)
                    self.new_readback(0.1)
                    self.drive_pending()
                    return actions
                await self.step(drive)
                if "apply" in self.actions:
                    channel += 1
        for _ in range(passes):
            channel = 0
            data = rng.getrandbits(128)
            while channel < self.channels:
                def drive(channel=channel, data=data):
                    actions = {}
                    if rng.random() < 0.8:
                        self.drive_hist_write(actions, channel, data)
                    self.new_readback(0.1)
                    self.drive_pending()
                    return actions
                await self.step(drive)
                if self.actions.get("hist_wr_fire"):
                    self.count("hist_write")
                    channel += 1
                    data = rng.getrandbits(128)
            await self.advance()

    async def advance(self):
        def drive():
            self.dut.hist_advance.value = 1
            self.drive_pending()
            return {}
        await self.step(drive)

    async def process(self, cycles):
        self.phase = PROCESS
        for _ in range(cycles):
            await self.step(self.drive_process)

    async def boundary(self, cycles, drive=None):
        self.phase = BOUNDARY
        for _ in range(cycles):
            def default():
                actions = {}
                self.new_readback(0.3)
                self.drive_pending()
                return actions
            await self.step(drive or default)

    def copy_tail(self, channel):
        return self.model.tail[channel] or self.max_tail

    def random_copy(self):
        """A transfer only for a channel with park-valid, because its slot wrote park first."""
        rng = self.rng
        parked = [c for c in range(self.channels) if self.model.parkv[c]]
        kind = COPY_TRANSFER if parked and rng.random() < 0.5 else COPY_CLEAR
        channel = rng.choice(parked) if kind == COPY_TRANSFER else rng.randrange(self.channels)
        slot = rng.randrange(self.slots)
        return (kind, channel, slot, self.copy_tail(channel))

    async def park_channel(self, channel, slot):
        """Sweep 7 of one slot: every word of the tail written to park, then park-valid."""
        self.phase = PROCESS
        words = min(self.copy_tail(channel) * 4, self.fg_words)
        for word in range(words):
            def drive(word=word):
                data = self.background_word()
                d = self.dut
                d.bg_coef_wr_valid.value = 1
                d.bg_coef_wr_slot.value = slot
                d.bg_coef_wr_word.value = word
                d.bg_coef_wr_data.value = data
                d.bg_coef_wr_park.value = 1
                d.bg_coef_wr_channel.value = channel
                self.new_readback(0.5)
                self.drive_pending()
                return {"bg_wr": (slot, word, data), "park_wr": (channel, word, data)}
            await self.step(drive)

        def mark():
            actions = {}
            if self.model.tail[channel]:
                self.dut.bg_parkv_set_valid.value = 1
                self.dut.bg_parkv_set_channel.value = channel
                actions["parkv_set"] = channel
            self.drive_pending()
            return actions
        await self.step(mark)
        self.last_park_cycle = self.cycle

    async def boundary_copies(self, commands, readback_rate=0.3):
        """Queue copy commands in BOUNDARY and stay there until the engine is idle."""
        self.phase = BOUNDARY
        waiting = list(commands)
        for _ in range(4000):
            def drive():
                actions = {}
                if waiting:
                    command = waiting[0]
                    d = self.dut
                    d.copy_cmd_valid.value = 1
                    d.copy_cmd_kind.value = command[0]
                    d.copy_cmd_channel.value = command[1]
                    d.copy_cmd_slot.value = command[2]
                    d.copy_cmd_tail.value = command[3]
                    actions["copy"] = command
                self.new_readback(readback_rate)
                return actions
            await self.step(drive)
            if self.actions.get("copy_fire"):
                waiting.pop(0)
            if not waiting and self.copy_open == 0 and to_int(self.dut.copy_idle):
                return
        raise AssertionError("copy engine never became idle")


    # -------------------------------------------------------------------------
    # Error correction
    # -------------------------------------------------------------------------
    async def hold(self, phase, cycles):
        """Cycles of one phase with no traffic."""
        self.phase = phase
        for _ in range(cycles):
            await self.step(lambda: {})

    def idle_cycles(self):
        """Every visit and the injection of one IDLE fit in 8 x SCRUB_WORDS + 32 cycles."""
        return 8 * self.scrub_words + 32

    async def inject_error(self, memory, index, word, positions):
        """One injection, taken at the first cycle of the next IDLE."""
        if self.phase == IDLE:
            await self.hold(BOUNDARY, 2)
        done = self.counts.get("inject_done", 0)
        self.inject = {"memory": memory, "index": index, "word": word,
                       "positions": tuple(positions)}
        await self.hold(IDLE, self.idle_cycles())
        assert self.counts.get("inject_done", 0) == done + 1, "injection not done in its IDLE"
        await self.hold(BOUNDARY, 2)

    async def clear_log(self, mask=0xF):
        def drive():
            self.dut.ecc_clear_valid.value = 1
            self.dut.ecc_clear_mask.value = mask
            return {}
        await self.step(drive)
        self.model.ecc_clear(mask)
        await self.step(lambda: {})
        self.check_log()

    async def read_one(self, port, *args):
        """One read on an engine port in PROCESS, or one readback, and its answer."""
        self.phase = PROCESS
        d = self.dut
        if port == "bg_hist":
            self.bg_hist_pending = args
            while self.bg_hist_pending is not None:
                await self.step(lambda: {})
        elif port == "rb":
            self.rb_pending = args
            while self.rb_pending is not None or self.rb_open is not None:
                await self.step(lambda: {})
            return

        def drive():
            if port == "coef":
                d.fg_coef_req_valid.value = 1
                d.fg_coef_req_channel.value = args[0]
                d.fg_coef_req_word.value = args[1]
                return {"coef": args}
            if port == "fg_hist":
                d.fg_hist_req_valid.value = 1
                d.fg_hist_req_channel.value = args[0]
                d.fg_hist_req_lag.value = args[1]
                return {"fg_hist": args}
            if port == "bg_coef":
                d.bg_coef_rd_req_valid.value = 1
                d.bg_coef_rd_req_slot.value = args[0]
                d.bg_coef_rd_req_word.value = args[1]
                return {"bg_coef": args}
            if port == "warm":
                d.bg_coef_rd_req_valid.value = 1
                d.bg_coef_rd_req_warm.value = 1
                d.bg_coef_rd_req_channel.value = args[0]
                d.bg_coef_rd_req_word.value = args[1]
                return {"warm": args}
            return {}
        if port != "bg_hist":
            await self.step(drive)
        for _ in range(LAT + 1):
            await self.step(lambda: {})

    async def ecc_setup(self):
        """Every channel enabled with the full tail, four frames of history,
        valid background, park and foreground words, and no scrubbing."""
        self.scrub_words = 0
        await self.init_stream(with_traffic=False)
        self.phase = COMMIT
        for channel in range(self.channels):
            def apply(channel=channel):
                d = self.dut
                d.apply_valid.value = 1
                d.apply_channel.value = channel
                d.apply_cfg.value = 1 << CFG_ENABLE | self.max_tail << CFG_TAIL_LSB
                d.apply_new_call.value = 1
                return {"apply": (channel, True, self.max_tail, True)}
            await self.step(apply)
        for _ in range(4):
            for channel in range(self.channels):
                data = self.rng.getrandbits(128)
                while True:
                    def write(channel=channel, data=data):
                        actions = {}
                        self.drive_hist_write(actions, channel, data)
                        return actions
                    await self.step(write)
                    if self.actions.get("hist_wr_fire"):
                        break
            await self.advance()
        await self.fill_background()
        for slot in range(self.slots):
            await self.step(lambda slot=slot: self.drive_bgv(slot))
        for channel in range(self.channels):
            await self.park_channel(channel, channel % self.slots)

        await self.boundary_copies([(COPY_TRANSFER, channel, channel % self.slots, self.max_tail)
                                    for channel in range(self.channels)], readback_rate=0)
        await self.hold(BOUNDARY, 2)
        self.check_log()

    def check_pulses(self):
        assert self.pulses == self.model.events, (
            f"cycle {self.cycle}: error pulses {self.pulses}, reads logged {self.model.events}")

    async def drain(self):
        self.phase = IDLE
        for _ in range(RB_TIMEOUT):
            if not self.expect and self.rb_open is None and self.rb_pending is None \
                    and self.bg_hist_pending is None:
                break
            await self.step(self.drive_pending)
        assert not self.expect and self.rb_open is None, "responses still owed after drain"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    rng = random.Random(int(os.environ.get("MEM_SEED", "1")))
    bench = Bench(dut, rng)
    bench.zero_payloads()
    bench.quiet()
    await bench.reset()
    return bench


def require(bench, minimums):
    for name, least in minimums.items():
        got = bench.counts.get(name, 0)
        assert got >= least, f"only {got} checks of {name}, need {least}: {bench.counts}"
    bench.dut._log.info("checks: %s", bench.counts)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_random_traffic(dut):
    """Random traffic on every port, with history wrap and a reset in mid-traffic."""
    bench = await start(dut)
    await bench.init_stream()
    await bench.fill_background()
    frames = 3 * bench.hist_words // 2 + 4
    for frame in range(frames):
        overlap = frame % 5 == 3
        passes = 2 if frame % 7 == 5 else 1
        await bench.commit(passes=passes, overlap=overlap)
        await bench.process(60)
        await bench.boundary_copies([bench.random_copy() for _ in range(bench.rng.randrange(2, 8))])
        await bench.boundary(5)
        if frame == frames // 2:
            await bench.drain()
            await bench.check_state_view()
            await bench.reset(3)
            await bench.init_stream()
    await bench.drain()
    await bench.check_state_view()
    bench.check_log()
    assert bench.pulses == [0, 0], f"error pulses {bench.pulses} without an error"
    require(bench, {"fgv": 200, "coef": 200, "fg_hist": 200, "fg_hist_nonzero": 100,
                    "bg_hist": 200, "bg_hist_nonzero": 100, "bg_coef": 200,
                    "bg_coef_nonzero": 50, "rb": 100, "rb_nonzero": 20,
                    "rb_kind0": 5, "rb_kind1": 5, "rb_kind2": 5, "rb_kind3": 5,
                    "overlap_write": 8, "apply_reset": 10, "copy_done": 40,
                    "coef_nonzero": 20, "mem_stat": 20, "warm": 50, "warm_nonzero": 20,
                    "park_write": 100, "parkv_set": 5, "parkv_clr": 10, "parkv_clr_fgv": 2})


@cocotb.test()
async def test_fill_saturation(dut):
    """Every channel enabled for more frames than the history holds."""
    bench = await start(dut)
    await bench.init_stream(with_traffic=False)
    bench.phase = COMMIT
    for channel in range(bench.channels):
        def drive(channel=channel):
            actions = {}
            d = bench.dut
            d.apply_valid.value = 1
            d.apply_channel.value = channel
            d.apply_cfg.value = 1 << CFG_ENABLE | bench.max_tail << CFG_TAIL_LSB
            d.apply_new_call.value = 1
            actions["apply"] = (channel, True, bench.max_tail, True)
            return actions
        await bench.step(drive)
    for frame in range(bench.hist_words + 3):
        bench.phase = COMMIT
        for channel in range(bench.channels):
            data = bench.rng.getrandbits(128)

            def drive(channel=channel, data=data):
                actions = {}
                bench.drive_hist_write(actions, channel, data)
                return actions
            await bench.step(drive)
            assert bench.actions.get("hist_wr_fire")
        await bench.advance()
        # Every lag of one channel, oldest beyond the fill included
        bench.phase = PROCESS
        channel = frame % bench.channels
        for lag in range(bench.hist_words + 1):
            def drive(lag=lag, channel=channel):
                d = bench.dut
                d.fg_hist_req_valid.value = 1
                d.fg_hist_req_channel.value = channel
                d.fg_hist_req_lag.value = lag
                return {"fg_hist": (channel, lag)}
            await bench.step(drive)
    await bench.drain()
    await bench.check_state_view()
    assert bench.model.fill == [bench.hist_words] * bench.channels
    require(bench, {"fg_hist": 100, "fg_hist_nonzero": 70})


@cocotb.test()
async def test_copy_sequences(dut):
    """Park writes in PROCESS, then transfers and clears of one slot in every order."""
    bench = await start(dut)
    await bench.init_stream(with_traffic=False)
    await bench.commit()
    await bench.fill_background()
    rng = bench.rng
    for round_index in range(12):
        await bench.commit()
        for slot in range(bench.slots):
            if rng.random() < 0.7:
                await bench.step(lambda slot=slot: bench.drive_bgv(slot))
        channel = rng.randrange(bench.channels)
        slot = rng.randrange(bench.slots)
        other = rng.randrange(bench.channels)
        await bench.park_channel(channel, slot)
        tail = bench.copy_tail(channel)
        transfer = (COPY_TRANSFER, channel, slot, tail)
        script = rng.choice([
            [transfer, (COPY_CLEAR, other, slot, bench.copy_tail(other))],
            [(COPY_CLEAR, other, slot, bench.copy_tail(other)), transfer],
            [transfer, (COPY_CLEAR, other, slot, bench.copy_tail(other)), transfer],
            [(COPY_CLEAR, other, (slot + 1) % bench.slots, bench.copy_tail(other)), transfer,
             (COPY_CLEAR, channel, slot, tail),
             (COPY_TRANSFER, channel, (slot + 1) % bench.slots, tail)],
        ])
        if not bench.model.parkv[channel]:
            script = [command for command in script if command[0] == COPY_CLEAR]
        await bench.boundary_copies(script, readback_rate=0.5)
        # Read back every coefficient that the script touched
        for kind, index, limit in ((RB_FG, channel, bench.taps), (RB_PARK, channel, bench.taps),
                                   (RB_BG, slot, bench.taps)):
            for element in range(0, limit, 5):
                bench.rb_pending = (kind, index, element)
                while bench.rb_pending is not None or bench.rb_open is not None:
                    await bench.step(lambda: {})
        await bench.process(20)
    await bench.drain()
    await bench.check_state_view()
    require(bench, {"copy_done": 25, "rb": 200, "rb_nonzero": 100, "mem_stat": 10,
                    "parkv_set": 6})


@cocotb.test()
async def test_park_clear_after_path_change(dut):
    """A park clear drops the park region of a channel with a valid foreground.
    Readback of park and warm reads return zero and the foreground stays, until
    the next sweep 7 of the channel sets park-valid again."""
    bench = await start(dut)
    await bench.init_stream(with_traffic=False)
    bench.phase = COMMIT
    for channel in range(bench.channels):
        def drive(channel=channel):
            d = bench.dut
            d.apply_valid.value = 1
            d.apply_channel.value = channel
            d.apply_cfg.value = 1 << CFG_ENABLE | bench.max_tail << CFG_TAIL_LSB
            d.apply_new_call.value = 1
            return {"apply": (channel, True, bench.max_tail, True)}
        await bench.step(drive)
    await bench.fill_background()

    channel, slot = 1, bench.slots - 1
    await bench.step(lambda: bench.drive_bgv(slot))
    await bench.park_channel(channel, slot)
    await bench.boundary_copies([(COPY_TRANSFER, channel, slot, bench.max_tail)])
    assert bench.model.fgv[channel] and bench.model.parkv[channel]

    # Path change applied in the next COMMIT
    bench.phase = COMMIT

    def clear():
        bench.dut.parkv_clr_valid.value = 1
        bench.dut.parkv_clr_channel.value = channel
        return {"parkv_clr": channel}
    await bench.step(clear)
    await bench.step(lambda: {})

    async def read_region(kind):
        for element in range(0, bench.taps, 3):
            bench.rb_pending = (kind, channel, element)
            while bench.rb_pending is not None or bench.rb_open is not None:
                await bench.step(lambda: {})

    async def warm_reads():
        bench.phase = PROCESS
        for word in range(bench.max_tail * 4):
            def drive(word=word):
                d = bench.dut
                d.bg_coef_rd_req_valid.value = 1
                d.bg_coef_rd_req_slot.value = slot
                d.bg_coef_rd_req_word.value = word
                d.bg_coef_rd_req_channel.value = channel
                d.bg_coef_rd_req_warm.value = 1
                return {"warm": (channel, word)}
            await bench.step(drive)
        for _ in range(BG_LAT + 1):
            await bench.step(lambda: {})

    await read_region(RB_PARK)
    await read_region(RB_FG)
    await warm_reads()
    await bench.check_state_view()
    assert bench.state_view[channel] == 1 << STATE_FG_VALID_BIT
    before = bench.counts.get("warm_nonzero", 0)

    # The next sweep 7 of the channel makes the region valid again
    await bench.park_channel(channel, slot)
    await bench.step(lambda: {})
    await bench.step(lambda: {})
    await warm_reads()
    await read_region(RB_PARK)
    await bench.drain()
    await bench.check_state_view()
    assert bench.state_view[channel] == (1 << STATE_FG_VALID_BIT | 1 << STATE_PARK_VALID_BIT)
    assert bench.counts.get("warm_nonzero", 0) > before, "no warm read after the new park"
    require(bench, {"parkv_clr_fgv": 1, "warm": 2 * bench.max_tail * 4, "rb_nonzero": 20})


# -----------------------------------------------------------------------------
# Error correction tests
# -----------------------------------------------------------------------------
def stored_bit(codeword, bit):
    """Stored position of data bit 0 to 31, or of check bit j as 32 + j."""
    return CODE_BITS * codeword + bit


def error_patterns(rng, codes):
    """Single data bit, single check bit, two bits in one codeword, two
    codewords with one bit each, and one position named twice."""
    first = rng.randrange(codes)
    second = (first + 1 + rng.randrange(codes - 1)) % codes
    bit = rng.randrange(DATA_BITS)
    return [
        ("corrected", [stored_bit(first, bit)]),
        ("check bit", [stored_bit(second, DATA_BITS + rng.randrange(7))]),
        ("uncorrectable", [stored_bit(first, bit), stored_bit(first, (bit + 9) % DATA_BITS)]),
        ("two codewords", [stored_bit(second, 3), stored_bit(first, 30)]),
        ("same bit twice", [stored_bit(second, bit)] * 2),
    ]


@cocotb.test()
async def test_ecc_reads(dut):
    """Corrected and uncorrectable words on every read port, with counts,
    captures, pulses and clears of the error log."""
    bench = await start(dut)
    await bench.ecc_setup()
    rng = bench.rng
    words = bench.fg_words
    lags = 4
    for memory in (MEM_FG, MEM_PARK, MEM_HIST, MEM_BG):
        limit = bench.slots if memory == MEM_BG else bench.channels
        for case, (name, positions) in enumerate(error_patterns(rng, CODES[memory])):
            index = (case + 3 * memory) % limit
            word = rng.randrange(lags if memory == MEM_HIST else words)
            await bench.clear_log()
            await bench.inject_error(memory, index, word, positions)
            if memory == MEM_FG:
                reads = [("coef", index, word), ("rb", RB_FG, index, 16 * word + 3),
                         ("coef", index, word)]
            elif memory == MEM_PARK:
                reads = [("warm", index, word), ("rb", RB_PARK, index, 16 * word + 5)]
            elif memory == MEM_HIST:
                reads = [("fg_hist", index, word), ("bg_hist", index, word),
                         ("rb", RB_HIST, index, 8 * word + 2)]
            else:
                reads = [("bg_coef", index, word), ("rb", RB_BG, index, 16 * word + 7)]
            for read in reads:
                await bench.read_one(*read)
            if memory == MEM_BG:
                # A transfer reads the word once more and writes it corrected, or as zero
                await bench.boundary_copies([(COPY_TRANSFER, index, index, bench.max_tail)],
                                            readback_rate=0)
                await bench.read_one("coef", index, word)
            await bench.hold(BOUNDARY, 2)
            bench.check_log()
            bench.check_pulses()
            bench.count("ecc_case_" + name.replace(" ", "_"))
    await bench.drain()
    bench.check_log()
    require(bench, {"ecc_case_corrected": 4, "ecc_case_uncorrectable": 4, "inject_done": 20,
                    "bg_hist_error": 1, "bg_coef_error": 2, "rb_error": 4, "log_check": 40})


@cocotb.test()
async def test_ecc_invalid_reads(dut):
    """Errors in invalid data are neither returned nor counted."""
    bench = await start(dut)
    await bench.ecc_setup()
    double = [stored_bit(0, 1), stored_bit(0, 2)]

    # A new call clears FG-valid, park-valid and the fill count of channel 1
    bench.phase = COMMIT

    def new_call():
        d = bench.dut
        d.apply_valid.value = 1
        d.apply_channel.value = 1
        d.apply_cfg.value = 1 << CFG_ENABLE | bench.max_tail << CFG_TAIL_LSB
        d.apply_new_call.value = 1
        return {"apply": (1, True, bench.max_tail, True)}
    await bench.step(new_call)
    for memory, word in ((MEM_FG, 0), (MEM_PARK, 1), (MEM_HIST, 2)):
        await bench.inject_error(memory, 1, word, double)
    await bench.read_one("coef", 1, 0)
    await bench.read_one("warm", 1, 1)
    await bench.read_one("fg_hist", 1, 2)
    await bench.read_one("bg_hist", 1, 2)
    for kind, element in ((RB_FG, 0), (RB_PARK, 16), (RB_HIST, 16)):
        await bench.read_one("rb", kind, 1, element)

    # Background words at or above the tail that made the slot valid
    slot = 1
    if bench.max_tail > 1:
        await bench.step(lambda: bench.drive_bgv(slot, 1))
        word = 4
    else:
        def clear():
            bench.dut.bgv_clr_valid.value = 1
            bench.dut.bgv_clr_slot.value = slot
            return {"bgv_clr": slot}
        await bench.step(clear)
        word = 2
    await bench.inject_error(MEM_BG, slot, word, double)
    await bench.read_one("bg_coef", slot, word)
    await bench.read_one("rb", RB_BG, slot, 16 * word)
    await bench.boundary_copies([(COPY_TRANSFER, 2, slot, bench.max_tail)], readback_rate=0)
    await bench.read_one("coef", 2, word)
    await bench.drain()
    bench.check_log()
    bench.check_pulses()
    assert bench.model.events == [0, 0], "an invalid read was logged by the model"
    require(bench, {"inject_done": 4, "log_check": 2})


@cocotb.test()
async def test_ecc_scrub(dut):
    """Scrub visits in address order with wrap, write-back of corrected words,
    uncorrectable words left and counted at every visit."""
    bench = await start(dut)
    await bench.ecc_setup()
    rng = bench.rng
    addresses = bench.channels * bench.fg_words
    targets = [(MEM_FG, 1, 2, [stored_bit(3, 7)]),
               (MEM_PARK, 2, 0, [stored_bit(7, 34)]),
               (MEM_FG, 3, 1, [stored_bit(2, 4), stored_bit(2, 5)]),
               (MEM_PARK, bench.channels - 1, bench.fg_words - 1, [stored_bit(0, 0)])]
    for memory, channel, word, positions in targets:
        await bench.inject_error(memory, channel, word, positions)

    # One IDLE with no visits, then passes over all addresses in three IDLEs
    bench.scrub_words = 0
    await bench.hold(IDLE, 40)
    bench.scrub_words = addresses // 3 + 1
    for _ in range(4):
        await bench.hold(IDLE, bench.idle_cycles())
        await bench.hold(COMMIT, 12)
        bench.check_log()
        bench.check_pulses()
        await bench.hold(BOUNDARY, 2)
    assert bench.model.counts[MEM_FG][1] >= 1 and bench.model.counts[MEM_FG][0] == 1
    assert bench.model.counts[MEM_PARK][0] == 2

    # Scrubbed words read clean, the uncorrectable one still counts
    bench.scrub_words = 0
    before = list(bench.model.events)
    await bench.read_one("coef", 1, 2)
    await bench.read_one("warm", 2, 0)
    assert bench.model.events == before
    await bench.read_one("coef", 3, 1)
    await bench.drain()
    bench.check_log()
    bench.check_pulses()
    require(bench, {"inject_done": 4, "log_check": 5, "coef_nonzero": 1})


@cocotb.test()
async def test_ecc_history_injection_commit(dut):
    """A history injection in a one-cycle IDLE holds off the commit that
    follows, so the commit's writes land after it."""
    bench = await start(dut)
    await bench.ecc_setup()
    channel, lag = 2, 3
    bench.inject = {"memory": MEM_HIST, "index": channel, "word": lag,
                    "positions": (stored_bit(1, 12),)}
    await bench.hold(IDLE, 1)
    bench.phase = COMMIT
    held = 0
    for target in range(bench.channels):
        data = bench.rng.getrandbits(128)
        while True:
            def write(target=target, data=data):
                actions = {}
                bench.drive_hist_write(actions, target, data)
                return actions
            await bench.step(write)
            if bench.actions.get("hist_wr_fire"):
                break
            held += 1
    await bench.advance()
    assert held > 0, "the commit was not held off during the injection"
    assert bench.counts.get("inject_done", 0) == 1
    await bench.read_one("fg_hist", channel, lag + 1)
    await bench.read_one("rb", RB_HIST, channel, 8 * (lag + 1))
    await bench.drain()
    bench.check_log()
    bench.check_pulses()
    assert bench.model.counts[MEM_HIST][0] == 2


@cocotb.test()
async def test_readback_after_transfer(dut):
    """Readback of the last word of a transfer offered at every cycle around
    its last write returns the word before or after it, and never an error."""
    bench = await start(dut)
    await bench.ecc_setup()
    channel, slot = 0, 1
    word = bench.fg_words - 1
    for offset in range(4 * bench.fg_words + 4, 4 * bench.fg_words + 16):
        # New background words so that every transfer changes the foreground
        bench.phase = PROCESS
        for w in range(bench.fg_words):
            def write(w=w):
                data = bench.background_word()
                d = bench.dut
                d.bg_coef_wr_valid.value = 1
                d.bg_coef_wr_slot.value = slot
                d.bg_coef_wr_word.value = w
                d.bg_coef_wr_data.value = data
                return {"bg_wr": (slot, w, data)}
            await bench.step(write)
        bench.phase = BOUNDARY
        started = None
        for cycle in range(400):
            def drive():
                actions = {}
                if started is None:
                    d = bench.dut
                    d.copy_cmd_valid.value = 1
                    d.copy_cmd_kind.value = COPY_TRANSFER
                    d.copy_cmd_channel.value = channel
                    d.copy_cmd_slot.value = slot
                    d.copy_cmd_tail.value = bench.max_tail
                    actions["copy"] = (COPY_TRANSFER, channel, slot, bench.max_tail)
                return actions
            await bench.step(drive)
            if started is None and bench.actions.get("copy_fire"):
                started = cycle
            if started is not None and cycle - started == offset - 4 * bench.fg_words:
                bench.rb_pending = (RB_FG, channel, 16 * word + 1)
            if started is not None and bench.copy_open == 0 and bench.rb_pending is None \
                    and bench.rb_open is None and cycle - started > offset:
                break
        bench.count("transfer_readback")
    await bench.drain()
    bench.check_log()
    require(bench, {"transfer_readback": 12, "copy_done": 12})


# 65,540 cycles of reads, so only the smallest build runs it
@cocotb.test(skip=os.environ.get("MEM_SATURATION") != "1")
async def test_ecc_count_saturation(dut):
    """Counts stop at 65,535 and every read still pulses, and a clear starts
    them again."""
    bench = await start(dut)
    await bench.ecc_setup()
    await bench.inject_error(MEM_FG, 0, 0, [stored_bit(5, 1), stored_bit(5, 2)])
    await bench.inject_error(MEM_PARK, 0, 0, [stored_bit(2, 33)])
    bench.phase = PROCESS

    def drive():
        d = bench.dut
        d.fg_coef_req_valid.value = 1
        d.fg_coef_req_channel.value = 0
        d.fg_coef_req_word.value = 0
        d.bg_coef_rd_req_valid.value = 1
        d.bg_coef_rd_req_warm.value = 1
        d.bg_coef_rd_req_channel.value = 0
        d.bg_coef_rd_req_word.value = 0
        return {"coef": (0, 0), "warm": (0, 0)}
    for _ in range(0x10000 + 4):
        await bench.step(drive)
    await bench.hold(BOUNDARY, LAT + 2)
    bench.check_log()
    bench.check_pulses()
    assert bench.model.counts[MEM_FG] == [0, 0xFFFF]
    assert bench.model.counts[MEM_PARK] == [0xFFFF, 0]
    await bench.clear_log(1 << MEM_FG)
    await bench.read_one("coef", 0, 0)
    bench.check_log()
    assert bench.model.counts[MEM_FG] == [0, 1]
