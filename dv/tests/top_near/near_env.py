# =============================================================================
# near_env.py
# Top-level environment for the detector and the NLP
# =============================================================================

import cocotb
import numpy as np

from adapt_env import AdaptEnv, short_path
from slecmodel import codec
from slecmodel import regmap as rm

FRAME_SAMPLES = 8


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


def paths_for(rng, taps, count, erl_db=None):
    return [short_path(rng, taps, erl_db=erl_db) for _ in range(count)]


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class NearEnv(AdaptEnv):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.first_frame = {}

    async def start_call(self, channel, call, msel=0, theta=224, gamma=32, qualify=3,
                         inhibit=False, new_call=False, nlp=True, cng=True,
                         detect=None, suppress=None):
        """Configure a linear channel without high-pass and give it a call.
        detect and suppress are CH_DETECT and CH_NLP values, left at reset
        when None."""
        xfer = theta | (gamma << 8) | (msel << 16) | (qualify << 20)
        await self.apb.write(rm.cfg_addr(channel, rm.CH_XFER), xfer)
        if detect is not None:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_DETECT), detect)
        if suppress is not None:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_NLP), suppress)
        await self.configure(channel, law=codec.LINEAR, hpf=False, inhibit=inhibit,
                             nlp=nlp, cng=cng)
        if new_call:
            await self.apb.write(rm.cfg_addr(channel, rm.CH_CMD), rm.CMD_NEW_CALL)
        self.echo.calls[channel] = call
        self.first_frame[channel] = len(self.model.outputs)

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
        for channel in channels if channels is not None else range(self.num_channels):
            await self.apb.read(rm.stat_addr(channel, rm.ST_STATE))
            for offset in (rm.ST_NOISE, rm.ST_NEAR_FRAMES, rm.ST_NEAR_CLIPPED):
                await self.apb.read(rm.stat2_addr(channel, offset))

    # -------------------------------------------------------------------------
    # Detector outputs kept by the model
    # -------------------------------------------------------------------------
    def call_frames(self, channel):
        """Detector outputs of channel for each frame of its call."""
        return self.model.detector_log(channel)[self.first_frame.get(channel, 0):]


async def open_near(dut, quiet=300, ready=1.0):
    env = NearEnv(dut, cocotb.RANDOM_SEED)
    await env.start()
    env.monitor.ready_probability = ready
    await env.until(env.monitor.ticks[-1] + quiet)
    return env
