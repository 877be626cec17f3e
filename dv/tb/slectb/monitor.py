# =============================================================================
# monitor.py
# Port monitor and send-out scoreboard
# =============================================================================

import cocotb
from cocotb.triggers import Event, RisingEdge

from slecmodel import TAKEN

# A tick this close to the end of a period's send-out could meet BOUNDARY
# still running, so the test refuses the timing instead of guessing.
BOUNDARY_GUARD = 512

# Ports that stay idle during reset and until the first tick
IDLE_PORTS = ("s_axis_rin_tready", "s_axis_sin_tready", "s_apb_pready",
              "m_axis_sout_tvalid", "irq", "frame_tick")

# Edges from the release edge to the one that samples the first tick, beyond
# NUM_CHANNELS. The block leaves reset one edge after the release edge, and
# the stream of NUM_CHANNELS + 8 cycles and the tick follow.
FIRST_TICK_EXTRA = 10


class CheckError(AssertionError):
    pass


class PortMonitor:
    """Samples every port at each rising edge and feeds the model in order:
    accepted input beats, then the tick, then send-out."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = env.rng
        self.ready_probability = 1.0
        self.hold = False
        self.frames_checked = 0
        self.ticks = []
        self.outcomes = []
        self.errors = []
        self.release_cycle = None
        self.reset_cycles = 0
        self.first_pready = None
        self.last_done_cycle = None
        self.last_beat = 0
        self.period_length = None
        self.sout_beats = []
        self.stuck = [0, 0]
        self.stuck_limit = 2 * env.num_channels + 96
        self.tick_event = Event()
        self.first_tick = env.num_channels + FIRST_TICK_EXTRA
        self.task = cocotb.start_soon(self._run())

    # -------------------------------------------------------------------------
    # Failure and waiting
    # -------------------------------------------------------------------------
    def fail(self, message):
        message = f"cycle {self.env.cycle}: {message}"
        self.errors.append(message)
        self.dut._log.error(message)
        raise CheckError(message)

    async def wait_tick(self):
        await self.tick_event.wait()
        return self.ticks[-1]

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    def on_reset(self):
        self.release_cycle = None
        self.reset_cycles = 0
        self.first_pready = None
        self.sout_beats = []
        self.ticks = []
        self.last_done_cycle = None
        self.period_length = None
        self.stuck = [0, 0]

    # Ports are sampled at each edge. The block runs an ordinary cycle from the
    # entry edge, so what edge 1 after it samples is not checked, and the ports
    # are idle from edge 2 on.
    def _check_reset(self):
        self.reset_cycles += 1
        edge = self.reset_cycles - 1
        if edge < 2:
            return
        for name in IDLE_PORTS:
            if int(getattr(self.dut, name).value):
                self.fail(f"{name} high at edge {edge} after the entry edge")

    def _check_init(self, cycle):
        since = cycle - self.release_cycle
        for name in IDLE_PORTS:
            if name == "frame_tick" and since == self.first_tick:
                continue
            if int(getattr(self.dut, name).value):
                self.fail(f"{name} high at edge {since} after the release edge, "
                          f"before the first tick at edge {self.first_tick}")

    # -------------------------------------------------------------------------
    # Main loop
    # -------------------------------------------------------------------------
    async def _run(self):
        dut = self.dut
        clk = dut.clk
        ports = [
            (dut.s_axis_rin_tvalid, dut.s_axis_rin_tready, dut.s_axis_rin_tdata,
             dut.s_axis_rin_tuser, dut.s_axis_rin_tlast),
            (dut.s_axis_sin_tvalid, dut.s_axis_sin_tready, dut.s_axis_sin_tdata,
             dut.s_axis_sin_tuser, dut.s_axis_sin_tlast),
        ]
        sout_ready = dut.m_axis_sout_tready
        sout_ready.value = 1
        while True:
            await RisingEdge(clk)
            self.env.cycle += 1
            cycle = self.env.cycle
            if not int(dut.rst_n.value):
                self._check_reset()
                continue
            model = self.env.model
            if self.release_cycle is None:
                self.release_cycle = cycle

                # After a pulse of one cycle the release edge samples the
                # ordinary cycle after the entry edge, which the reset abandons.
                if self.reset_cycles < 2:
                    continue
            if self.first_pready is None and int(dut.s_apb_pready.value):
                self.first_pready = cycle - self.release_cycle
            if model is None:
                continue
            if cycle - self.release_cycle <= self.first_tick:
                self._check_init(cycle)

            for stream, (valid, ready, data, user, last) in enumerate(ports):
                if not int(valid.value):
                    self.stuck[stream] = 0
                    continue
                if not int(ready.value):
                    self.stuck[stream] += 1
                    if self.stuck[stream] > self.stuck_limit and not self.hold:
                        self.fail(f"stream {stream} TREADY low for {self.stuck[stream]} cycles")
                    continue
                self.stuck[stream] = 0
                self.last_beat = cycle
                model.beat(stream, data.value.to_unsigned(), user.value.to_unsigned(),
                           bool(int(last.value)))

            if int(dut.frame_tick.value):
                self._tick(cycle, model)

            if int(dut.m_axis_sout_tvalid.value) and int(sout_ready.value):
                self.sout_beats.append((dut.m_axis_sout_tdata.value.to_unsigned(),
                                        dut.m_axis_sout_tuser.value.to_unsigned()))
                if int(dut.m_axis_sout_tlast.value):
                    self._sout_frame(cycle, model)

            if self.hold:
                sout_ready.value = 0
            elif self.ready_probability >= 1.0:
                sout_ready.value = 1
            else:
                sout_ready.value = int(self.rng.random() < self.ready_probability)

    # -------------------------------------------------------------------------
    # Ticks
    # -------------------------------------------------------------------------
    def _tick(self, cycle, model):
        if not self.ticks:
            since = cycle - self.release_cycle
            if since != self.first_tick:
                self.fail(f"first tick at edge {since} after the release edge, "
                          f"expected edge {self.first_tick}")
        elif cycle - self.ticks[-1] != self.period_length:
            self.fail(f"period of {cycle - self.ticks[-1]} cycles, "
                      f"expected {self.period_length}")

        if model.busy and not self.hold:
            self.fail("send-out of the previous period still pending at the tick "
                      "without backpressure")
        if not model.busy and self.last_done_cycle is not None:
            if cycle - self.last_done_cycle < BOUNDARY_GUARD:
                self.fail(f"tick {cycle - self.last_done_cycle} cycles after the end of "
                          "send-out; timing too close to predict")

        outcome = model.tick()
        self.outcomes.append(outcome)
        self.ticks.append(cycle)
        self.period_length = model.period_cycles
        event = self.tick_event
        self.tick_event = Event()
        event.set()

    # -------------------------------------------------------------------------
    # Send-out scoreboard
    # -------------------------------------------------------------------------
    def _sout_frame(self, cycle, model):
        beats = self.sout_beats
        self.sout_beats = []
        words = [word for word, _ in beats]
        users = {user for _, user in beats}
        if len(users) != 1:
            self.fail(f"send-out frame with TUSER values {sorted(users)}")
        channel = users.pop()
        if not model.expected:
            self.fail(f"unexpected send-out frame, channel {channel}, "
                      f"beats {[hex(w) for w in words]}")
        expected = model.expected.popleft()
        if expected.channel != channel or expected.words != words:
            self.fail(
                f"send-out mismatch in period {expected.period}: expected channel "
                f"{expected.channel} law {expected.law} beats "
                f"{[hex(w) for w in expected.words]}, seen channel {channel} beats "
                f"{[hex(w) for w in words]}, send-in beats "
                f"{[hex(w) for w in expected.send_in or []]}")
        self.frames_checked += 1
        if expected.last:
            self.last_done_cycle = cycle
            model.boundary_done()

    def held_ticks(self):
        return sum(1 for outcome in self.outcomes if outcome != TAKEN)

