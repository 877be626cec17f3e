# =============================================================================
# registers.py
# APB register access checked against the model
# =============================================================================

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbHost

from slecmodel import regmap as rm


class ParkedHost(ApbHost):
    """ApbHost whose transfer loop is stopped while its queue is empty.

    The stock loop waits on every rising edge for work. It is killed at the
    first falling edge on which it is idle and started again at the rising
    edge after the next access is queued, which is the edge the stock loop
    would have taken it on.
    """

    def __init__(self, bus, clock, **kwargs):
        super().__init__(bus, clock, **kwargs)
        self._run_coroutine_obj.kill()
        self._run_coroutine_obj = None
        self._parker = None

    def write_nowait(self, *args, **kwargs):
        super().write_nowait(*args, **kwargs)
        self._unpark()

    def read_nowait(self, *args, **kwargs):
        tx_id = super().read_nowait(*args, **kwargs)
        self._unpark()
        return tx_id

    def _unpark(self):
        if self._run_coroutine_obj is None:
            self._run_coroutine_obj = cocotb.start_soon(self._resume())
        if self._parker is None:
            self._parker = cocotb.start_soon(self._park())

    async def _resume(self):
        queued = get_sim_time()
        while True:
            await RisingEdge(self.clock)
            if get_sim_time() > queued:
                break
        await ApbHost._run(self)

    # The loop drops PSEL at the rising edge after the last access and is
    # then idle, so the falling edge after that is a safe point to stop it.
    async def _park(self):
        while True:
            await self._idle.wait()
            await RisingEdge(self.clock)
            await FallingEdge(self.clock)
            if not self.queue_tx and self._idle.is_set():
                self._run_coroutine_obj.kill()
                self._run_coroutine_obj = None
                self._parker = None
                return


class RegisterHelper:
    """Every access is checked against the model: PSLVERR, and the read data
    under the model's mask."""

    def __init__(self, env, timeout_cycles):
        self.env = env
        self.dut = env.dut
        # PSLVERR is left out of the host's bus and sampled here, so that a
        # mismatch can name the access.
        bus = ApbBus.from_prefix(env.dut, "s_apb",
                                 optional_signals=["penable", "pstrb", "pprot"])
        self.host = ParkedHost(bus, env.dut.clk, timeout_max=timeout_cycles)
        self.host.log.setLevel("WARNING")
        self.accesses = 0

        # Awaited before every access while a check holds the quiet part
        self.guard = None

    @property
    def idle(self):
        return self.host.idle

    def _where(self, addr):
        text = f"APB 0x{addr:05x} at cycle {self.env.cycle}"
        if addr == rm.RB_DATA:
            text += f" with RB_ADDR 0x{self.env.model.rb_addr:08x}"
        return text

    def _check_error(self, kind, addr, data, expected):
        seen = bool(int(self.dut.s_apb_pslverr.value))
        if seen != expected:
            raise AssertionError(
                f"{self._where(addr)}, {kind} data 0x{data:08x}: "
                f"PSLVERR {int(seen)}, expected {int(expected)}")

    async def _guarded(self):
        """Tick count before a guarded access, or None without a guard."""
        if self.guard is None:
            return None
        await self.guard()
        return len(self.env.monitor.ticks)

    def _check_quiet(self, addr, ticks):
        if ticks is not None and len(self.env.monitor.ticks) != ticks:
            raise AssertionError(f"{self._where(addr)}: access in the quiet part of a period "
                                 "ended after the next tick")

    async def write(self, addr, data, strb=0xF):
        ticks = await self._guarded()
        model = self.env.model
        data &= 0xFFFFFFFF
        error = model.write_error(addr, data, strb)
        await self.host.write(addr, data, strb=strb)
        self._check_quiet(addr, ticks)
        self._check_error(f"write (strobes 0x{strb:x})", addr, data, error)
        model.write(addr, data, strb, cycle=self.env.cycle)
        self.accesses += 1
        return error

    async def read(self, addr, guarded=True):
        ticks = await self._guarded() if guarded else None
        model = self.env.model
        error = model.read_error(addr)
        raw = await self.host.read(addr)
        self._check_quiet(addr, ticks)
        observed = int.from_bytes(raw, "little")
        self._check_error("read", addr, observed, error)
        where = self._where(addr)
        value, mask, _ = model.read(addr, observed)
        self.accesses += 1
        if (observed ^ value) & mask:
            raise AssertionError(f"{where}, read: expected 0x{value:08x} "
                                 f"(mask 0x{mask:08x}), seen 0x{observed:08x}")
        return observed

    def write_nowait(self, addr, data):
        """Offer a write at once. The caller applies it to the model and
        checks the register afterwards."""
        self.host.write_nowait(addr, data & 0xFFFFFFFF)

    async def wait(self):
        await self.host.wait()
