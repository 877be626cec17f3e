# =============================================================================
# reset_watch.py
# Cycle-exact port checks and pin drivers around reset
# =============================================================================

from collections import namedtuple

import cocotb
from cocotb.triggers import Event, RisingEdge

QUIET_PORTS = ("s_axis_rin_tready", "s_axis_sin_tready", "s_apb_pready",
               "m_axis_sout_tvalid", "irq", "frame_tick")
STREAM_PORTS = ("s_axis_rin", "s_axis_sin")

Hold = namedtuple("Hold", "stream channel words stop")


# -----------------------------------------------------------------------------
# Cycle numbering
# -----------------------------------------------------------------------------
# Edge k is the k-th rising edge of clk, and cycle k is the clock cycle that
# begins at it. What the block shows in cycle k is sampled at edge k + 1.
# With rst_n first sampled low at edge E, the block runs cycle E as an
# ordinary cycle and is idle from cycle E + 1. With rst_n first sampled high
# again at edge R, the initialization stream occupies cycles R + 1 to
# R + NUM_CHANNELS + 8, so every port is idle when sampled at edges E + 2 to
# R + NUM_CHANNELS + 9, and the first frame_tick is sampled at edge
# R + NUM_CHANNELS + 10.
class Release:
    def __init__(self, edge, stream_cycles):
        self.edge = edge
        self.tick_due = edge + stream_cycles + 2
        self.tick = None
        self.pready = None
        self.tready = [None, None]


class ApbAccess:
    """One APB transfer driven on the pins. done is the edge that sampled
    PREADY high in the access phase."""

    def __init__(self, write, addr, data, start):
        self.write = write
        self.addr = addr
        self.data = data & 0xFFFFFFFF
        self.start = start
        self.done = None
        self.abandoned = False
        self.abandon_edge = None
        self.checked = False
        self.rdata = None
        self.slverr = None
        self.phase = "queued"
        self.finished = Event()


