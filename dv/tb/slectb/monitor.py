# =============================================================================
# monitor.py
# Port monitor and send-out scoreboard
# =============================================================================

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer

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
    """Samples the ports at every rising edge on which a transfer, a tick or
    a reset check can happen, and feeds the model in order: accepted input
    beats, then the tick, then send-out. Other edges are slept through."""

    def __init__(self, env, period_steps):
        self.env = env
        self.dut = env.dut
        self.rng = env.rng
        self.period_steps = period_steps
        self.origin = None
        self.sampled = 0
        self.wake = Event()
        self._ready_probability = 1.0
        self._hold = False
        self.backlog = False
        self.ready_edge = 0
        self.took_pending = False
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
        cocotb.start_soon(self._watch_ready())
        self.first_tick = env.num_channels + FIRST_TICK_EXTRA
        self.task = cocotb.start_soon(self._run())

    # -------------------------------------------------------------------------
    # Send-out backpressure
    # -------------------------------------------------------------------------
    # A change reaches TREADY at the next sampled edge, so a sleeping monitor
    # is woken for it.
    @property
    def ready_probability(self):
        return self._ready_probability

    @ready_probability.setter
    def ready_probability(self, value):
        self._ready_probability = value
        self.wake.set()

    @property
    def hold(self):
        return self._hold

    @hold.setter
    def hold(self, value):
        self._hold = value
        self.wake.set()

    # -------------------------------------------------------------------------
    # Cycle count
    # -------------------------------------------------------------------------
    # The clock period is fixed, so the cycle count follows from the time of
    # the first rising edge. Between edges it is the count of the last edge.
    @property
    def cycle(self):
        if self.origin is None:
            return 0
        return 1 + (get_sim_time() - self.origin) // self.period_steps

    async def until(self, cycle):
        """Return at the rising edge that the count reaches cycle on."""
        clk = self.dut.clk
        if cycle <= self.cycle:
            return
        # Sleep to half a period before the edge and take the edge itself from
        # the clock, so that the wake keeps its order against the other
        # coroutines of that edge.
        half = self.period_steps // 2
        if self.origin is not None:
            sleep = self.origin + (cycle - 1) * self.period_steps - half - get_sim_time()
            if sleep > 0:
                await Timer(sleep, unit="step")
        while self.cycle < cycle:
            await RisingEdge(clk)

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
        self.ready_edge = 0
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
        clk_rise = RisingEdge(dut.clk)
        self.streams = [
            (dut.s_axis_rin_tvalid, dut.s_axis_rin_tready, dut.s_axis_rin_tdata,
             dut.s_axis_rin_tuser, dut.s_axis_rin_tlast),
            (dut.s_axis_sin_tvalid, dut.s_axis_sin_tready, dut.s_axis_sin_tdata,
             dut.s_axis_sin_tuser, dut.s_axis_sin_tlast),
        ]
        self.sout_ready = dut.m_axis_sout_tready
        self.sout_ready.value = 1
        self.rst_n = dut.rst_n
        self.frame_tick = dut.frame_tick
        self.pready = dut.s_apb_pready
        self.sout = (dut.m_axis_sout_tvalid, dut.m_axis_sout_tdata, dut.m_axis_sout_tuser,
                     dut.m_axis_sout_tlast)

        # A rising edge samples the values from before it, so whatever rises
        # in or after the evaluation of an edge is first seen at the next one.
        changes = (RisingEdge(dut.s_axis_rin_tvalid), RisingEdge(dut.s_axis_sin_tvalid),
                   FallingEdge(dut.rst_n), RisingEdge(dut.frame_tick),
                   RisingEdge(dut.m_axis_sout_tvalid))
        pready_rise = RisingEdge(dut.s_apb_pready)

        await clk_rise
        self.origin = get_sim_time()
        while True:
            cycle = self.cycle
            if cycle > self.sampled:
                self.sampled = cycle
                self._sample(cycle)

            if self._busy():
                await clk_rise
                continue

            # Sleep until a transfer, a tick, a reset or a change of
            # backpressure can happen
            self.wake.clear()
            wakes = changes + (self.wake.wait(),)
            if self.first_pready is None:
                wakes += (pready_rise,)
            await First(*wakes)
            await clk_rise

    def _busy(self):
        """Whether the next edge must be sampled, from the present values."""
        if self._ready_probability < 1.0:
            return True
        if not int(self.rst_n.value) or self.release_cycle is None:
            return True
        if self.cycle - self.release_cycle <= self.first_tick:
            return True
        if int(self.frame_tick.value):
            return True
        if any(int(valid.value) for valid, *_ in self.streams):
            return True
        return bool(int(self.sout[0].value)) and not self._hold

    def _sample(self, cycle):
        if not int(self.rst_n.value):
            self._check_reset()
            return
        model = self.env.model
        if self.release_cycle is None:
            self.release_cycle = cycle

            # After a pulse of one cycle the release edge samples the
            # ordinary cycle after the entry edge, which the reset abandons.
            if self.reset_cycles < 2:
                return
        if self.first_pready is None and int(self.pready.value):
            self.first_pready = cycle - self.release_cycle
        if model is None:
            return
        if cycle - self.release_cycle <= self.first_tick:
            self._check_init(cycle)

        for stream, (valid, ready, data, user, last) in enumerate(self.streams):
            if not int(valid.value):
                self.stuck[stream] = 0
                continue
            if not int(ready.value):
                self.stuck[stream] += 1
                if self.stuck[stream] > self.stuck_limit and not self._hold:
                    self.fail(f"stream {stream} TREADY low for {self.stuck[stream]} cycles")
                continue
            self.stuck[stream] = 0
            self.last_beat = cycle
            model.beat(stream, data.value.to_unsigned(), user.value.to_unsigned(),
                       bool(int(last.value)))

        if int(self.frame_tick.value):
            self._tick(cycle, model)

        sout_ready = self.sout_ready
        valid, data, user, last = self.sout
        if int(valid.value) and int(sout_ready.value):
            self.sout_beats.append((data.value.to_unsigned(), user.value.to_unsigned()))
            if int(last.value):
                self._sout_frame(cycle, model)

        if self._hold:
            sout_ready.value = 0
        elif self._ready_probability >= 1.0:
            sout_ready.value = 1
        else:
            sout_ready.value = int(self.rng.random() < self._ready_probability)

    # -------------------------------------------------------------------------
    # Ticks
    # -------------------------------------------------------------------------
    # TREADY stays low from each tick until that tick's reception pass has
    # ended, so a tick with no rise of receive-in TREADY since the previous
    # one met that pass still running.
    async def _watch_ready(self):
        ready = self.dut.s_axis_rin_tready
        while True:
            await RisingEdge(ready)
            self.ready_edge = self.cycle + 1

    def _tick(self, cycle, model):
        if not self.ticks:
            since = cycle - self.release_cycle
            if since != self.first_tick:
                self.fail(f"first tick at edge {since} after the release edge, "
                          f"expected edge {self.first_tick}")
        elif cycle - self.ticks[-1] != self.period_length:
            self.fail(f"period of {cycle - self.ticks[-1]} cycles, "
                      f"expected {self.period_length}")

        if model.busy and not (self.hold or self.backlog):
            self.fail("send-out of the previous period still pending at the tick "
                      "without backpressure")
        # The model takes a waiting period at the end of send-out and the
        # block at the end of BOUNDARY, which a backlog can bring near a tick.
        if (not model.busy or (self.backlog and self.took_pending)) \
                and self.last_done_cycle is not None:
            if cycle - self.last_done_cycle < BOUNDARY_GUARD:
                self.fail(f"tick {cycle - self.last_done_cycle} cycles after the end of "
                          "send-out; timing too close to predict")

        if not self.ticks or self.ready_edge > self.ticks[-1]:
            outcome = model.tick()
        else:
            outcome = model.tick(reception_ended=False)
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
        expected = model.next_frame(channel, words)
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
            self.took_pending = model.pending is not None
            model.boundary_done()

    def held_ticks(self):
        return sum(1 for outcome in self.outcomes if outcome != TAKEN)

