# =============================================================================
# rule_env.py
# Calls, traffic and user writes of the transfer rule tests
# =============================================================================

import cocotb
import numpy as np

import signals
from adapt_env import AdaptEnv, EchoCall, EchoTraffic
from signals.noise import FULL_SCALE
from slecmodel import codec
from slecmodel import regmap as rm
from slectb import item

FRAME_SAMPLES = 8
FAR_RMS = 2500.0
LINE_NOISE_RMS = 1.0
ERL_DB = 12.0
BULK_DELAY = 4
DISPERSION = 32
OFFER_CYCLES = 4
CHECK_EVERY = 4
CHUNK_PERIODS = 8

# Enabled, linear, HPF, CNG and TONE, no NLP, one block of taps
CALL_CTRL = 0x000101A1


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class LineCall(EchoCall):
    """Band-limited far end through a sparse path, with line noise on
    send-in."""

    def __init__(self, rng, frames, taps):
        far = signals.band_limited_noise(rng, frames * FRAME_SAMPLES,
                                         20.0 * np.log10(FAR_RMS / FULL_SCALE))
        self.path = signals.sparse_echo_path(rng, erl_db=ERL_DB, delay=BULK_DELAY,
                                             dispersion=DISPERSION, max_length=taps)
        near = LINE_NOISE_RMS * rng.standard_normal(len(far))
        mix = signals.double_talk(far, self.path, near=near)
        self.receive_in = signals.frames_of(mix.receive_in)
        self.send_in = signals.frames_of(mix.send_in)
        self.position = 0


class QuietLineCall(EchoCall):
    """The same far end with line noise alone on send-in, a call without
    echo."""

    def __init__(self, rng, frames):
        far = signals.band_limited_noise(rng, frames * FRAME_SAMPLES,
                                         20.0 * np.log10(FAR_RMS / FULL_SCALE))
        near = LINE_NOISE_RMS * rng.standard_normal(len(far))
        self.receive_in = signals.frames_of(signals.to_int16(far))
        self.send_in = signals.frames_of(signals.to_int16(near))
        self.position = 0


