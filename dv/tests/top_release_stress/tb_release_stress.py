# =============================================================================
# tb_release_stress.py
# Echo calls among urgent calls with random slot releases
# =============================================================================

import os

import cocotb

from release_env import open_stress_env

# Periods beyond the stress run that the calls without echo must cover
NOISE_EXTRA = 320


@cocotb.test()
async def test_release_stress(dut):
    periods = int(os.environ["STRESS_PERIODS"])
    env = await open_stress_env(dut, int(os.environ["ECHO_CALLS"]))
    await env.start_calls(periods + NOISE_EXTRA)
    await env.stress(periods)
    await env.finish()
