# =============================================================================
# framer.py
# Framer and jitter-buffer models driving receive-in and send-in
# =============================================================================

import itertools
from collections import namedtuple

import cocotb
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from slecmodel import codec

# One frame to offer: cycle offset from the tick, beats, TUSER per beat
Item = namedtuple("Item", "offset words users stall")


def item(offset, channel, words, users=None, stall=False):
    return Item(offset, list(words), list(users) if users else [channel] * len(words), stall)


def random_words(rng, law):
    if law == codec.LINEAR:
        if rng.random() < 0.5:
            samples = [rng.randint(-32768, 32767) for _ in range(8)]
        else:
            samples = [rng.randint(-3000, 3000) for _ in range(8)]
        return codec.pack_words(law, samples)
    return codec.pack_words(law, [rng.randrange(256) for _ in range(8)])


class StreamDriver:
    """Offers frames on one slave port at planned cycles."""

    def __init__(self, env, prefix):
        self.env = env
        dut = env.dut
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, prefix), dut.clk,
                                      dut.rst_n, reset_active_level=False)
        self.source.log.setLevel("WARNING")
        self.tasks = []
        self.planned = []

    def schedule(self, tick_cycle, items):
        ordered = sorted(items, key=lambda entry: entry.offset)
        self.planned += [tick_cycle + entry.offset for entry in ordered]
        self.tasks = [task for task in self.tasks if not task.done()]
        self.tasks.append(cocotb.start_soon(self._drive(tick_cycle, ordered)))

    async def _drive(self, tick_cycle, items):
        for entry in items:
            await self.env.until(tick_cycle + entry.offset)
            self.planned.remove(tick_cycle + entry.offset)
            data = b"".join(word.to_bytes(4, "little") for word in entry.words)
            users = [user for user in entry.users for _ in range(4)]
            if entry.stall:
                # Let one or two beats through, then pause across the tick so
                # that the frame is late.
                pattern = itertools.chain([False] * 2, [True] * 48, [False])
                self.source.set_pause_generator(pattern)
            self.source.send_nowait(AxiStreamFrame(data, tuser=users))

    def flush(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self.planned = []
        self.source.clear()
        self.source.clear_pause_generator()
        self.source.pause = False

    @property
    def idle(self):
        return self.source.idle() and all(task.done() for task in self.tasks)

    @property
    def next_offer(self):
        """Cycle of the next frame still to be offered, or None."""
        return min(self.planned, default=None)


class Traffic:
    """Frames for every enabled channel of a period.

    Send-in comes from the TDM framer in channel order; receive-in comes from
    the jitter buffer in random order. Both start at random times inside the
    frame window, given as fractions of the period.
    """

    def __init__(self, rng, num_channels, window=(0.0, 0.45)):
        self.rng = rng
        self.num_channels = num_channels
        self.window = window

    def plan(self, tags, period_cycles):
        rng = self.rng
        first = int(self.window[0] * period_cycles)
        last = int(self.window[1] * period_cycles)
        enabled = [c for c in range(self.num_channels) if tags[c].enable]

        send_in = []
        offsets = sorted(rng.randint(first, last) for _ in enabled)
        for channel, offset in zip(enabled, offsets):
            send_in.append(item(offset, channel, random_words(rng, tags[channel].law)))

        receive_in = []
        order = list(enabled)
        rng.shuffle(order)
        offsets = sorted(rng.randint(first, last) for _ in order)
        for channel, offset in zip(order, offsets):
            receive_in.append(item(offset, channel, random_words(rng, tags[channel].law)))
        return [receive_in, send_in]
