# =============================================================================
# test_top_spread_large.py : water box spread on the large build
# =============================================================================

import cocotb

import vmd_env
from test_top_spread_full import CI_ATOMS, CI_SEED, water_spread


@cocotb.test()
async def spread_reduced_box_large(dut):
    """The reduced water box spread alone and beside its RUN_PAIRS on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await water_spread(env, CI_ATOMS, CI_SEED, "reduced box spread, large build")
