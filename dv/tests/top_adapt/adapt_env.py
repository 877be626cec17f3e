# =============================================================================
# adapt_env.py
# Top-level environment with adaptation and echo stimulus
# =============================================================================

import os
from copy import deepcopy

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import signals
from slecmodel import codec
from slecmodel import regmap as rm
from slecmodel.adapt_hook import AdaptiveSlecModel
from slectb import TopEnv, item

FRAME_SAMPLES = 8
SEND_WINDOW = (0.0, 0.4)
READ_CHUNK = 64


# -----------------------------------------------------------------------------
# Echo stimulus
# -----------------------------------------------------------------------------
class EchoCall:
    """Receive-in and send-in frames of one call, linear 16-bit. change is
    an optional (frame, path) from which the echo takes the second path."""

    def __init__(self, rng, frames, path, level_dbfs=-20.0, change=None):
        far = signals.band_limited_noise(rng, frames * FRAME_SAMPLES, level_dbfs)
        self.path = path
        if change is None:
            mix = signals.double_talk(far, path)
            self.receive_in = signals.frames_of(mix.receive_in)
            self.send_in = signals.frames_of(mix.send_in)
        else:
            frame, second = change
            mix = signals.path_change_call(far, [path, second], [frame])
            self.receive_in, self.send_in = mix.receive_in, mix.send_in
        self.position = 0

    def next_frame(self):
        if self.position >= len(self.receive_in):
            raise AssertionError("stimulus ran out of frames")
        frame = self.position
        self.position += 1
        return self.receive_in[frame], self.send_in[frame]


def call_span(msel=0, qualify=3, **_):
    """Transfer span in frames of the CH_XFER that start_call writes."""
    return rm.transfer_span(rm.ch_xfer(msel=msel, d=qualify))