class ResetWatch:
    """Samples every port at each rising edge, keeps its own edge count and
    checks section 8 of the interface specification. With timing set, a
    departure from the reset timing is an error, otherwise it is only logged.
    APB transfers and held AXI beats are driven from the same loop, so that
    every edge number they record agrees with the checks."""

    def __init__(self, env, timing=True):
        self.env = env
        self.dut = env.dut
        self.timing = timing
        self.stream_cycles = env.num_channels + 8
        self.edge = 0
        self.count = None
        self.last_rst = 1
        self.entries = []
        self.releases = []
        self.ticks = []
        self.errors = []
        self.expected = {}
        self.actions = {}
        self.apb_queue = []
        self.apb = None
        self.holds = [None, None]
        self.accepted = [[], []]
        self.waits = []
        self.task = cocotb.start_soon(self._run())

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def timing_fault(self, message):
        message = f"edge {self.edge}: {message}"
        if self.timing:
            self.errors.append(message)
            self.dut._log.error(message)
        else:
            self.dut._log.warning(message)

    def _error(self, message):
        message = f"edge {self.edge}: {message}"
        self.errors.append(message)
        self.dut._log.error(message)

    def assert_clean(self):
        if self.errors:
            shown = "\n  ".join(self.errors[:80])
            raise AssertionError(f"{len(self.errors)} reset check failures:\n  {shown}")

    @property
    def last_release(self):
        return self.releases[-1] if self.releases else None

    # -------------------------------------------------------------------------
    # Scheduling
    # -------------------------------------------------------------------------
    def at(self, edge, action):
        """Run action right after edge is sampled, so its writes are sampled
        at edge + 1."""
        assert edge >= self.edge, f"edge {edge} has passed"
        self.actions.setdefault(edge, []).append(action)

    def expect(self, edge, port, value, reason):
        self.expected.setdefault(edge, []).append((port, value, reason))

    async def wait_ports(self, **values):
        """Wait for an edge that samples every named port at its value and
        return that edge."""
        waiter = [values, None, Event()]
        self.waits.append(waiter)
        await waiter[2].wait()
        return waiter[1]

    async def reset_at(self, entry, cycles):
        """Assert rst_n so that it is first sampled low at edge entry and
        sampled low for exactly cycles edges. Returns the release edge."""
        done = Event()

        async def pulse():
            await self.env.reset(cycles=cycles)
            done.set()

        self.at(entry - 1, lambda: cocotb.start_soon(pulse()))
        await done.wait()
        return entry + cycles

    # -------------------------------------------------------------------------
    # Pin drivers
    # -------------------------------------------------------------------------
    def offer(self, write, addr, data=0, start=None):
        """Queue an APB transfer whose setup phase is sampled no earlier than
        edge start. The caller checks env.apb is idle."""
        access = ApbAccess(write, addr, data, self.edge + 1 if start is None else start)
        self.apb_queue.append(access)
        return access

    def hold_frame(self, stream, channel, words, stop):
        """Drive beats on a slave port from the pins until edge stop. Unlike
        the stream drivers, TVALID stays up across the entry edge."""
        self.holds[stream] = Hold(stream, channel, list(words), stop)
        self.accepted[stream] = []
        self._drive_beat(stream)

    def _drive_apb_idle(self):
        dut = self.dut
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0

    def _drive_setup(self, access):
        dut = self.dut
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_paddr.value = access.addr
        dut.s_apb_pwrite.value = int(access.write)
        dut.s_apb_pwdata.value = access.data
        dut.s_apb_pstrb.value = 0xF
        dut.s_apb_pprot.value = 0
        access.phase = "setup"

    def _step_apb(self, rst, psel, penable, pready):
        access = self.apb
        if access is not None:
            if access.phase == "access" and psel and penable and pready:
                access.done = self.edge
                access.rdata = self.dut.s_apb_prdata.value.to_unsigned()
                access.slverr = bool(int(self.dut.s_apb_pslverr.value))
                access.phase = "done"
                self._settle(access, rst)
            elif access.phase == "setup":
                self.dut.s_apb_penable.value = 1
                access.phase = "access"
            if access.phase != "done" and access.abandon_edge is not None \
                    and self.edge >= access.abandon_edge:
                access.abandoned = True
                access.phase = "done"
            if access.phase == "done":
                self.apb = None
                self._drive_apb_idle()
                access.finished.set()
        if self.apb is None and self.apb_queue and self.apb_queue[0].start <= self.edge + 1:
            self.apb = self.apb_queue.pop(0)
            self._drive_setup(self.apb)

    def _settle(self, access, rst):
        """Check a completed transfer against the model. A transfer that ends
        in the ordinary cycle at the entry edge, or in reset, is abandoned
        with the rest of the block's state."""
        model = self.env.model
        entry = self.entries[-1] if self.entries else None
        if not rst or model is None or (entry is not None and self.edge <= entry + 1):
            return
        where = f"APB {'write' if access.write else 'read'} 0x{access.addr:05x}"
        if access.write:
            error = model.write_error(access.addr, access.data)
            model.write(access.addr, access.data)
        else:
            error = model.read_error(access.addr)
            value, mask, _ = model.read(access.addr, access.rdata)
            if not error and (value ^ access.rdata) & mask:
                self._error(f"{where} read 0x{access.rdata:08x}, expected 0x{value:08x} "
                            f"(mask 0x{mask:08x})")
        if error != access.slverr:
            self._error(f"{where} PSLVERR {int(access.slverr)}, expected {int(error)}")
        access.checked = True

    def _step_holds(self, rst, values):
        for stream, hold in enumerate(self.holds):
            if hold is None:
                continue
            prefix = STREAM_PORTS[stream]
            accepted = self.accepted[stream]
            if values[prefix + "_tvalid"] and values[prefix + "_tready"]:
                accepted.append(self.edge)
            if self.edge >= hold.stop or len(accepted) >= len(hold.words):
                getattr(self.dut, prefix + "_tvalid").value = 0
                getattr(self.dut, prefix + "_tlast").value = 0
                self.holds[stream] = None
                continue
            # The stream drivers drop TVALID as rst_n falls, so the beat is
            # driven again at every edge.
            self._drive_beat(stream)

    def _drive_beat(self, stream):
        hold = self.holds[stream]
        prefix = STREAM_PORTS[stream]
        index = len(self.accepted[stream])
        getattr(self.dut, prefix + "_tdata").value = hold.words[index]
        getattr(self.dut, prefix + "_tuser").value = hold.channel
        getattr(self.dut, prefix + "_tlast").value = int(index == len(hold.words) - 1)
        getattr(self.dut, prefix + "_tvalid").value = 1

    # -------------------------------------------------------------------------
    # Main loop
    # -------------------------------------------------------------------------
    def _sample(self):
        dut = self.dut
        names = QUIET_PORTS + tuple(p + s for p in STREAM_PORTS for s in ("_tvalid", "_tready")) \
            + ("s_apb_psel", "s_apb_penable", "m_axis_sout_tready", "rst_n")
        return {name: int(getattr(dut, name).value) for name in names}

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edge += 1
            values = self._sample()
            rst = values["rst_n"]
            edge = self.edge

            # Entry and release edges
            if not rst and self.last_rst:
                self.entries.append(edge)
                if self.apb is not None:
                    self.apb.abandon_edge = edge + 1
            if rst and not self.last_rst:
                self.releases.append(Release(edge, self.stream_cycles))

            # Idle ports through reset and the initialization stream
            state = self.count
            if state is not None and state <= self.stream_cycles:
                for port in QUIET_PORTS:
                    if values[port]:
                        self.timing_fault(f"{port} high during reset or initialization "
                                     f"({state} cycles into it)")
            release = self.last_release
            if values["frame_tick"]:
                self.ticks.append(edge)
                if release is not None and release.tick is None:
                    release.tick = edge
                    if edge != release.tick_due:
                        self.timing_fault(f"first frame_tick {edge - release.edge} edges after "
                                     f"the release edge, expected "
                                     f"{release.tick_due - release.edge}")
            elif release is not None and release.tick is None and edge == release.tick_due \
                    and state == self.stream_cycles + 1:
                self.timing_fault(f"no frame_tick {edge - release.edge} edges after the "
                             "release edge")
            if release is not None and rst:
                if release.pready is None and values["s_apb_pready"]:
                    release.pready = edge
                for stream, prefix in enumerate(STREAM_PORTS):
                    if release.tick is not None and release.tready[stream] is None \
                            and values[prefix + "_tready"]:
                        release.tready[stream] = edge

            # Expected values in named cycles
            for port, value, reason in self.expected.pop(edge, []):
                if values[port] != value:
                    self.timing_fault(f"{port} {values[port]}, expected {value}: {reason}")

            # Block state after this edge, which follows rst_n one cycle late
            if not self.last_rst:
                self.count = 0
            elif self.count is not None and self.count <= self.stream_cycles:
                self.count += 1
            self.last_rst = rst

            # The send-out sink is reset with the block, so it takes no beat
            # from the cycle at the entry edge.
            if not rst:
                self.dut.m_axis_sout_tready.value = 0

            for waiter in list(self.waits):
                if all(values[port] == value for port, value in waiter[0].items()):
                    waiter[1] = edge
                    waiter[2].set()
                    self.waits.remove(waiter)

            self._step_apb(rst, values["s_apb_psel"], values["s_apb_penable"],
                           values["s_apb_pready"])
            self._step_holds(rst, values)
            for action in self.actions.pop(edge, []):
                action()
