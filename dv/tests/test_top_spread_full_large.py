# =============================================================================
# test_top_spread_full_large.py : 4,096-atom spreads on the large build
# =============================================================================

import os

import cocotb

import vmd_env
from test_top_spread_full import FULL_ATOMS, FULL_SEED, full_box_spread_alone, water_spread

# The 4,096-atom box beside its run runs only on request:
#   make test-one T=top_spread_full_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"


@cocotb.test()
async def spread_alone_4096_atoms_large(dut):
    """The 4,096 atoms of the full box spread alone on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await full_box_spread_alone(env, "4,096 atoms spread alone, large build")


@cocotb.test(skip=not FULL_BOX)
async def spread_full_box_large(dut):
    """The 4,096-atom water box spread alone, beside its RUN_PAIRS and inside its whole step on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await water_spread(env, FULL_ATOMS, FULL_SEED, "full box spread, large build", step=True)
