# =============================================================================
# test_top_triclinic_large.py : skewed water boxes on the large build
# =============================================================================

import os

import cocotb

import vmd_env
from vmd_model import scenario

# The full 4,096-atom boxes run only on request:
#   make test-one T=top_triclinic_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"
CI_ATOMS = scenario.SKEWED_REDUCED_ATOMS
CI_SEED = 11
FULL_SEED = 1


@cocotb.test()
async def triclinic_step_dodecahedron_large(dut):
    """The step test on the large build with a reduced rhombic dodecahedron."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await vmd_env.water_step(env, CI_ATOMS, CI_SEED, "reduced dodecahedron step, large build",
                             shape="dodecahedron")


@cocotb.test(skip=not FULL_BOX)
async def triclinic_full_box_dodecahedron_large(dut):
    """The step test on the large build with the 4,096-atom rhombic dodecahedron."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await vmd_env.water_step(env, 4096, FULL_SEED, "full dodecahedron step, large build", shape="dodecahedron")


@cocotb.test(skip=not FULL_BOX)
async def triclinic_full_box_octahedron_large(dut):
    """The step test on the large build with the 4,096-atom truncated octahedron."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await vmd_env.water_step(env, 4096, FULL_SEED, "full octahedron step, large build", shape="octahedron")