def short_path(rng, taps, erl_db=None, max_delay=None):
    """Sparse path whose delay and dispersion fit in the tail."""
    dispersion = min(48, taps // 2)
    latest = taps - dispersion if max_delay is None else min(max_delay, taps - dispersion)
    delay = int(rng.integers(0, latest + 1))
    return signals.sparse_echo_path(rng, erl_db=erl_db, delay=delay, dispersion=dispersion,
                                    max_length=taps)


class EchoTraffic:
    """Frames for the channels that carry a call; the others stay silent."""

    def __init__(self, rng):
        self.rng = rng
        self.calls = {}
        self.sent = {}

    def plan(self, tags, period_cycles):
        first = int(SEND_WINDOW[0] * period_cycles)
        last = int(SEND_WINDOW[1] * period_cycles)
        channels = [c for c in sorted(self.calls) if tags[c].enable]
        frames = {}
        for channel in channels:
            x, z = self.calls[channel].next_frame()
            frames[channel] = (x, z)
            self.sent.setdefault(channel, []).append(z)

        send_in = []
        offsets = sorted(self.rng.randint(first, last) for _ in channels)
        for channel, offset in zip(channels, offsets):
            words = codec.pack_words(codec.LINEAR, [int(v) for v in frames[channel][1]])
            send_in.append(item(offset, channel, words))

        receive_in = []
        order = list(channels)
        self.rng.shuffle(order)
        offsets = sorted(self.rng.randint(first, last) for _ in order)
        for channel, offset in zip(order, offsets):
            words = codec.pack_words(codec.LINEAR, [int(v) for v in frames[channel][0]])
            receive_in.append(item(offset, channel, words))
        return [receive_in, send_in]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class AdaptEnv(TopEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.numpy_rng = np.random.default_rng(seed)
        self.echo = EchoTraffic(self.rng)
        self.send_out = {}
        self.busy = {"fg": [], "bg": []}
        check = self.monitor._sout_frame

        # Keep every send-out frame after it has passed the scoreboard
        def record(cycle, model):
            beats = list(self.monitor.sout_beats)
            check(cycle, model)
            channel = beats[0][1]
            samples = codec.decode_words(codec.LINEAR, [word for word, _ in beats])
            self.send_out.setdefault(channel, []).append(samples)
        self.monitor._sout_frame = record

    def new_model(self):
        p = self.params
        model = AdaptiveSlecModel(num_channels=p["NUM_CHANNELS"], num_taps=p["NUM_TAPS"],
                                 num_slots=p["NUM_SLOTS"], num_groups=p["NUM_GROUPS"],
                                 tone_en=p["TONE_EN"], cng_en=p["CNG_EN"],
                                 ipnlms_en=p["IPNLMS_EN"], frame_init=p["FRAME_INIT"],
                                 quantum_init=p["QUANTUM_INIT"])
        # ST_STATE[3] also in the period of its change, on request
        if os.environ.get("STATE_FG_VALID") == "1":
            model.lagging_state &= ~rm.STATE_FG_VALID
        return model

    # -------------------------------------------------------------------------
    # Calls
    # -------------------------------------------------------------------------
    async def start_call(self, channel, call, msel=0, theta=224, gamma=32, qualify=3,
                         inhibit=False, new_call=False, nlp=True, ipnlms=False):
        """Configure a linear channel without high-pass and give it a call."""
        xfer = theta | (gamma << 8) | (msel << 16) | (qualify << 20)
        await self.apb.write(rm.cfg_addr(channel, rm.CH_XFER), xfer)
        await self.configure(channel, law=codec.LINEAR, hpf=False, inhibit=inhibit, nlp=nlp,
                             ipnlms=ipnlms)
        if new_call:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)
        self.echo.calls[channel] = call

    # -------------------------------------------------------------------------
    # Periods
    # -------------------------------------------------------------------------
    async def run_echo(self, count, check_every=1, between=None):
        """Drive count periods of echo traffic, checking registers in the quiet
        part of every check_every-th period. Returns the periods driven,
        which can exceed count when the checks outlast a quiet part."""
        def start_period(index, tick):
            self.drive(tick, self.echo.plan(self.model.reception_tags(),
                                            self.model.period_cycles))
        check = self.check_registers if check_every else None
        return await self.run(count, start_period, check=check, between=between,
                              check_every=check_every or 1)

    async def read_region(self, kind, index, count, chunk=READ_CHUNK):
        """Read count elements in the quiet part of one or more periods, so
        that no engine or copy changes the region under the reads."""
        values = []
        async with self.quiet_part():
            for first in range(0, count, chunk):
                await self.apb.write(rm.RB_ADDR, rm.rb_addr(kind, index, first))
                for _ in range(min(chunk, count - first)):
                    values.append(await self.apb.read(rm.RB_DATA))
        return values

    async def check_adaptation(self, channels=None):
        async with self.quiet_part():
            for channel in channels if channels is not None else range(self.num_channels):
                for offset in (rm.ST_STATE, rm.ST_ERL, rm.ST_ERLE, rm.ST_XFER_COUNT):
                    await self.apb.read(rm.stat_addr(channel, offset))

    # -------------------------------------------------------------------------
    # Busy counters
    # -------------------------------------------------------------------------
    def watch_busy(self):
        """Record (tick count, high cycles) for every busy pulse of u_fg and
        u_bg, and of the copy engine while copy_idle is low. A pulse belongs
        to the period of the last tick before it."""
        top = self.dut
        for name, signal, high in (("fg", top.u_fg.fg_busy, 1), ("bg", top.u_bg.bg_busy, 1),
                                   ("copy", top.copy_idle, 0)):
            self.busy.setdefault(name, [])
            cocotb.start_soon(self._busy(name, signal, high))

    async def _busy(self, name, signal, high):
        begin, end = (RisingEdge, FallingEdge) if high else (FallingEdge, RisingEdge)
        while True:
            await begin(signal)
            start = self.cycle
            ticks = len(self.monitor.ticks)
            await end(signal)
            self.busy[name].append((ticks, self.cycle - start))


# -----------------------------------------------------------------------------
# Rehearsal on a copy of the model
# -----------------------------------------------------------------------------
def rehearse(model, calls, stop, limit):
    """Play the frames that the calls have not yet offered on a copy of the
    model, one frame a period, until stop(copy) holds after a period. Call it
    in the quiet part of a period, once its frames have been received.
    Returns the copy, or None after limit periods."""
    copy = deepcopy(model)
    positions = {channel: call.position for channel, call in calls.items()}
    for _ in range(limit):
        copy.tick()
        copy.expected.clear()
        copy.boundary_done()
        copy.idle()
        if stop(copy):
            return copy

        tags = copy.reception_tags()
        for channel, call in calls.items():
            if not tags[channel].enable:
                continue
            frame = positions[channel]
            positions[channel] += 1
            for stream, samples in ((rm.STREAM_RIN, call.receive_in[frame]),
                                    (rm.STREAM_SIN, call.send_in[frame])):
                words = codec.pack_words(codec.LINEAR, [int(v) for v in samples])
                for number, word in enumerate(words):
                    copy.beat(stream, word, channel, number == len(words) - 1)
    return None


async def open_env(dut, quiet=300):
    """Reset, wait for the first tick and a quiet stretch after it."""
    env = AdaptEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + quiet)
    return env


def erle_db(send_in, send_out):
    send_in = np.asarray(send_in, dtype=float)
    send_out = np.asarray(send_out, dtype=float)
    return 10.0 * np.log10(np.sum(send_in ** 2) / max(np.sum(send_out ** 2), 1e-9))
