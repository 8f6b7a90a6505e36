# =============================================================================
# test_top_build_full_large.py : water box built on the large build
# =============================================================================

import os

import cocotb

import vmd_env
from test_top_build_full import full_box, reduced_box

# The 4,096-atom boxes run only on request:
#   make test-one T=top_build_full_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"


@cocotb.test()
async def build_rate_reduced_box_large(dut):
    """The reduced water box built and run on the large build, with its rate and utilization."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await reduced_box(env, "reduced box build, large build")


@cocotb.test(skip=not FULL_BOX)
async def build_full_box_ortho_large(dut):
    """The 4,096-atom cube on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await full_box(env, "ortho", "full cube build, large build")


@cocotb.test(skip=not FULL_BOX)
async def build_full_box_dodecahedron_large(dut):
    """The 4,096-atom rhombic dodecahedron on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await full_box(env, "dodecahedron", "full dodecahedron build, large build")

