# =============================================================================
# tb_csr.py
# slec_csr cocotb tests
# =============================================================================

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import csr_model as m

TIMEOUT_CYCLES = 400000
STAT_WINDOW = 24

# Wait bound of a per-channel access or a GROUP_RESERVE write (interface
# specification, section 7.1): its own cycles, and NUM_CHANNELS + PASS_EXTRA
# more for each configuration pass that runs meanwhile
ACCESS_OWN = 16
PASS_EXTRA = 4

# Latency from a change of the enabled spans to the largest span of the design
SPAN_LATENCY = 3

# Span codes (D + 1) x 2^MSEL that a CH_XFER value can give, and their spans
SPAN_CODES = sorted({(d + 1) << msel for d in range(1, 16) for msel in range(4)})


def param(name, default):
    return int(os.environ.get(name, default))


# -----------------------------------------------------------------------------
# Testbench
# -----------------------------------------------------------------------------
class Testbench:
    def __init__(self, dut):
        self.dut = dut
        self.channels = param("CSR_CHANNELS", 8)
        self.taps = param("CSR_TAPS", 64)
        self.groups = param("CSR_GROUPS", 8)
        self.slots = self.channels // 2
        options = param("CSR_OPTIONS", 1)
        self.frame_init = param("CSR_FRAME_INIT", 450000)
        self.quantum_init = param("CSR_QUANTUM_INIT", 256)
        self.model = m.CsrModel(self.channels, self.taps, self.slots, self.groups,
                                options, options, options, self.frame_init,
                                self.quantum_init)
        self.rng = random.Random(param("CSR_SEED", 1))
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk,
                             timeout_max=20000)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.cycle = 0
        self.in_reset = True
        self.init_seen = 0
        self.rx_banks = deque()
        self.apply_banks = deque()
        self.rx_next = 0
        self.apply_next = 0
        self.rx_passes = 0
        self.apply_passes = 0
        self.apply_done = 0
        self.pass_window = False
        self.access_cycles = 0
        self.access_passes = 0
        self.access_active = 0
        self.access_init = 0
        self.worst_config_wait = 0
        self.worst_config_own = 0
        self.worst_passes = 0
        self.span_history = deque()
        self.irq_stable = 0
        self.irq_last = False
        self.rb_value = None
        self.rb_error = False
        self.rb_next_error = False
        self.rb_error_rate = 0.0
        self.rb_errors = 0
        self.rb_requests = 0
        self.rb_pending = deque()
        self.inject_auto = True
        self.inject_delay = (0, 12)
        self.inject_pending = False
        self.injections = 0
        self.clear_pulses = 0
        self.log_driver = None
        self.after_release = False
        self.ev_accepted = 0
        self.ev_stall = 0
        self.errors = []
        self.stat_history = deque()
        self.stat_taken = {port: 0 for port in m.PORTS}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.readback_memory())
        cocotb.start_soon(self.inject_memory())

    def idle_inputs(self):
        dut = self.dut
        for name in ("seq_rx_start", "seq_apply_start", "seq_pending",
                     "seq_overrun", "seq_lost", "ev_valid",
                     "rb_req_ready", "rb_rsp_valid", "ev_stream"):
            getattr(dut, name).value = 0
        dut.seq_rx_rin_bank.value = 0
        dut.seq_apply_rin_bank.value = 0
        dut.seq_phase.value = 0
        dut.ev_channel.value = 0
        dut.ev_code.value = 0
        for port in m.PORTS:
            for name in ("valid", "channel", "id", "value"):
                getattr(dut, f"{port}_{name}").value = 0
        dut.rb_rsp_data.value = 0
        for name in ("rb_rsp_error", "inject_done", "ecc_corrected", "ecc_uncorrectable",
                     "ecc_count", "ecc_capture"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=5, wait_init=True):
        dut = self.dut
        # Reset is driven just after a rising edge so that the mid-cycle
        # monitor always sees the level that the next edge will sample
        await RisingEdge(dut.clk)
        self.in_reset = True
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self.model.reset()
        self.rx_banks.clear()
        self.apply_banks.clear()
        self.rx_next = 0
        self.apply_next = 0
        self.init_seen = 0
        self.pass_window = False
        self.inject_pending = False
        dut.rst_n.value = 1
        self.in_reset = False
        if wait_init:
            await self.wait_init()

    async def wait_init(self):
        while True:
            await FallingEdge(self.dut.clk)
            if not int(self.dut.init_busy.value):
                break
        self.check(self.init_seen == self.channels,
                   f"init stream covered {self.init_seen} channels")

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            raise AssertionError(f"cycle {self.cycle}: {message}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Monitor, sampled in the middle of every cycle
    # -------------------------------------------------------------------------
    async def monitor(self):
        dut = self.dut
        init_cycles = 0
        reset_cycles = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                # Outputs are checked once the unit has taken its first reset
                # edge, one edge after the entry edge
                if reset_cycles >= 2:
                    self.check(int(dut.s_apb_pready.value) == 0, "PREADY high in reset")
                    self.check(int(dut.irq.value) == 0, "irq high in reset")
                    self.check(int(dut.init_busy.value) == 1, "init_busy low in reset")
                    self.check(int(dut.inject_valid.value) == 0, "inject_valid high in reset")
                    self.check(int(dut.ecc_clear_valid.value) == 0,
                               "ecc_clear_valid high in reset")
                reset_cycles += 1
                init_cycles = 0
                self.span_history.clear()
                continue

            # The release edge still resets the unit, so the cycle it samples
            # belongs to the reset
            if reset_cycles:
                if reset_cycles >= 2:
                    self.check(int(dut.s_apb_pready.value) == 0, "PREADY high before release")
                    self.check(int(dut.irq.value) == 0, "irq high before release")
                reset_cycles = 0
                self.after_release = True
                continue

            # Initialization stream
            if int(dut.init_busy.value):
                init_cycles += 1
                self.check(int(dut.s_apb_pready.value) == 0, "PREADY high during init")
                if int(dut.init_valid.value):
                    self.check(int(dut.init_index.value) == self.init_seen,
                               f"init_index {int(dut.init_index.value)}")
                    self.init_seen += 1
                self.check(init_cycles <= self.channels + 8, "init stream too long")
            else:
                self.check(int(dut.init_valid.value) == 0, "init_valid after init")

            self.sample_log_inputs()
            self.sample_apb()
            self.sample_ecc()
            self.sample_streams()
            self.sample_passes()
            self.sample_irq()
            self.sample_span()
            self.check(int(dut.tone_frequency.value) == self.model.tone_frequency,
                       f"tone_frequency 0x{int(dut.tone_frequency.value):08x}")
            self.check(int(dut.tone_release.value) == self.model.tone_release,
                       f"tone_release 0x{int(dut.tone_release.value):08x}")
            reserve = sum(value << (9 * g) for g, value in
                          enumerate(self.model.reserve_applied[:self.groups]))
            self.check(int(dut.group_reserve.value) == reserve,
                       f"group_reserve 0x{int(dut.group_reserve.value):x}, "
                       f"expected 0x{reserve:x}")

    def sample_span(self):
        """The largest enabled span of the design follows the model SPAN_LATENCY
        cycles late."""
        dut = self.dut
        if int(dut.init_busy.value):
            self.span_history.clear()
            return
        self.span_history.append(self.model.largest_span())
        if len(self.span_history) > SPAN_LATENCY:
            expected = self.span_history.popleft()
            got = int(dut.u_span.largest_reg.value) * 8
            self.check(got == expected, f"largest span {got}, expected {expected}")

    def sample_apb(self):
        dut = self.dut
        if not (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)):
            self.access_cycles = 0
            return
        self.access_cycles += 1
        # Configuration passes that hold the access: one not drained when it
        # begins, and every one that begins during it. Only registers are
        # sampled, because the inputs seen here are those of the last edge.
        active = int(dut.u_cfg.pass_active_reg.value)
        if self.access_cycles == 1:
            self.access_passes = int(not int(dut.u_cfg.pass_drained.value))
            self.access_init = 0
        elif active and not self.access_active:
            self.access_passes += 1
        self.access_active = active
        self.access_init += int(dut.init_busy.value)
        if not int(dut.s_apb_pready.value):
            return
        addr = int(dut.s_apb_paddr.value)
        error = int(dut.s_apb_pslverr.value)
        if addr >> 16 == 1 or m.GROUP_RESERVE <= addr < m.GROUP_RESERVE + 32:
            own = self.access_cycles - self.access_init
            bound = ACCESS_OWN + self.access_passes * (self.channels + PASS_EXTRA)
            self.worst_config_wait = max(self.worst_config_wait, own)
            self.worst_passes = max(self.worst_passes, self.access_passes)
            if not self.access_passes:
                self.worst_config_own = max(self.worst_config_own, own)
            self.check(own <= bound,
                       f"channel access took {own} cycles after the init stream with "
                       f"{self.access_passes} passes, bound {bound}")
            if self.access_passes <= 2:
                self.check(own <= 2 * self.channels + 32,
                           f"channel access took {own} cycles")
        if addr == m.QUANTUM:
            # A QUANTUM write waits for its check and for no pass
            own = self.access_cycles - self.access_init
            self.check(own <= ACCESS_OWN, f"QUANTUM access took {own} cycles")
        if int(dut.s_apb_pwrite.value):
            data = int(dut.s_apb_pwdata.value)
            strb = int(dut.s_apb_pstrb.value)
            if addr >> 16 == 1 and not self.model.write_error(addr, data, strb):
                self.check(not self.pass_window, "shadow write completed inside a pass")
            expected = self.model.write(addr, data, strb)
            self.check(error == expected,
                       f"write 0x{addr:05x} PSLVERR {error}, expected {expected}")
            return
        value = int(dut.s_apb_prdata.value)
        if addr == m.RB_DATA and not self.model.read_error(addr):
            self.check(self.rb_value is not None, "RB_DATA completed without a response")
        expected, expected_error = self.model.read(addr, self.rb_value, self.rb_error)
        self.rb_value = None
        self.rb_error = False
        self.check(error == expected_error,
                   f"read 0x{addr:05x} PSLVERR {error}, expected {expected_error}")
        if expected is None:
            self.model.pop_event(value)
        elif not (addr >> 16 == 2 and self.stat_read_ok(addr, value)):
            self.check(value == expected,
                       f"read 0x{addr:05x} = 0x{value:08x}, expected 0x{expected:08x}")

    def stat_snapshot(self, channel):
        """Remember a channel's statistics before an update changes them."""
        if 0 <= channel < self.channels:
            values = {addr: self.model.read(addr)[0] for addr in self.stat_addrs(channel)}
            self.stat_history.append((self.cycle, channel, values))
        while self.stat_history and self.stat_history[0][0] < self.cycle - STAT_WINDOW:
            self.stat_history.popleft()

    def stat_read_ok(self, addr, value):
        """A read that meets an update may return the value before it."""
        return any(values.get(addr) == value for _, _, values in self.stat_history)

    def sample_streams(self):
        dut = self.dut
        if int(dut.ev_valid.value):
            if int(dut.ev_ready.value):
                self.ev_accepted += 1
                self.stat_snapshot(int(dut.ev_channel.value))
                self.model.frame_event(int(dut.ev_channel.value),
                                       int(dut.ev_stream.value),
                                       int(dut.ev_code.value))
            else:
                self.ev_stall += 1
        taken = 0
        for port in m.PORTS:
            if int(getattr(dut, f"{port}_valid").value) and \
                    int(getattr(dut, f"{port}_ready").value):
                taken += 1
                channel = int(getattr(dut, f"{port}_channel").value)
                self.stat_snapshot(channel)
                self.model.statistic(channel, int(getattr(dut, f"{port}_id").value),
                                     int(getattr(dut, f"{port}_value").value), port)
                self.stat_taken[port] += 1
        self.check(taken <= 1, f"{taken} statistics ports taken in one cycle")
        if int(dut.seq_overrun.value):
            self.model.overrun()
        if int(dut.seq_lost.value):
            self.model.lost()

    def sample_passes(self):
        dut = self.dut
        if int(dut.rxcfg_valid.value):
            channel = int(dut.rxcfg_channel.value)
            self.check(channel == self.rx_next, f"reception channel {channel}")
            self.check(not int(dut.apply_valid.value), "both passes at once")
            if channel == 0:
                self.check(bool(self.rx_banks), "reception pass without a start")
                self.rx_bank = self.rx_banks.popleft()
                self.pass_window = True
            got = (int(dut.rxcfg_enable.value), int(dut.rxcfg_law.value),
                   int(dut.rxcfg_hpf.value), int(dut.rxcfg_new_call.value))
            expected = self.model.reception(channel, self.rx_bank)
            self.check(got == expected, f"reception ch {channel} {got}, expected {expected}")
            last = channel == self.channels - 1
            self.check(int(dut.rxcfg_last.value) == last, "rxcfg_last")
            self.rx_next = 0 if last else channel + 1
            if last:
                self.rx_passes += 1
                self.pass_window = False
        if int(dut.apply_valid.value):
            channel = int(dut.apply_channel.value)
            self.check(channel == self.apply_next, f"apply channel {channel}")
            if channel == 0:
                self.check(bool(self.apply_banks), "apply pass without a start")
                self.apply_bank = self.apply_banks.popleft()
                self.pass_window = True
            got = (int(dut.apply_cfg.value), int(dut.apply_new_call.value),
                   int(dut.apply_tail_change.value))
            expected = self.model.apply(channel, self.apply_bank)
            self.check(got == expected,
                       f"apply ch {channel} (0x{got[0]:x}, {got[1]}, {got[2]}), expected "
                       f"(0x{expected[0]:x}, {expected[1]}, {expected[2]})")
            last = channel == self.channels - 1
            self.check(int(dut.apply_last.value) == last, "apply_last")
            self.apply_next = 0 if last else channel + 1
            if last:
                self.apply_passes += 1
                self.pass_window = False
        if int(dut.apply_done.value):
            self.apply_done += 1
            self.check(self.apply_done == self.apply_passes, "apply_done without a pass")

    # Every input below is driven at a falling edge, so the value seen here is
    # the one that the last rising edge took. The access that completes now was
    # decided at that edge, before its pulses took effect.
    def sample_log_inputs(self):
        dut = self.dut
        count = int(dut.ecc_count.value)
        capture = int(dut.ecc_capture.value)
        self.model.ecc_count = [(count >> (32 * mem)) & m.U32 for mem in range(m.MEMS)]
        self.model.ecc_capture = [(capture >> (32 * mem)) & m.U32 for mem in range(m.MEMS)]

    def sample_ecc(self):
        dut = self.dut
        model = self.model
        # Pulses seen in the first cycle after release were taken by the last
        # edge of the reset
        taken = not self.after_release
        self.after_release = False
        if taken and int(dut.inject_done.value):
            self.check(model.inject_busy, "inject_done without a request")
            model.inject_done()
            self.inject_pending = False
        if taken:
            model.ecc_logged(int(dut.ecc_corrected.value), int(dut.ecc_uncorrectable.value))

        valid = int(dut.inject_valid.value)
        self.check(valid == model.inject_busy,
                   f"inject_valid {valid}, expected {int(model.inject_busy)}")
        if valid:
            got = tuple(int(getattr(dut, f"inject_{name}").value) for name in
                        ("mem", "index", "word", "first", "first_en", "second", "second_en"))
            self.check(got == model.inject_copy,
                       f"injection {got}, expected {model.inject_copy}")
        self.check(int(dut.ecc_scrub_words.value) == model.scrub_words,
                   f"ecc_scrub_words {int(dut.ecc_scrub_words.value)}")
        clear_valid = int(dut.ecc_clear_valid.value)
        self.check(clear_valid == (model.clear_pulse is not None),
                   f"ecc_clear_valid {clear_valid}, expected {model.clear_pulse}")
        if clear_valid:
            self.clear_pulses += 1
            self.check(int(dut.ecc_clear_mask.value) == model.clear_pulse,
                       f"ecc_clear_mask 0x{int(dut.ecc_clear_mask.value):x}, "
                       f"expected 0x{model.clear_pulse:x}")
        model.clear_pulse = None

    def sample_irq(self):
        expected = self.model.irq()
        if expected != self.irq_last:
            self.irq_stable = 0
        self.irq_last = expected
        self.irq_stable += 1
        if self.irq_stable > 4:
            self.check(int(self.dut.irq.value) == expected,
                       f"irq {int(self.dut.irq.value)}, expected {int(expected)}")

    # -------------------------------------------------------------------------
    # Readback memory stub
    # -------------------------------------------------------------------------
    async def readback_memory(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.rb_req_ready.value = 0
            dut.rb_rsp_valid.value = 0
            if self.rb_error_rate:
                dut.rb_rsp_error.value = self.rng.getrandbits(1)
            if self.in_reset:
                self.rb_pending.clear()
                continue
            if self.rb_pending:
                due, value = self.rb_pending[0]
                if self.cycle >= due:
                    self.rb_pending.popleft()
                    dut.rb_rsp_valid.value = 1
                    dut.rb_rsp_data.value = value
                    dut.rb_rsp_error.value = int(self.rb_next_error)
                    self.rb_value = value
                    self.rb_error = self.rb_next_error
                    self.rb_errors += int(self.rb_next_error)
            if int(dut.rb_req_valid.value) and self.rng.random() < 0.4:
                kind = int(dut.rb_req_kind.value)
                index = int(dut.rb_req_index.value)
                element = int(dut.rb_req_element.value)
                model = self.model
                self.check((kind, index, element) ==
                           (model.rb_kind, model.rb_index, model.rb_element),
                           f"readback request {(kind, index, element)}")
                self.check(model.readback_ok(), "readback request outside the build")
                self.check(not self.rb_pending, "second readback request in flight")
                dut.rb_req_ready.value = 1
                self.rb_requests += 1
                value = self.rng.randrange(1 << 24)
                self.rb_pending.append((self.cycle + self.rng.randint(1, 12), value))

    # -------------------------------------------------------------------------
    # Injection write stub
    # -------------------------------------------------------------------------
    # The write lands a few cycles after the request, and never while an APB
    # access is queued, so that the PSLVERR predicted for a START write when it
    # is queued still holds when it completes.
    async def inject_memory(self):
        dut = self.dut
        wait = None
        driving = False
        while True:
            await FallingEdge(dut.clk)
            if driving:
                dut.inject_done.value = 0
                driving = False
            if self.in_reset or not self.inject_auto:
                wait = None
                continue
            if not int(dut.inject_valid.value) or self.inject_pending:
                continue
            if wait is None:
                wait = self.rng.randint(*self.inject_delay)
            if wait > 0:
                wait -= 1
            elif self.apb._idle.is_set() and not int(dut.s_apb_psel.value):
                dut.inject_done.value = 1
                driving = True
                self.inject_pending = True
                self.injections += 1
                wait = None

    async def wait_injection(self):
        await self.wait_until(lambda: not self.model.inject_busy, limit=200,
                              what="injection done")

    # -------------------------------------------------------------------------
    # Error log stub
    # -------------------------------------------------------------------------
    async def drive_log(self, pulse_rate=0.0):
        """New counts and captures in every cycle, and random log pulses."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.ecc_count.value = self.rng.getrandbits(32 * m.MEMS)
            dut.ecc_capture.value = self.rng.getrandbits(32 * m.MEMS)
            dut.ecc_corrected.value = int(self.rng.random() < pulse_rate)
            dut.ecc_uncorrectable.value = int(self.rng.random() < pulse_rate)

    def start_log(self, pulse_rate=0.0):
        self.log_driver = cocotb.start_soon(self.drive_log(pulse_rate))

    async def stop_log(self):
        self.log_driver.cancel()
        await FallingEdge(self.dut.clk)
        self.dut.ecc_corrected.value = 0
        self.dut.ecc_uncorrectable.value = 0

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    async def write(self, addr, data, strb=0xF):
        busy = False if self.inject_pending else None
        error = self.model.write_error(addr, data, strb, busy=busy)
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def read(self, addr):
        error = self.model.read_error(addr)
        if addr == m.RB_DATA:
            self.rb_next_error = bool(not error and self.rb_error_rate and
                                      self.rng.random() < self.rb_error_rate)
            error = error or self.rb_next_error
        return await self.apb.read(addr, error_expected=error)

    def cfg_addr(self, channel, offset):
        return m.CFG_BASE + m.STRIDE * channel + offset

    def stat_addr(self, channel, offset):
        return m.STAT_BASE + m.STRIDE * channel + offset

    def stat2_addr(self, channel, offset):
        return m.STAT2_BASE + m.STRIDE * channel + offset

    def stat_addrs(self, channel):
        return ([self.stat_addr(channel, offset) for offset in range(0, m.ST_ERRORS + 4, 4)] +
                [self.stat2_addr(channel, offset)
                 for offset in range(0, m.ST_NEAR_CLIPPED + 4, 4)])

    def random_ctrl(self, legal=True):
        rng = self.rng
        value = rng.getrandbits(32)
        nt = self.taps // 64
        value &= ~((0x3 << 1) | (0x7 << 12) | (0x1F << 16))
        value |= rng.randrange(3) << 1
        value |= rng.randrange(self.groups) << 12
        value |= rng.randint(1, nt) << 16
        if not legal:
            pick = rng.randrange(4)
            if pick == 0:
                value |= 3 << 1
            elif pick == 1:
                value &= ~(0x1F << 16)
            elif pick == 2:
                value = (value & ~(0x1F << 16)) | (rng.randint(nt + 1, 31) << 16)
            elif self.groups < 8:
                value = (value & ~(0x7 << 12)) | (rng.randint(self.groups, 7) << 12)
            else:
                value |= 3 << 1
        return value

    def random_xfer(self, legal=True):
        value = self.rng.getrandbits(32)
        value &= ~(0xF << 20)
        if legal:
            value |= self.rng.randint(1, 15) << 20
        return value

    async def random_config_write(self, channel=None):
        rng = self.rng
        channel = rng.randrange(self.channels) if channel is None else channel
        pick = rng.randrange(10)
        if pick < 4:
            await self.write(self.cfg_addr(channel, m.CH_CTRL),
                             self.random_ctrl(rng.random() < 0.85))
        elif pick == 4:
            await self.write(self.cfg_addr(channel, m.CH_ADAPT), rng.getrandbits(32))
        elif pick == 5:
            await self.write(self.cfg_addr(channel, m.CH_XFER),
                             self.random_xfer(rng.random() < 0.85))
        elif pick == 6:
            await self.write(self.cfg_addr(channel, m.CH_TIME), rng.getrandbits(32))
        elif pick == 7:
            await self.write(self.cfg_addr(channel, m.CH_CMD), 1)
        elif pick == 8:
            offset = rng.choice([m.CH_DETECT, m.CH_NLP, m.CH_TONE])
            await self.write(self.cfg_addr(channel, offset), rng.getrandbits(32))
        else:
            offset = rng.choice([m.CH_CTRL, m.CH_ADAPT, m.CH_XFER, m.CH_TIME, m.CH_CMD,
                                 m.CH_DETECT, m.CH_NLP, m.CH_TONE])
            await self.read(self.cfg_addr(channel, offset))

    async def pulse(self, name, bank_name=None, bank=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        if bank_name is not None:
            getattr(dut, bank_name).value = bank
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    async def rx_start(self, bank):
        self.rx_banks.append(bank)
        await self.pulse("seq_rx_start", "seq_rx_rin_bank", bank)

    async def apply_start(self, bank):
        self.apply_banks.append(bank)
        await self.pulse("seq_apply_start", "seq_apply_rin_bank", bank)

    async def wait_until(self, condition, limit=TIMEOUT_CYCLES, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"time-out waiting for {what}")

    async def wait_passes(self):
        await self.wait_until(lambda: not self.rx_banks and not self.apply_banks and
                              self.rx_next == 0 and self.apply_next == 0 and
                              self.apply_done == self.apply_passes, what="passes")
        await self.cycles(8)

    async def send_events(self, events, gap=0.3):
        await self.send(events, gap, "ev_valid", "ev_ready",
                        ("ev_channel", "ev_stream", "ev_code"))

    async def send_stats(self, updates, gap=0.3, port="stat"):
        await self.send(updates, gap, f"{port}_valid", f"{port}_ready",
                        (f"{port}_channel", f"{port}_id", f"{port}_value"))

    async def send_stats_all(self, updates, gap=0.3):
        """Updates given as (port, channel, id, value), each port driven on its own."""
        tasks = []
        for port in m.PORTS:
            items = [item[1:] for item in updates if item[0] == port]
            if items:
                tasks.append(cocotb.start_soon(self.send_stats(items, gap, port)))
        for task in tasks:
            await task

    async def send(self, items, gap, valid_name, ready_name, fields):
        """Drive a valid/ready stream, changing inputs just after rising edges."""
        dut = self.dut
        valid = getattr(dut, valid_name)
        await RisingEdge(dut.clk)
        for item in items:
            while self.rng.random() < gap:
                valid.value = 0
                await RisingEdge(dut.clk)
            valid.value = 1
            for name, value in zip(fields, item):
                getattr(dut, name).value = value
            while True:
                await FallingEdge(dut.clk)
                ready = int(getattr(dut, ready_name).value)
                await RisingEdge(dut.clk)
                if ready:
                    break
        valid.value = 0

    # -------------------------------------------------------------------------
    # Group sharing rule
    # -------------------------------------------------------------------------
    def ctrl_word(self, enable, group, law=0):
        return ((self.taps // 64) << 16) | (group << 12) | (law << 1) | int(enable) | 0x1E0

    def check_counts(self):
        """The enabled-channel counters of the design against the model."""
        packed = int(self.dut.enabled_count_reg.value)
        width = len(self.dut.enabled_count_reg) // self.groups
        got = [(packed >> (width * g)) & ((1 << width) - 1) for g in range(self.groups)]
        expected = self.model.enabled_counts()
        self.check(got == expected, f"enabled counts {got}, expected {expected}")

    def check_spans(self):
        """The per-span counts of enabled channels in the design against the model."""
        got = {}
        for code in SPAN_CODES:
            count = int(self.dut.u_span.g_code[code].g_used.count_reg.value)
            if count:
                got[8 * code] = count
        expected = self.model.enabled_spans()
        self.check(got == expected, f"span counts {got}, expected {expected}")
        self.check(self.model.transfer_ok(),
                   f"model QUANTUM {self.model.quantum} below the largest span "
                   f"{self.model.largest_span()}")

    async def share_write(self, addr, data, refused):
        """A write whose outcome the test intends, checked against the model first."""
        predicted = self.model.write_error(addr, data)
        self.check(predicted == refused,
                   f"write 0x{addr:05x} = 0x{data:08x}: model gives refused={predicted}, "
                   f"test intends {refused}")
        await self.write(addr, data)
        self.check_counts()
        self.check_spans()

    async def set_ctrl(self, channel, enable, group, refused=False, law=0):
        await self.share_write(self.cfg_addr(channel, m.CH_CTRL),
                               self.ctrl_word(enable, group, law), refused)

    async def set_reserve(self, group, value, refused=False):
        await self.share_write(m.GROUP_RESERVE + 4 * group, value, refused)

    def share_limit(self):
        return 2 * self.slots

    # -------------------------------------------------------------------------
    # Transfer rule
    # -------------------------------------------------------------------------
    @staticmethod
    def xfer_word(msel, d, theta=224, gamma=32):
        return theta | (gamma << 8) | (msel << 16) | (d << 20)

    async def set_xfer(self, channel, msel, d, refused=False):
        await self.share_write(self.cfg_addr(channel, m.CH_XFER), self.xfer_word(msel, d),
                               refused)

    async def set_quantum(self, value, refused=False):
        await self.share_write(m.QUANTUM, value, refused)
        await self.read(m.QUANTUM)

    def transfer_refused(self, addr, data):
        """The model refuses the write, and would accept it without the transfer
        rule."""
        model = self.model
        if not model.write_error(addr, data):
            return False
        model.transfer_rule = False
        other = model.write_error(addr, data)
        model.transfer_rule = True
        return not other

    async def check_all_registers(self):
        for addr in sorted(self.model.global_values()):
            if addr not in (m.EVENT, m.RB_DATA):
                await self.read(addr)
        for group in range(8):
            await self.read(m.GROUP_RESERVE + 4 * group)
        for channel in range(self.channels):
            for offset in range(0, m.CH_TONE + 4, 4):
                await self.read(self.cfg_addr(channel, offset))
            for addr in self.stat_addrs(channel):
                await self.read(addr)

    def finish(self):
        assert not self.errors, self.errors[0]


async def setup(dut):
    tb = Testbench(dut)
    await tb.start()
    return tb


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def init_and_first_access(dut):
    """Accesses in the first cycle after reset and after the init stream."""
    tb = await setup(dut)
    await tb.reset(wait_init=False)

    # The read is presented in the first cycle after reset and must wait
    start = tb.cycle
    value = await tb.read(m.ID)
    assert value == m.ID_VALUE, f"ID 0x{value:08x}"
    assert tb.cycle - start >= tb.channels + 8, "PREADY rose before the init stream ended"

    # Access launched in the first cycle after the init stream
    await tb.reset(wait_init=False)
    await tb.wait_init()
    await tb.write(tb.cfg_addr(tb.channels - 1, m.CH_CTRL), tb.random_ctrl())
    await tb.read(tb.cfg_addr(tb.channels - 1, m.CH_CTRL))

    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def register_rules(dut):
    """Access types, strobes, unmapped addresses, ranges and illegal values."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng

    # Read-only registers refuse writes
    for addr in (m.ID, m.BUILD, m.SLOTS, m.STATUS, m.EVENT, m.EVENT_STATUS,
                 m.OVERRUN_COUNT, m.LOST_COUNT, m.RANGE_COUNT, m.RB_DATA):
        await tb.write(addr, rng.getrandbits(32))
    for addr in tb.stat_addrs(rng.randrange(tb.channels)):
        await tb.write(addr, 0)

    # Tone globals take any value
    for addr in (m.TONE_FREQ, m.TONE_RELEASE):
        for value in (0, 0xFFFFFFFF, rng.getrandbits(32)):
            await tb.write(addr, value)
            await tb.read(addr)

    # Partial strobes write nothing
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        await tb.write(m.IRQ_ENABLE, 0xFFF, strb=strb)
        await tb.write(tb.cfg_addr(0, m.CH_ADAPT), 0x12345678, strb=strb)

    # Unmapped and unaligned addresses
    for addr in (0x0003C, 0x00060, 0x0007C, 0x0009C, 0x000C0, 0x000FC, 0x00100,
                 0x0FFFC, 0x00002, 0x00085, 0x3FFFC, 0x2001C, 0x10001, 0x3000C,
                 0x30010, 0x3001C, 0x30022, 0x1001E):
        await tb.read(addr)
        await tb.write(addr, rng.getrandbits(32))

    # Channels outside the build
    for channel in (tb.channels, tb.channels + 1, 2047):
        await tb.read(tb.cfg_addr(channel, m.CH_CTRL))
        await tb.write(tb.cfg_addr(channel, m.CH_CTRL), tb.random_ctrl())
        await tb.write(tb.cfg_addr(channel, m.CH_CMD), 3)
        await tb.read(tb.stat_addr(channel, m.ST_FRAMES))
        await tb.read(tb.stat2_addr(channel, m.ST_NEAR_FRAMES))
        await tb.write(tb.cfg_addr(channel, m.CH_TONE), 0)

    # Illegal field values
    for _ in range(20):
        channel = rng.randrange(tb.channels)
        await tb.write(tb.cfg_addr(channel, m.CH_CTRL), tb.random_ctrl(legal=False))
        await tb.write(tb.cfg_addr(channel, m.CH_XFER), tb.random_xfer(legal=False))
    for value in (0, 1, 2047, 0xFFF00000, 2048, 0xFFFFF, 5000, 0x123456):
        await tb.write(m.FRAME_CYCLES, value)
        await tb.read(m.FRAME_CYCLES)
    for value in (0, 0xFFFF0000, 1, 0xFFFF, 7):
        await tb.write(m.QUANTUM, value)
        await tb.read(m.QUANTUM)

    # Group reservations up to and past the slot count
    for _ in range(40):
        group = rng.randrange(8)
        value = rng.choice([0, 1, tb.slots // 4, tb.slots, tb.slots + 1, 511,
                            rng.getrandbits(32)])
        await tb.write(m.GROUP_RESERVE + 4 * group, value)
        await tb.read(m.GROUP_RESERVE + 4 * group)

    # Random legal traffic on every writable register
    for _ in range(120):
        await tb.random_config_write()
    await tb.write(m.RB_ADDR, rng.getrandbits(32))
    await tb.write(m.IRQ_ENABLE, rng.getrandbits(32))
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def configuration_passes(dut):
    """Reception and apply passes against APB writes, in every order."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    stop = False

    async def writer():
        while not stop:
            await tb.random_config_write()
            if rng.random() < 0.2:
                await tb.cycles(rng.randint(1, 2 * tb.channels))

    writers = cocotb.start_soon(writer())
    fill = 0
    for period in range(60):
        order = rng.randrange(4)
        apply_bank = fill
        fill = (fill + 1) % 3
        if order == 0:
            # Tick taken in IDLE: both starts back to back
            await tb.rx_start(fill)
            await tb.apply_start(apply_bank)
        elif order == 1:
            # Reception start while an apply pass runs
            await tb.apply_start(apply_bank)
            await tb.cycles(rng.randint(0, tb.channels))
            await tb.rx_start(fill)
        elif order == 2:
            # Held tick: reception only, apply later
            await tb.rx_start(fill)
            await tb.cycles(rng.randint(0, 3 * tb.channels))
            await tb.apply_start(apply_bank)
        else:
            # Two apply passes in one COMMIT (a lost period kept)
            await tb.rx_start(fill)
            await tb.wait_until(lambda: tb.rx_next == 0 and not tb.rx_banks,
                                what="reception pass")
            await tb.apply_start(rng.randrange(3))
            await tb.wait_until(lambda: tb.apply_done == tb.apply_passes and
                                not tb.apply_banks and tb.apply_next == 0,
                                what="apply pass")
            await tb.apply_start(apply_bank)
        await tb.wait_passes()
        await tb.cycles(rng.randint(0, 2 * tb.channels))

    stop = True
    await writers
    await tb.wait_passes()
    assert tb.rx_passes == 60, f"{tb.rx_passes} reception passes"
    dut._log.info(f"worst channel access {tb.worst_config_wait} cycles, "
                  f"{tb.worst_config_own} without a pass, at most {tb.worst_passes} passes")
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def new_call_rules(dut):
    """Enable edges, NEW_CALL commands and tail changes across passes."""
    tb = await setup(dut)
    await tb.reset()
    nt = tb.taps // 64
    channel = 1

    async def period(bank):
        await tb.rx_start(bank)
        await tb.apply_start(bank)
        await tb.wait_passes()

    ctrl = (nt << 16) | 1
    await tb.write(tb.cfg_addr(channel, m.CH_CTRL), ctrl)
    await period(0)
    await period(1)
    await tb.write(tb.cfg_addr(channel, m.CH_CMD), 1)
    await period(2)
    # NEW_CALL and ENABLE cleared in one period start no call
    await tb.write(tb.cfg_addr(channel, m.CH_CMD), 1)
    await tb.write(tb.cfg_addr(channel, m.CH_CTRL), ctrl & ~1)
    await period(0)
    await tb.write(tb.cfg_addr(channel, m.CH_CTRL), ctrl)
    await period(1)
    if nt > 1:
        await tb.write(tb.cfg_addr(channel, m.CH_CTRL), ctrl & ~(0x1F << 16) | (1 << 16))
        await period(2)
        await period(0)
    tb.finish()


@cocotb.test()
async def statistics(dut):
    """Event counts, engine statistics, saturation and CLR_STATS."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    counted = [m.EV_LATE, m.EV_MISSING, m.EV_MALFORMED, m.EV_OVERFLOW]

    # Channel-ordered burst of both streams, as at a tick, without gaps
    burst = [(c, s, m.EV_MISSING) for c in range(tb.channels) for s in (0, 1)]
    start = tb.cycle
    await tb.send_events(burst, gap=0.0)
    dut._log.info(f"ordered burst of {len(burst)} events took {tb.cycle - start} cycles")
    for c in range(tb.channels):
        await tb.read(m.EVENT)
        await tb.read(m.EVENT)

    # Random events and statistics on every channel
    events = [(rng.randrange(tb.channels), rng.randrange(2), rng.choice(counted))
              for _ in range(200)]
    updates = [(rng.choice(m.PORTS), rng.randrange(tb.channels), rng.randrange(8),
                rng.getrandbits(rng.choice([4, 16, 32]))) for _ in range(100)]
    ev_task = cocotb.start_soon(tb.send_events(events, gap=0.2))
    await tb.send_stats_all(updates, gap=0.2)
    await ev_task

    # Traffic on the low half while the high half is cleared and any channel
    # is read, so reads meet updates and clears meet the pipelines
    half = tb.channels // 2
    events = [(rng.randrange(half), rng.randrange(2), rng.choice(counted))
              for _ in range(300)]
    updates = [(rng.choice(m.PORTS), rng.randrange(half), rng.randrange(8),
                rng.getrandbits(rng.choice([4, 16, 32]))) for _ in range(200)]
    ev_task = cocotb.start_soon(tb.send_events(events, gap=0.1))
    stat_task = cocotb.start_soon(tb.send_stats_all(updates, gap=0.1))
    for _ in range(60):
        if rng.random() < 0.3:
            await tb.write(tb.cfg_addr(rng.randrange(half, tb.channels), m.CH_CMD), 2)
        else:
            await tb.read(rng.choice(tb.stat_addrs(rng.randrange(tb.channels))))
    await ev_task
    await stat_task
    await tb.cycles(10)
    for channel in range(tb.channels):
        for addr in tb.stat_addrs(channel):
            await tb.read(addr)

    # Events accepted just before a clear are cleared with it
    await tb.send_events([(1, 0, m.EV_LATE), (1, 1, m.EV_MISSING)], gap=0.0)
    await tb.write(tb.cfg_addr(1, m.CH_CMD), 2)
    await tb.read(tb.stat_addr(1, m.ST_FRAMES))

    # Saturation
    await tb.send_stats([(2, m.STAT_SLOT_TIME, 0xFFFFFFF0), (2, m.STAT_SLOT_TIME, 0x100),
                         (3, m.STAT_XFER_COUNT, 0xFFFFFFFF), (3, m.STAT_XFER_COUNT, 1)])
    await tb.read(tb.stat_addr(2, m.ST_SLOT_TIME))
    await tb.read(tb.stat_addr(3, m.ST_XFER_COUNT))
    await tb.send_stats([(4, m.STAT_NEAR_FRAMES, 0xFFFFFFFE), (4, m.STAT_NEAR_FRAMES, 5),
                         (4, m.STAT_NOISE, 0x89ABCDEF)], port="dtd_stat")
    await tb.send_stats([(4, m.STAT_NEAR_CLIPPED, 0x80000000),
                         (4, m.STAT_NEAR_CLIPPED, 0x80000000)], port="nlp_stat")
    for addr in tb.stat_addrs(4):
        await tb.read(addr)
    await tb.write(tb.cfg_addr(4, m.CH_CMD), 2)
    for addr in tb.stat_addrs(4):
        await tb.read(addr)
    await tb.send_events([(5 % tb.channels, 1, m.EV_LATE)] * 65540, gap=0.0)
    await tb.cycles(10)
    await tb.read(tb.stat_addr(5 % tb.channels, m.ST_FRAMES))
    await tb.write(tb.cfg_addr(5 % tb.channels, m.CH_CMD), 3)
    await tb.read(tb.stat_addr(5 % tb.channels, m.ST_FRAMES))
    await tb.read(tb.stat_addr(3, m.ST_XFER_COUNT))
    tb.finish()


@cocotb.test()
async def events_and_interrupts(dut):
    """Event FIFO order and overflow, sticky status, enables and irq."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng

    await tb.write(m.IRQ_ENABLE, 0xFFF)
    codes = [m.EV_LATE, m.EV_MISSING, m.EV_MALFORMED, m.EV_OVERFLOW,
             m.EV_PATH_CHANGE, m.EV_TONE, m.EV_TRANSFER, m.EV_NEAR_END]
    events = [(rng.randrange(tb.channels), rng.randrange(2), rng.choice(codes))
              for _ in range(20)]
    events += [(rng.randrange(tb.channels, 512), 0, m.EV_RANGE) for _ in range(5)]
    await tb.send_events(events)
    await tb.cycles(6)
    await tb.read(m.IRQ_STATUS)
    await tb.read(m.EVENT_STATUS)
    await tb.read(m.RANGE_COUNT)
    for _ in range(22):
        await tb.read(m.EVENT)

    # Transfers arrive through the statistics stream
    await tb.send_stats([(c, m.STAT_XFER_COUNT, 1) for c in range(tb.channels)])
    await tb.cycles(6)
    await tb.read(m.EVENT_STATUS)
    for _ in range(tb.channels + 1):
        await tb.read(m.EVENT)

    # Overflow: 40 events into 32 entries
    await tb.send_events([(c % tb.channels, c & 1, m.EV_MALFORMED) for c in range(40)],
                         gap=0.0)
    await tb.cycles(6)
    await tb.read(m.IRQ_STATUS)
    await tb.read(m.EVENT_STATUS)
    await tb.read(m.EVENT_STATUS)
    for _ in range(34):
        await tb.read(m.EVENT)

    # W1C clears, and enables gate irq
    await tb.write(m.IRQ_STATUS, 0xFFF)
    await tb.cycles(6)
    await tb.read(m.IRQ_STATUS)
    await tb.write(m.IRQ_ENABLE, 1 << m.IRQ_OVERRUN)
    await tb.pulse("seq_lost")
    await tb.cycles(6)
    await tb.read(m.IRQ_STATUS)
    await tb.pulse("seq_overrun")
    await tb.cycles(6)
    assert int(dut.irq.value) == 1, "irq low with an enabled event"

    # An event in every cycle around the clearing write keeps its bit
    await FallingEdge(dut.clk)
    dut.seq_overrun.value = 1
    await tb.write(m.IRQ_STATUS, 1 << m.IRQ_OVERRUN)
    await FallingEdge(dut.clk)
    dut.seq_overrun.value = 0
    await tb.cycles(6)
    await tb.read(m.IRQ_STATUS)
    await tb.read(m.OVERRUN_COUNT)
    await tb.read(m.LOST_COUNT)
    await tb.write(m.IRQ_STATUS, 0xFFF)
    await tb.cycles(6)
    assert int(dut.irq.value) == 0, "irq high after clearing"

    # Phase and pending tick
    for phase in range(4):
        dut.seq_phase.value = phase
        dut.seq_pending.value = phase & 1
        tb.model.phase = phase
        tb.model.pending = bool(phase & 1)
        await tb.cycles(2)
        await tb.read(m.STATUS)
    tb.finish()


@cocotb.test()
async def state_merge(dut):
    """ST_STATE fields per port, events on rising bits, queue back-pressure."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    model = tb.model
    await tb.write(m.IRQ_ENABLE, 0xFFF)

    async def drain():
        await tb.cycles(10)
        await tb.read(m.EVENT_STATUS)
        for _ in range(len(model.fifo) + 1):
            await tb.read(m.EVENT)
        await tb.read(m.IRQ_STATUS)
        await tb.write(m.IRQ_STATUS, 0xFFF)

    async def read_states():
        for channel in range(tb.channels):
            await tb.read(tb.stat_addr(channel, m.ST_STATE))

    # Every port sets, then clears, only its own bits
    for value in (0xFFFFFFFF, 0):
        for port in m.PORTS:
            await tb.send_stats([(c, m.STAT_STATE, value) for c in range(0, tb.channels, 3)],
                                port=port)
            await read_states()
            await drain()

    # All ports on one channel at once, so updates meet in the pipeline
    for _ in range(6):
        await tb.send_stats_all([(port, 1, m.STAT_STATE, rng.getrandbits(32))
                                 for port in m.PORTS for _ in range(2)], gap=0.0)
        await tb.read(tb.stat_addr(1, m.ST_STATE))
        await drain()

    # Random ports, channels and values
    for _ in range(8):
        updates = [(rng.choice(m.PORTS), rng.randrange(tb.channels), m.STAT_STATE,
                    rng.getrandbits(32)) for _ in range(10)]
        await tb.send_stats_all(updates, gap=rng.choice([0.0, 0.5]))
        await read_states()
        await drain()

    # Update events beside a gapless ingress burst fill the update queue
    stalls = 0

    async def count_stalls():
        nonlocal stalls
        while True:
            await FallingEdge(dut.clk)
            stalls += int(dut.dtd_stat_valid.value) and not int(dut.event_room.value)

    # Sixteen frame events and eight rising updates exactly fill the FIFO
    await tb.send_stats([(c, m.STAT_STATE, 0) for c in range(8)], port="dtd_stat")
    await drain()
    watcher = cocotb.start_soon(count_stalls())
    burst = [(c % tb.channels, s, m.EV_MISSING) for c in range(8) for s in (0, 1)]
    rising = [(c % tb.channels, m.STAT_STATE, 0xC0) for c in range(8)]
    ev_task = cocotb.start_soon(tb.send_events(burst, gap=0.0))
    await tb.send_stats(rising, gap=0.0, port="dtd_stat")
    await ev_task
    watcher.cancel()
    dut._log.info(f"{stalls} cycles of statistics held by a full update queue")
    assert stalls > 0, "the update queue never held the statistics ports"
    await drain()

    # Forty-eight events from rising updates overflow the FIFO
    toggles = [(k % tb.channels, m.STAT_STATE, 0xC0 if (k // tb.channels) % 2 == 0 else 0)
               for k in range(40)]
    await tb.send_stats(toggles, gap=0.0, port="dtd_stat")
    await tb.cycles(10)
    await tb.read(m.IRQ_STATUS)
    await tb.read(m.EVENT_STATUS)
    for _ in range(34):
        await tb.read(m.EVENT)
    await tb.read(m.EVENT_STATUS)
    await read_states()

    # Other statistics on the new ports leave ST_STATE alone
    await tb.send_stats_all([(port, c, ident, rng.getrandbits(32)) for port in m.PORTS
                             for c in range(2) for ident in (m.STAT_ERL, m.STAT_NOISE)])
    await read_states()
    for port in m.PORTS:
        assert tb.stat_taken[port] > 0, f"no update taken on {port}"
    tb.finish()


@cocotb.test()
async def readback_window(dut):
    """Readback through a stub memory, ranges and element increment."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng

    # Every kind across the end of its element range
    for kind in range(4):
        elements = tb.taps + 8 if kind == m.RB_HIST else tb.taps
        await tb.write(m.RB_ADDR, (kind << 30) | (1 << 16) | (elements - 3))
        for _ in range(4):
            await tb.read(m.RB_DATA)
        await tb.read(m.RB_ADDR)

    for _ in range(40):
        kind = rng.randrange(4)
        limit = tb.slots if kind == m.RB_BG else tb.channels
        index = rng.choice([rng.randrange(limit), limit, rng.randrange(512)])
        elements = tb.taps + 8 if kind == m.RB_HIST else tb.taps
        element = rng.choice([0, rng.randrange(elements), elements - 2, elements - 1,
                              elements, rng.randrange(2048)])
        await tb.write(m.RB_ADDR, (kind << 30) | (index << 16) | element |
                       (rng.getrandbits(1) << 13))
        for _ in range(rng.randint(1, 4)):
            await tb.read(m.RB_DATA)
        await tb.read(m.RB_ADDR)
    assert tb.rb_requests >= 20, f"only {tb.rb_requests} readback requests"
    tb.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of passes, events and an APB access."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    for _ in range(4):
        for channel in range(tb.channels):
            await tb.write(tb.cfg_addr(channel, m.CH_CTRL), tb.random_ctrl())
        sender = cocotb.start_soon(tb.send_events(
            [(rng.randrange(tb.channels), 0, m.EV_LATE) for _ in range(50)]))
        await tb.rx_start(rng.randrange(3))

        # A shadow write presented by hand waits behind the pass
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_paddr.value = tb.cfg_addr(0, m.CH_ADAPT)
        dut.s_apb_pwrite.value = 1
        dut.s_apb_pwdata.value = 5
        dut.s_apb_pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await tb.cycles(rng.randint(0, 2))
        assert int(dut.s_apb_pready.value) == 0, "shadow write overtook the pass"
        # The event stream is dropped in the cycle that reset is asserted
        sender.cancel()
        await tb.reset(wait_init=False)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0

        # First access right after reset, then everything at reset value
        await tb.read(tb.cfg_addr(0, m.CH_ADAPT))
        await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def sharing_limits(dut):
    """Reservation and enable writes at and one past the group sharing limit."""
    tb = await setup(dut)
    await tb.reset()
    tb.check_counts()
    slots = tb.slots
    limit = tb.share_limit()
    last = tb.channels - 1
    model = tb.model

    # Group 0 holds all but two channels, so reservations of other groups count
    # in full and a reservation of group 0 up to slots - 1 is absorbed
    for channel in range(tb.channels - 2):
        await tb.set_ctrl(channel, True, 0)
    await tb.set_reserve(1, 1)
    assert model.sharing_sum() == limit
    await tb.set_reserve(1, 2, refused=True)
    await tb.set_reserve(0, slots - 1)
    assert model.sharing_sum() == limit and sum(model.reserve) == slots
    await tb.set_reserve(0, slots, refused=True)
    await tb.set_reserve(2, 1, refused=True)
    await tb.read(m.GROUP_RESERVE)
    await tb.read(m.GROUP_RESERVE + 4)

    # Enables absorbed by a reservation, then one past the limit
    await tb.set_ctrl(last - 1, True, 1)
    await tb.set_ctrl(last, True, 2, refused=True)
    await tb.read(tb.cfg_addr(last, m.CH_CTRL))
    await tb.set_ctrl(last, True, 1)
    assert model.sharing_sum() == limit

    # Group moves of enabled channels
    await tb.set_ctrl(last, True, 0, refused=True)
    await tb.set_ctrl(0, True, 1, refused=True)
    await tb.set_ctrl(last, False, 1)
    await tb.set_ctrl(0, True, 1)
    assert model.sharing_sum() == limit
    await tb.set_ctrl(0, True, 0)
    await tb.set_ctrl(0, True, 0, law=2)
    await tb.set_ctrl(last, False, 3)
    await tb.set_ctrl(last, True, 3, refused=True)
    await tb.read(tb.cfg_addr(last, m.CH_CTRL))

    # Lowering a reservation frees room for enables
    await tb.set_reserve(1, 0)
    await tb.set_reserve(0, 0)
    await tb.set_ctrl(last, True, 3)
    await tb.set_reserve(3, 1, refused=True)
    await tb.set_reserve(0, slots - 1)
    await tb.set_reserve(0, slots, refused=True)
    assert model.sharing_sum() == limit

    # Disable frees a place in a group without a reservation
    await tb.set_ctrl(last, False, 3)
    await tb.set_reserve(3, 1, refused=True)
    await tb.set_ctrl(last - 1, False, 1)
    await tb.set_reserve(3, 1)
    assert model.sharing_sum() == limit
    await tb.set_ctrl(last, True, 2, refused=True)

    # Illegal fields are refused whatever the counts
    await tb.write(tb.cfg_addr(last, m.CH_CTRL), tb.ctrl_word(True, 3) | (3 << 1))
    tb.check_counts()

    # Reset clears every count and reservation
    await tb.check_all_registers()
    await tb.reset()
    tb.check_counts()
    for group in range(tb.groups):
        await tb.read(m.GROUP_RESERVE + 4 * group)
    await tb.set_reserve(tb.groups - 1, slots)
    assert model.sharing_sum() == limit
    await tb.set_ctrl(0, True, 0, refused=True)
    await tb.set_ctrl(0, True, tb.groups - 1)
    await tb.set_ctrl(0, True, 0, refused=True)
    await tb.set_ctrl(1, True, tb.groups - 1)
    tb.finish()


@cocotb.test()
async def sharing_random(dut):
    """Random enables, group moves and reservations near the limit, with passes."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    model = tb.model
    outcomes = {"accepted": 0, "refused": 0}
    at_limit = 0
    stop = False

    def reserve_edge(group):
        """Largest reservation of a group that the rules still allow."""
        for value in range(tb.slots, -1, -1):
            if not model.write_error(m.GROUP_RESERVE + 4 * group, value):
                return value
        return 0

    async def writer():
        nonlocal at_limit
        while not stop:
            if rng.random() < 0.3:
                group = rng.randrange(tb.groups)
                edge = reserve_edge(group)
                value = rng.choice([edge, edge + 1, rng.randrange(edge + 1)])
                addr, data = m.GROUP_RESERVE + 4 * group, value
            else:
                channel = rng.randrange(tb.channels)
                data = tb.ctrl_word(rng.random() < 0.7, rng.randrange(tb.groups),
                                    rng.randrange(3))
                addr = tb.cfg_addr(channel, m.CH_CTRL)
            refused = model.write_error(addr, data)
            outcomes["refused" if refused else "accepted"] += 1
            await tb.write(addr, data)
            tb.check_counts()
            at_limit += model.sharing_sum() == tb.share_limit()
            if rng.random() < 0.1:
                await tb.cycles(rng.randint(1, tb.channels))

    # CH_CTRL writes that a pass overtook between the old-word read and the write
    overtaken = 0

    async def watch_overtake():
        nonlocal overtaken
        seen = False
        while True:
            await FallingEdge(dut.clk)
            between = int(dut.ctrl_write.value) and (
                int(dut.state_reg.value) in (6, 7) or
                (int(dut.state_reg.value) == 2 and int(dut.checked_reg.value)))
            if not between:
                seen = False
            elif int(dut.u_cfg.pass_active_reg.value) and not seen:
                seen = True
                overtaken += 1

    watcher = cocotb.start_soon(watch_overtake())
    writers = cocotb.start_soon(writer())
    fill = 0
    while sum(outcomes.values()) < 300:
        apply_bank = fill
        fill = (fill + 1) % 3
        await tb.rx_start(fill)
        if rng.random() < 0.5:
            await tb.cycles(rng.randint(0, tb.channels))
        await tb.apply_start(apply_bank)
        await tb.wait_passes()
        await tb.cycles(rng.randint(0, 2 * tb.channels))
    stop = True
    await writers
    await tb.wait_passes()
    watcher.cancel()
    dut._log.info(f"sharing writes {outcomes}, {at_limit} at the limit, "
                  f"{overtaken} overtaken by a pass, "
                  f"worst channel access {tb.worst_config_wait} cycles")
    assert overtaken >= 3, f"only {overtaken} CH_CTRL writes overtaken by a pass"
    assert outcomes["refused"] >= 50 and outcomes["accepted"] >= 100, outcomes
    assert at_limit >= 20, f"only {at_limit} writes left the sum at the limit"
    await tb.check_all_registers()
    tb.finish()


# -----------------------------------------------------------------------------
# Transfer rule
# -----------------------------------------------------------------------------
@cocotb.test()
async def transfer_limits(dut):
    """Each transfer rule refusal at and one past its limit, the counts of
    enabled channels per span through enables, disables and CH_XFER moves,
    QUANTUM against the largest span as channels leave, writes that both rules
    refuse, and the counts after the init stream."""
    tb = await setup(dut)
    await tb.reset()
    tb.check_counts()
    tb.check_spans()
    model = tb.model
    nt = tb.taps // 64

    # With no channel enabled any QUANTUM of 1 or more is accepted
    await tb.set_quantum(0, refused=True)
    await tb.set_quantum(0xFFFF)
    await tb.set_quantum(1)

    # The reset CH_XFER (M = 128, D = 3) needs a QUANTUM of 64
    await tb.set_ctrl(0, True, 0, refused=True)
    await tb.read(tb.cfg_addr(0, m.CH_CTRL))
    await tb.set_quantum(63)
    await tb.set_ctrl(0, True, 0, refused=True)
    await tb.set_quantum(64)
    await tb.set_ctrl(0, True, 0)
    assert model.largest_span() == 64
    await tb.set_quantum(63, refused=True)
    await tb.set_quantum(1, refused=True)
    await tb.set_quantum(64)
    await tb.set_quantum(1000)

    # CH_XFER of an enabled channel: up to QUANTUM, and one span past it
    await tb.set_xfer(0, 3, 5)
    assert model.largest_span() == 384
    await tb.set_quantum(383, refused=True)
    await tb.set_quantum(384)
    await tb.set_xfer(0, 3, 6, refused=True)
    await tb.set_xfer(0, 2, 12, refused=True)
    await tb.read(tb.cfg_addr(0, m.CH_XFER))
    # The same span from another (MSEL, D) pair
    await tb.set_xfer(0, 2, 11)
    await tb.set_xfer(0, 3, 0, refused=True)
    await tb.read(tb.cfg_addr(0, m.CH_XFER))

    # A disabled channel takes any CH_XFER, and is refused ENABLE past QUANTUM
    await tb.set_xfer(1, 3, 15)
    await tb.set_ctrl(1, True, 0, refused=True)
    await tb.set_ctrl(1, False, 2)
    await tb.read(tb.cfg_addr(1, m.CH_CTRL))
    await tb.write(tb.cfg_addr(1, m.CH_CTRL), tb.ctrl_word(True, 0) | (3 << 1))
    await tb.write(tb.cfg_addr(1, m.CH_CTRL), (tb.ctrl_word(True, 0) & ~(0x1F << 16)) |
                   ((nt + 1) << 16))
    tb.check_spans()

    # A CH_CTRL write that keeps ENABLE set is not checked
    await tb.set_ctrl(0, True, 0, law=2)
    await tb.set_ctrl(0, True, 0)

    # More channels: one at QUANTUM, one small, and two with one span from
    # two (MSEL, D) pairs
    await tb.set_xfer(2, 3, 5)
    await tb.set_ctrl(2, True, 0)
    await tb.set_xfer(3, 0, 1)
    await tb.set_ctrl(3, True, 0)
    await tb.set_xfer(4, 1, 1)
    await tb.set_xfer(5, 0, 3)
    await tb.set_ctrl(4, True, 0)
    await tb.set_ctrl(5, True, 0)
    assert model.enabled_spans() == {384: 2, 16: 1, 32: 2}, model.enabled_spans()

    # Channels leave: QUANTUM follows the largest span of those still enabled
    await tb.set_ctrl(0, False, 0)
    await tb.set_quantum(383, refused=True)
    await tb.set_xfer(2, 0, 3)
    assert model.enabled_spans() == {16: 1, 32: 3}, model.enabled_spans()
    await tb.set_quantum(31, refused=True)
    await tb.set_quantum(32)
    await tb.set_xfer(2, 0, 4, refused=True)
    await tb.set_xfer(2, 1, 1)
    await tb.set_xfer(0, 3, 15)
    await tb.set_ctrl(0, True, 0, refused=True)
    await tb.set_ctrl(4, False, 0)
    await tb.set_ctrl(5, False, 0)
    await tb.set_quantum(31, refused=True)
    await tb.set_ctrl(2, False, 0)
    assert model.largest_span() == 16
    await tb.set_quantum(15, refused=True)
    await tb.set_quantum(16)
    await tb.set_ctrl(4, True, 0, refused=True)
    await tb.set_xfer(3, 0, 2, refused=True)
    await tb.set_ctrl(3, False, 0)
    await tb.set_quantum(1)
    await tb.set_xfer(3, 0, 2)

    # Both rules: group 0 reserves every slot, so an enable in group 1 breaks
    # the sharing rule, and channel 6 has a span past QUANTUM
    await tb.set_quantum(64)
    await tb.set_ctrl(7, True, 0)
    await tb.set_reserve(0, tb.slots)
    await tb.set_xfer(6, 3, 15)
    both = tb.ctrl_word(True, 1)
    assert not model.sharing_ok(model.reserve, model.enabled_counts(6, both))
    assert m.transfer_span(model.ch[6].xfer) > model.quantum
    await tb.set_ctrl(6, True, 1, refused=True)
    await tb.set_ctrl(7, True, 1, refused=True)
    await tb.set_ctrl(6, True, 0, refused=True)
    await tb.set_ctrl(7, False, 0)
    await tb.set_ctrl(7, True, 0)
    await tb.set_reserve(0, 0)
    await tb.set_ctrl(6, True, 1, refused=True)
    await tb.set_quantum(1024)
    await tb.set_ctrl(6, True, 1)
    await tb.set_quantum(1023, refused=True)
    await tb.check_all_registers()

    # The init stream clears every count
    assert model.largest_span() == 1024
    await tb.reset()
    tb.check_counts()
    tb.check_spans()
    await tb.read(m.QUANTUM)
    await tb.set_quantum(1)
    await tb.set_ctrl(6, True, 0, refused=True)
    await tb.set_quantum(64)
    await tb.set_ctrl(6, True, 0)
    await tb.set_quantum(63, refused=True)
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def transfer_random(dut):
    """Random enables, CH_XFER moves and QUANTUM writes at the transfer rule
    limits, reservations at the sharing limit, and passes between the reads
    and the write of a checked write."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    model = tb.model
    spans = sorted((m.transfer_span(tb.xfer_word(msel, d)), msel, d)
                   for msel in range(4) for d in range(1, 16))
    outcomes = {kind: {"accepted": 0, "transfer": 0, "other": 0}
                for kind in ("ctrl", "xfer", "quantum", "reserve")}
    at_limit = 0
    stop = False

    def reserve_edge(group):
        for value in range(tb.slots, -1, -1):
            if not model.write_error(m.GROUP_RESERVE + 4 * group, value):
                return value
        return 0

    def xfer_near():
        """A CH_XFER value with a span at, under or past QUANTUM, or any."""
        pick = rng.randrange(4)
        fitting = [entry for entry in spans if entry[0] <= model.quantum]
        past = [entry for entry in spans if entry[0] > model.quantum]
        if pick == 0 and fitting:
            _, msel, d = rng.choice([e for e in fitting if e[0] == fitting[-1][0]])
        elif pick == 1 and past:
            _, msel, d = past[0]
        else:
            _, msel, d = rng.choice(spans)
        value = tb.xfer_word(msel, d, rng.getrandbits(8), rng.getrandbits(8))
        if rng.random() < 0.05:
            value &= ~(0xF << 20)
        return value | (rng.getrandbits(32) & ~m.XFER_MASK)

    def quantum_near():
        largest = model.largest_span()
        choices = [rng.randint(1, 1100), rng.choice(spans)[0], 0]
        if largest:
            choices += [largest, largest, largest - 1, largest + rng.randint(1, 64)]
        return rng.choice(choices) | (rng.getrandbits(16) << 16)

    def limit_met(addr, data):
        """An accepted write that puts a span exactly at QUANTUM."""
        region = model.decode(addr)
        if addr == m.QUANTUM:
            return (data & 0xFFFF) == model.largest_span()
        if region is None or region[0] != "cfg":
            return False
        ch = model.ch[region[1]]
        if region[2] == m.CH_CTRL:
            return bool(data & 1) and not ch.ctrl & 1 and \
                m.transfer_span(ch.xfer) == model.quantum
        return bool(ch.ctrl & 1) and m.transfer_span(data) == model.quantum

    async def writer():
        nonlocal at_limit
        while not stop:
            pick = rng.random()
            enabled = [c for c in range(tb.channels) if model.ch[c].ctrl & 1]
            if pick < 0.35:
                kind = "ctrl"
                # Disabled channels whose span is past QUANTUM, to be enabled
                wide = [c for c in range(tb.channels) if not model.ch[c].ctrl & 1 and
                        m.transfer_span(model.ch[c].xfer) > model.quantum]
                enable = rng.random() < 0.6
                if wide and rng.random() < 0.3:
                    channel, enable = rng.choice(wide), True
                else:
                    channel = rng.randrange(tb.channels)
                group = rng.randrange(tb.groups) if rng.random() < 0.3 else 0
                data = tb.ctrl_word(enable, group, rng.randrange(3))
                addr = tb.cfg_addr(channel, m.CH_CTRL)
            elif pick < 0.7:
                kind = "xfer"
                if enabled and rng.random() < 0.7:
                    channel = rng.choice(enabled)
                else:
                    channel = rng.randrange(tb.channels)
                addr = tb.cfg_addr(channel, m.CH_XFER)
                data = xfer_near()
            elif pick < 0.93:
                kind = "quantum"
                addr, data = m.QUANTUM, quantum_near()
            else:
                kind = "reserve"
                group = rng.randrange(tb.groups)
                edge = reserve_edge(group)
                addr = m.GROUP_RESERVE + 4 * group
                data = rng.choice([0, edge, edge + 1])
            refused = model.write_error(addr, data)
            if tb.transfer_refused(addr, data):
                outcomes[kind]["transfer"] += 1
            elif refused:
                outcomes[kind]["other"] += 1
            else:
                outcomes[kind]["accepted"] += 1
                at_limit += limit_met(addr, data)
            await tb.write(addr, data)
            tb.check_counts()
            tb.check_spans()
            if rng.random() < 0.05:
                await tb.read(rng.choice([m.QUANTUM, addr]))
            if rng.random() < 0.1:
                await tb.cycles(rng.randint(1, tb.channels))

    # Passes that meet a checked write between its first read and its write
    overtaken = {"fetch": 0, "check": 0, "write": 0}

    async def watch_overtake():
        seen = None
        while True:
            await FallingEdge(dut.clk)
            state = int(dut.state_reg.value)
            rule = int(dut.rule_write.value)
            if rule and state == 7:
                where = "fetch"
            elif rule and state == 6:
                where = "check"
            elif rule and state == 2 and int(dut.checked_reg.value):
                where = "write"
            else:
                where = None
            if where is None:
                seen = None
            elif int(dut.u_cfg.pass_active_reg.value) and seen != where:
                seen = where
                overtaken[where] += 1

    watcher = cocotb.start_soon(watch_overtake())
    writers = cocotb.start_soon(writer())
    fill = 0
    while sum(sum(kind.values()) for kind in outcomes.values()) < 600:
        apply_bank = fill
        fill = (fill + 1) % 3
        await tb.rx_start(fill)
        if rng.random() < 0.5:
            await tb.cycles(rng.randint(0, tb.channels))
        await tb.apply_start(apply_bank)
        await tb.wait_passes()
        await tb.cycles(rng.randint(0, 2 * tb.channels))
    stop = True
    await writers
    await tb.wait_passes()
    watcher.cancel()
    dut._log.info(f"transfer writes {outcomes}, {at_limit} at QUANTUM, "
                  f"overtaken by a pass {overtaken}, "
                  f"worst channel access {tb.worst_config_wait} cycles, "
                  f"{tb.worst_config_own} without a pass, at most {tb.worst_passes} passes")
    for kind in ("ctrl", "xfer", "quantum"):
        assert outcomes[kind]["accepted"] >= 20, outcomes
        assert outcomes[kind]["transfer"] >= 10, outcomes
    assert outcomes["ctrl"]["other"] >= 5, outcomes
    assert at_limit >= 20, f"only {at_limit} writes put a span at QUANTUM"
    assert min(overtaken.values()) >= 1, overtaken
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def transfer_reset(dut):
    """Reset at each cycle of a CH_CTRL, CH_XFER or QUANTUM write that the
    transfer rule checks, with and without a pass, then the counts cleared by
    the init stream and the rule at work again."""
    tb = await setup(dut)
    rng = tb.rng
    model = tb.model
    cuts = 0
    for kind in ("ctrl", "xfer", "quantum"):
        for cut in range(16):
            await tb.reset()
            await tb.set_quantum(1024)
            for channel in range(tb.channels):
                await tb.set_xfer(channel, rng.randrange(4), rng.randint(1, 15))
                if rng.random() < 0.6:
                    await tb.set_ctrl(channel, True, 0)
            enabled = [c for c in range(tb.channels) if model.ch[c].ctrl & 1]
            idle = [c for c in range(tb.channels) if not model.ch[c].ctrl & 1]
            if kind == "ctrl" and idle:
                addr, data = tb.cfg_addr(rng.choice(idle), m.CH_CTRL), tb.ctrl_word(True, 0)
            elif kind == "ctrl":
                addr, data = tb.cfg_addr(rng.choice(enabled), m.CH_CTRL), tb.ctrl_word(False, 0)
            elif kind == "xfer":
                channel = rng.choice(enabled or idle)
                addr, data = tb.cfg_addr(channel, m.CH_XFER), tb.xfer_word(rng.randrange(4),
                                                                           rng.randint(1, 15))
            else:
                addr, data = m.QUANTUM, max(model.largest_span(), 1)
            if rng.random() < 0.5:
                await tb.rx_start(rng.randrange(3))

            # The write presented by hand, cut by reset
            await RisingEdge(dut.clk)
            dut.s_apb_psel.value = 1
            dut.s_apb_paddr.value = addr
            dut.s_apb_pwrite.value = 1
            dut.s_apb_pwdata.value = data
            dut.s_apb_pstrb.value = 0xF
            await RisingEdge(dut.clk)
            dut.s_apb_penable.value = 1
            await tb.cycles(cut)
            cuts += int(dut.state_reg.value) in (2, 6, 7)
            await tb.reset(wait_init=False)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = 0
            await tb.wait_init()
            tb.check_counts()
            tb.check_spans()
            await tb.read(m.QUANTUM)
            await tb.read(addr)

            # The rule holds from the reset values
            await tb.set_quantum(1)
            await tb.set_ctrl(0, True, 0, refused=True)
            await tb.set_quantum(64)
            await tb.set_ctrl(0, True, 0)
            await tb.set_quantum(63, refused=True)
    dut._log.info(f"{cuts} resets cut a checked write inside its reads, check or write")
    assert cuts >= 20, f"only {cuts} resets met a checked write in flight"
    tb.finish()


# -----------------------------------------------------------------------------
# Error correction registers
# -----------------------------------------------------------------------------
def inject_addr(mem, index, word):
    return (mem << 30) | (index << 16) | word


def inject_bits(first=0, first_en=0, second=0, second_en=0):
    return first | (first_en << 15) | (second << 16) | (second_en << 31)


@cocotb.test()
async def ecc_registers(dut):
    """Reset values, access rules and straight reads of the error log."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng

    for addr in (m.ECC_SCRUB, m.ECC_CLEAR, m.INJECT_ADDR, m.INJECT_BITS, m.INJECT_CTRL):
        await tb.read(addr)
    for mem in range(m.MEMS):
        await tb.read(m.ECC_COUNT + 4 * mem)
        await tb.read(m.ECC_CAPTURE + 4 * mem)

    # Plain registers keep only their fields
    for value in (0, 1, 0x3FF, 0x400, 0xFFFFFFFF, rng.getrandbits(32)):
        await tb.write(m.ECC_SCRUB, value)
        await tb.read(m.ECC_SCRUB)
    for addr in (m.INJECT_ADDR, m.INJECT_BITS):
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await tb.write(addr, value)
            await tb.read(addr)

    # Log registers are read-only, and partial strobes write nothing
    for mem in range(m.MEMS):
        await tb.write(m.ECC_COUNT + 4 * mem, rng.getrandbits(32))
        await tb.write(m.ECC_CAPTURE + 4 * mem, rng.getrandbits(32))
    for strb in (0x0, 0x1, 0xE):
        for addr in (m.ECC_SCRUB, m.ECC_CLEAR, m.INJECT_ADDR, m.INJECT_BITS, m.INJECT_CTRL):
            await tb.write(addr, 0xFFFFFFFF, strb=strb)
    for addr in (0x0009C, 0x000C0, 0x000DC, 0x0008A, 0x000A1, 0x000B3):
        await tb.read(addr)
        await tb.write(addr, rng.getrandbits(32))
    await tb.read(m.ECC_SCRUB)

    # The log ports change in every cycle and each read returns the value of
    # its decode cycle
    tb.start_log()
    for _ in range(40):
        mem = rng.randrange(m.MEMS)
        await tb.read(rng.choice([m.ECC_COUNT, m.ECC_CAPTURE]) + 4 * mem)
    await tb.stop_log()
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def ecc_clear_pulses(dut):
    """Every ECC_CLEAR write is one pulse with its mask, and reads as zero."""
    tb = await setup(dut)
    await tb.reset()
    writes = 0
    for mask in range(16):
        await tb.write(m.ECC_CLEAR, mask | (tb.rng.getrandbits(28) << 4))
        writes += 1
        await tb.read(m.ECC_CLEAR)
    for _ in range(10):
        await tb.write(m.ECC_CLEAR, tb.rng.getrandbits(32))
        writes += 1
    await tb.write(m.ECC_CLEAR, 0xF, strb=0x7)
    await tb.cycles(4)
    assert tb.clear_pulses == writes, f"{tb.clear_pulses} clear pulses for {writes} writes"
    tb.finish()


@cocotb.test()
async def injection_limits(dut):
    """Every START refusal at and one below each limit, each accepted START
    answered by the modelled memory."""
    tb = await setup(dut)
    await tb.reset()
    model = tb.model
    refused = 0
    accepted = 0

    async def start(addr, bits):
        nonlocal refused, accepted
        await tb.write(m.INJECT_ADDR, addr)
        await tb.write(m.INJECT_BITS, bits)
        error = model.write_error(m.INJECT_CTRL, 1)
        await tb.write(m.INJECT_CTRL, 1 | (tb.rng.getrandbits(31) << 1))
        await tb.read(m.INJECT_CTRL)
        if error:
            refused += 1
            assert not model.inject_busy
        else:
            accepted += 1
            await tb.wait_injection()
            await tb.read(m.INJECT_CTRL)

    for mem in range(m.MEMS):
        index_limit = tb.slots if mem == m.MEM_BG else tb.channels
        word_limit = tb.taps // 8 + 1 if mem == m.MEM_HIST else tb.taps // 16
        width = m.STORED_BITS[mem]
        for index in (0, index_limit - 1, index_limit, 511):
            await start(inject_addr(mem, index, 0), inject_bits(0, 1))
        for word in (word_limit - 1, word_limit, 255):
            await start(inject_addr(mem, 0, word), inject_bits(1, 1, 2, 1))
        for position in (width - 1, width, 511):
            await start(inject_addr(mem, 0, 0), inject_bits(position, 1))
            await start(inject_addr(mem, 0, 0), inject_bits(0, 1, position, 1))
            await start(inject_addr(mem, 0, 0), inject_bits(position, 0, position, 0))
        await start(inject_addr(mem, index_limit - 1, word_limit - 1),
                    inject_bits(width - 1, 1, width - 1, 1))

    # START clear does nothing, whatever the other bits
    for value in (0, 0xFFFFFFFE):
        await tb.write(m.INJECT_CTRL, value)
        await tb.read(m.INJECT_CTRL)

    # Random targets
    for _ in range(60):
        mem = tb.rng.randrange(m.MEMS)
        await start(inject_addr(mem, tb.rng.randrange(2 * tb.channels) & 0x1FF,
                                tb.rng.randrange(2 * tb.taps // 8 + 2) & 0xFF),
                    tb.rng.getrandbits(32) & m.INJECT_BITS_MASK)
    dut._log.info(f"{accepted} injections, {refused} START writes refused")
    assert accepted >= 30 and refused >= 40, (accepted, refused)
    assert tb.injections == accepted
    tb.finish()


@cocotb.test()
async def injection_busy(dut):
    """BUSY from START to inject_done, refusal while busy, and a done that meets
    the decision of a START write."""
    tb = await setup(dut)
    await tb.reset()
    model = tb.model
    tb.inject_auto = False

    await tb.write(m.INJECT_ADDR, inject_addr(m.MEM_HIST, 1, 2))
    await tb.write(m.INJECT_BITS, inject_bits(5, 1, 44, 1))
    await tb.write(m.INJECT_CTRL, 1)
    assert model.inject_busy

    # The copy holds while the plain registers change, and START is refused
    await tb.write(m.INJECT_ADDR, inject_addr(m.MEM_FG, 0, 0))
    await tb.write(m.INJECT_BITS, inject_bits(0, 1))
    await tb.read(m.INJECT_CTRL)
    await tb.write(m.INJECT_CTRL, 1)
    await tb.write(m.INJECT_CTRL, 0)
    await tb.cycles(30)
    await tb.read(m.INJECT_CTRL)
    assert model.inject_busy and int(dut.inject_valid.value) == 1

    async def done_pulse():
        dut.inject_done.value = 1
        await FallingEdge(dut.clk)
        dut.inject_done.value = 0

    # Done taken at the edge that decides a START write: BUSY still holds
    task = cocotb.start_soon(tb.apb.write(m.INJECT_CTRL, 1, error_expected=True))
    await tb.wait_until(lambda: int(dut.state_reg.value) == 1, limit=20, what="decode")
    await done_pulse()
    await task
    await tb.cycles(2)
    assert not model.inject_busy
    await tb.read(m.INJECT_CTRL)

    # Done taken at the launch edge: BUSY is clear when the write is decided
    await tb.write(m.INJECT_CTRL, 1)
    assert model.inject_busy
    task = cocotb.start_soon(tb.apb.write(m.INJECT_CTRL, 1, error_expected=False))
    await tb.wait_until(lambda: int(dut.s_apb_penable.value) == 1 and
                        int(dut.state_reg.value) == 0, limit=20, what="launch")
    await done_pulse()
    await task
    assert model.inject_busy
    await tb.read(m.INJECT_CTRL)

    # The modelled memory answers again
    tb.inject_auto = True
    await tb.wait_injection()
    await tb.read(m.INJECT_CTRL)

    # A reset ends a request without a done
    tb.inject_auto = False
    await tb.write(m.INJECT_CTRL, 1)
    await tb.cycles(3)
    await tb.reset(wait_init=False)
    await tb.read(m.INJECT_CTRL)
    assert int(dut.inject_valid.value) == 0
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def ecc_interrupts(dut):
    """IRQ bits 12 and 13: set by the log pulses, sticky, masked and W1C."""
    tb = await setup(dut)
    await tb.reset()
    corrected = 1 << m.IRQ_ECC_CORRECTED
    uncorrectable = 1 << m.IRQ_ECC_UNCORRECT

    await tb.write(m.IRQ_ENABLE, corrected)
    await tb.pulse("ecc_corrected")
    await tb.cycles(4)
    assert int(dut.irq.value) == 1, "irq low with ECC_CORRECTED enabled"
    await tb.read(m.IRQ_STATUS)
    await tb.pulse("ecc_uncorrectable")
    await tb.write(m.IRQ_STATUS, corrected)
    await tb.cycles(4)
    assert int(dut.irq.value) == 0, "irq high with only a masked bit set"
    await tb.read(m.IRQ_STATUS)
    await tb.write(m.IRQ_ENABLE, uncorrectable)
    await tb.cycles(4)
    assert int(dut.irq.value) == 1, "irq low with ECC_UNCORRECTABLE enabled"
    await tb.read(m.IRQ_ENABLE)
    await tb.write(m.IRQ_STATUS, 0x3FFF)
    await tb.cycles(4)
    assert int(dut.irq.value) == 0, "irq high after clearing"

    # A pulse taken at the edge of the clearing write keeps its bit
    for name, bit in (("ecc_corrected", corrected), ("ecc_uncorrectable", uncorrectable)):
        await tb.pulse(name)
        task = cocotb.start_soon(tb.write(m.IRQ_STATUS, bit))
        await tb.wait_until(lambda: int(dut.state_reg.value) == 1, limit=20, what="decode")
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        await task
        await tb.cycles(2)
        await tb.read(m.IRQ_STATUS)
        assert tb.model.irq_status & bit, "bit lost to a clear in the cycle of its event"

    # Random pulses under reads and clears
    await tb.write(m.IRQ_ENABLE, 0x3FFF)
    tb.start_log(pulse_rate=0.05)
    for _ in range(40):
        if tb.rng.random() < 0.5:
            await tb.write(m.IRQ_STATUS, tb.rng.getrandbits(32))
        else:
            await tb.read(m.IRQ_STATUS)
    await tb.stop_log()
    await tb.cycles(6)
    await tb.read(m.IRQ_STATUS)
    tb.finish()


@cocotb.test()
async def readback_errors(dut):
    """An uncorrectable element reads as zero with PSLVERR and still steps."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    tb.rb_error_rate = 0.4
    for _ in range(30):
        kind = rng.randrange(4)
        limit = tb.slots if kind == m.RB_BG else tb.channels
        elements = tb.taps + 8 if kind == m.RB_HIST else tb.taps
        element = rng.choice([0, rng.randrange(elements), elements - 2, elements])
        await tb.write(m.RB_ADDR, (kind << 30) | (rng.randrange(limit) << 16) | element)
        for _ in range(rng.randint(1, 4)):
            await tb.read(m.RB_DATA)
        await tb.read(m.RB_ADDR)
    dut._log.info(f"{tb.rb_errors} of {tb.rb_requests} readback responses flagged")
    assert tb.rb_errors >= 10, f"only {tb.rb_errors} flagged responses"
    tb.finish()


@cocotb.test()
async def ecc_first_access(dut):
    """Error correction registers accessed in the first cycle after reset."""
    tb = await setup(dut)
    await tb.reset()
    await tb.write(m.ECC_SCRUB, 7)
    await tb.write(m.INJECT_ADDR, inject_addr(m.MEM_PARK, 1, 1))
    tb.inject_auto = False
    await tb.write(m.INJECT_CTRL, 1)

    # START at reset values is a legal target (bit positions disabled)
    await tb.reset(wait_init=False)
    await tb.read(m.ECC_SCRUB)
    await tb.reset(wait_init=False)
    await tb.write(m.INJECT_CTRL, 1)
    assert tb.model.inject_busy
    await tb.read(m.INJECT_CTRL)
    tb.inject_auto = True
    await tb.wait_injection()
    await tb.reset(wait_init=False)
    await tb.write(m.ECC_CLEAR, 0x5)
    await tb.check_all_registers()
    tb.finish()


@cocotb.test()
async def ecc_reset_in_traffic(dut):
    """Reset with log pulses running, an injection pending and a register
    write in flight, then an access in the first cycle after it."""
    tb = await setup(dut)
    await tb.reset()
    rng = tb.rng
    tb.inject_delay = (20, 60)
    tb.start_log(pulse_rate=0.1)
    for _ in range(4):
        await tb.write(m.IRQ_ENABLE, rng.getrandbits(14))
        await tb.write(m.ECC_SCRUB, rng.getrandbits(10))
        await tb.write(m.INJECT_ADDR, inject_addr(rng.randrange(m.MEMS), 0, 1))
        await tb.write(m.INJECT_BITS, inject_bits(rng.randrange(156), 1))
        await tb.write(m.INJECT_CTRL, 1)

        # A START or ECC_CLEAR write by hand, cut by reset around its decode
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_paddr.value = rng.choice([m.INJECT_CTRL, m.ECC_CLEAR])
        dut.s_apb_pwrite.value = 1
        dut.s_apb_pwdata.value = 0xF
        dut.s_apb_pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await tb.cycles(rng.randint(0, 2))
        await tb.reset(wait_init=False)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0

        await tb.read(rng.choice([m.IRQ_STATUS, m.INJECT_CTRL, m.ECC_SCRUB]))
        await tb.check_all_registers()
        await tb.read(m.IRQ_STATUS)
    await tb.stop_log()
    tb.finish()
