# =============================================================================
# near_env.py
# Top-level environment for the detector and the NLP
# =============================================================================

import cocotb
import numpy as np

import signals

from adapt_env import AdaptEnv, erle_db
from slecmodel import codec
from slecmodel import regmap as rm

FRAME_SAMPLES = 8
SETTLE_FRAMES = 24
MEASURE_FRAMES = 60


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
class FrameCall:
    """Receive-in and send-in frames of one call, played one per period."""

    def __init__(self, receive_in, send_in, near_active=None):
        self.receive_in = np.asarray(receive_in)
        self.send_in = np.asarray(send_in)
        count = len(self.receive_in)
        self.near_active = (np.zeros(count, dtype=bool) if near_active is None
                            else np.asarray(near_active))
        self.position = 0

    @classmethod
    def of(cls, scene):
        return cls(scene.receive_in, scene.send_in, scene.near_active)

    def next_frame(self):
        if self.position >= len(self.receive_in):
            raise AssertionError("stimulus ran out of frames")
        frame = self.position
        self.position += 1
        return self.receive_in[frame], self.send_in[frame]


def measurement_call(rng, path, frames, level_dbfs=-20.0):
    noise = signals.band_limited_noise(rng, frames * FRAME_SAMPLES, level_dbfs)
    mix = signals.double_talk(noise, path)
    return FrameCall(signals.frames_of(mix.receive_in), signals.frames_of(mix.send_in))


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class NearEnv(AdaptEnv):
    async def start_call(self, channel, call, msel=0, theta=224, gamma=32, qualify=3,
                         inhibit=False, new_call=False, nlp=True, cng=True,
                         detect=None, suppress=None, tail=None):
        """Configure a linear channel without high-pass and give it a call.
        detect and suppress are CH_DETECT and CH_NLP values, left at reset
        when None."""
        xfer = theta | (gamma << 8) | (msel << 16) | (qualify << 20)
        await self.apb.write(rm.cfg_addr(channel, rm.CH_XFER), xfer)
        if detect is not None:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_DETECT), detect)
        if suppress is not None:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_NLP), suppress)
        await self.set_ctrl(channel, inhibit=inhibit, nlp=nlp, cng=cng,
                            tail=tail or self.num_taps // 64)
        if new_call:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)
        self.echo.calls[channel] = call

    async def set_ctrl(self, channel, **fields):
        fields.setdefault("law", codec.LINEAR)
        fields.setdefault("hpf", False)
        await self.configure(channel, **fields)

    # -------------------------------------------------------------------------
    # Register checks
    # -------------------------------------------------------------------------
    async def check_near(self, channels=None):
        """State, near-end and clipping counts and the noise level, each
        compared with the model by the register helper."""
        async with self.quiet_part():
            for channel in channels if channels is not None else range(self.num_channels):
                await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
                for offset in (rm.ST_NOISE, rm.ST_NEAR_FRAMES, rm.ST_NEAR_CLIPPED):
                    await self.apb.read(rm.stat2_addr(channel, offset))

    async def read_class(self, channel):
        value = await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
        return value & 3

    # -------------------------------------------------------------------------
    # Model observations
    # -------------------------------------------------------------------------
    def decisions(self, channel):
        """(near_end, path_change, class pushed) for every frame of the
        channel's current call."""
        return self.model.decisions[channel]

    def path_changes(self, channel):
        return [frame for frame, entry in enumerate(self.decisions(channel)) if entry[1]]

    def records(self, channel):
        """(frame, interval record) of the channel's current call. The channel
        must have stayed enabled since the call began."""
        outputs = self.model.outputs
        offset = len(outputs) - len(self.decisions(channel))
        return [(number - offset, record) for number, output in enumerate(outputs)
                if number >= offset for record in output.records
                if record.channel == channel]

    def transfers(self, channel):
        return [frame for frame, record in self.records(channel) if record.transfer]

    # -------------------------------------------------------------------------
    # Frozen ERLE
    # -------------------------------------------------------------------------
    async def frozen_erle(self, calls, settle=SETTLE_FRAMES, frames=MEASURE_FRAMES):
        """INHIBIT with the NLP off, then the ratio of send-in to send-out
        power over the measurement calls (channel to FrameCall). Call it
        just after a tick, so that no period goes without frames and send-in
        and send-out stay aligned."""
        for channel, call in calls.items():
            await self.set_ctrl(channel, inhibit=True, nlp=False)
            self.echo.calls[channel] = call
        start = {channel: len(self.echo.sent.get(channel, [])) for channel in calls}
        await self.run_echo(settle + frames, check_every=0)
        await self.settle()
        result = {}
        for channel in calls:
            first = start[channel] + settle
            send_in = self.echo.sent[channel][first:first + frames]
            send_out = self.send_out[channel][first:first + frames]
            assert len(send_out) == frames, "measurement frames missing from send-out"
            result[channel] = erle_db(send_in, send_out)
        return result


async def open_near(dut, quiet=300, ready=1.0):
    env = NearEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    env.monitor.ready_probability = ready
    await env.until(env.monitor.ticks[-1] + quiet)
    return env