class TickTraffic(EchoTraffic):
    """Both streams carry every call's frame in channel order, offered a
    few cycles after the tick."""

    def plan(self, tags, period_cycles):
        channels = [c for c in sorted(self.calls) if tags[c].enable]
        receive_in, send_in = [], []
        for channel in channels:
            x, z = self.calls[channel].next_frame()
            self.sent.setdefault(channel, []).append(z)
            for stream, samples in ((receive_in, x), (send_in, z)):
                words = codec.pack_words(codec.LINEAR, [int(v) for v in samples])
                stream.append(item(OFFER_CYCLES, channel, words))
        return [receive_in, send_in]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class RuleEnv(AdaptEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.echo = TickTraffic(self.rng)
        self.problems = []
        self.refused = 0

    def problem(self, text):
        self.dut._log.error(text)
        self.problems.append(text)

    async def user_write(self, addr, data):
        """Write as a user would and return the PSLVERR the block gave. A
        PSLVERR other than the model's is recorded, and the model then
        follows the block, so that the run goes on with the configuration
        the block holds."""
        apb = self.apb
        model = self.model
        ticks = await apb._guarded()
        expected = model.write_error(addr, data)
        await apb.host.write(addr, data)
        apb._check_quiet(addr, ticks)
        seen = bool(int(self.dut.s_apb_pslverr.value))
        apb.accesses += 1
        self.refused += seen
        if seen != expected:
            self.problem(f"APB 0x{addr:05x} at cycle {self.cycle}, write data 0x{data:08x}: "
                         f"PSLVERR {int(seen)}, expected {int(expected)}")
        if not seen and expected:
            follow_block(model, addr, data)
        elif not seen:
            model.write(addr, data, cycle=self.cycle)
        return seen

    async def read_settings(self, channels):
        """Compare QUANTUM and the channels' CH_XFER and CH_CTRL with the
        model."""
        await self.apb.read(rm.QUANTUM)
        for channel in channels:
            await self.apb.read(rm.cfg_addr(channel, rm.CH_XFER))
            await self.apb.read(rm.cfg_addr(channel, rm.CH_CTRL))

    # -------------------------------------------------------------------------
    # Calls
    # -------------------------------------------------------------------------
    def transfer_bound(self, channels):
        """Periods within which every call transfers.

        The first quantum, QUANTUM_INIT long, was read before the test's
        writes. With at most two calls a slot, each call then holds one
        whole quantum of every two, and a quantum at least as long as the
        largest span holds the granting interval and D whole intervals. Two
        whole holdings are allowed for the background to converge from zero,
        carried across them by the park, and the third transfers.
        """
        span = max(rm.transfer_span(self.model.shadow[c][rm.CH_XFER]) for c in channels)
        quantum = max(self.model.quantum, span)
        return self.params["QUANTUM_INIT"] + 6 * quantum

    async def run_calls(self, channels, quiet=(), step=None):
        """Carry the calls and check their transfers, see drive_calls."""
        await self.drive_calls(channels, quiet, step)
        self.finish()

    async def drive_calls(self, channels, quiet=(), step=None):
        """Carry a call on each channel until every one has transferred in
        the model, or to the bound, then check ST_XFER_COUNT and ST_STATE
        of the block. The quiet channels carry calls without echo, which
        need not transfer. step(index) is awaited in the quiet part of
        every period and returns whether the register checks run in it."""
        bound = self.transfer_bound(channels)
        taps = self.num_taps
        frames = bound + 2 * CHUNK_PERIODS
        for channel in channels:
            self.echo.calls[channel] = LineCall(self.numpy_rng, frames, taps)
        for channel in quiet:
            self.echo.calls[channel] = QuietLineCall(self.numpy_rng, frames)
        watched = sorted(set(channels) | set(quiet))
        first_output = len(self.model.outputs)
        self.dut._log.info(f"{self.refused} writes refused, QUANTUM {self.model.quantum}, "
                           f"bound {bound} periods")

        # A step that must meet its IDLE runs ahead of the checks and says
        # when they may run.
        async def check(index, tick):
            due = index % CHECK_EVERY == CHECK_EVERY - 1
            if step is not None:
                due = await step(index)
                if due:
                    await self.check_registers()
            if due:
                await self.check_adaptation(watched)

        # Nothing may wait between two runs, or the frames of the period
        # that starts at the last tick would be offered late.
        await self.wait_tick()
        periods = 0
        check_every = 0 if step is not None else CHECK_EVERY
        while periods < bound and not self._all_transferred(channels):
            periods += await self.run_echo(min(CHUNK_PERIODS, bound - periods),
                                           check_every=check_every, between=check)
        for channel in watched:
            stats = self.model.stats[channel]
            if stats.late or stats.missing:
                self.problem(f"channel {channel}: {stats.late} late and {stats.missing} "
                             "missing frames while the calls ran")
        await self.settle()

        first = {}
        for number, output in enumerate(self.model.outputs[first_output:]):
            for channel in output.transfers:
                first.setdefault(channel, number)
        self.dut._log.info(f"first transfer by period of traffic: {dict(sorted(first.items()))}, "
                           f"{periods} periods driven")
        for channel in channels:
            if channel not in first or first[channel] >= bound:
                self.problem(f"channel {channel}: no transfer in the model within {bound} periods")

        async with self.quiet_part():
            for channel in channels:
                count = await self.apb.read(rm.stat_addr(channel, rm.ST_XFER_COUNT))
                state = await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
                if count == 0 or not state & rm.STATE_FG_VALID:
                    self.problem(f"channel {channel}: ST_XFER_COUNT {count}, "
                                 f"ST_STATE 0x{state:08x} after {periods} periods")

    def finish(self):
        self.dut._log.info(self.summary())
        assert not self.problems, "\n".join(self.problems)

    def _all_transferred(self, channels):
        fg_valid = self.model.adapt.memory.fg_valid
        return all(self.model.xfer_counts[c] and fg_valid[c] for c in channels)


def follow_block(model, addr, data):
    """Store a write of the transfer rule's registers that the block took
    and the model refuses."""
    if addr == rm.QUANTUM:
        model.quantum = data & 0xFFFF
        return
    offset = (addr - rm.CH_CFG_BASE) % rm.CH_STRIDE
    if model.timed or not rm.CH_CFG_BASE <= addr < rm.CH_STAT_BASE \
            or offset not in (rm.CH_CTRL, rm.CH_XFER):
        raise AssertionError(f"the block took a write to 0x{addr:05x} that the model "
                             "cannot follow")
    channel = (addr - rm.CH_CFG_BASE) // rm.CH_STRIDE
    model.shadow[channel][offset] = data & rm.CFG_MASK[offset]


async def open_rule_env(dut, quiet=300):
    """Reset, wait for the first tick and a quiet stretch after it."""
    env = RuleEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    await env.until(env.monitor.ticks[-1] + quiet)
    return env
