# =============================================================================
# test_top_triclinic_step.py : skewed water box steps on the small build
# =============================================================================

import os

import cocotb

import vmd_env
from vmd_model import scenario

# The full 4,096-atom boxes run only on request:
#   make test-one T=top_triclinic_step VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"
CI_ATOMS = scenario.SKEWED_REDUCED_ATOMS
CI_SEED = 11
FULL_SEED = 1


@cocotb.test()
async def triclinic_step_dodecahedron(dut):
    """The step test on a reduced rhombic dodecahedron of water."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await vmd_env.water_step(env, CI_ATOMS, CI_SEED, "reduced dodecahedron step", shape="dodecahedron")


@cocotb.test()
async def triclinic_step_octahedron(dut):
    """The step test on a reduced truncated octahedron of water."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await vmd_env.water_step(env, CI_ATOMS, CI_SEED, "reduced octahedron step", shape="octahedron")


@cocotb.test(skip=not FULL_BOX)
async def triclinic_full_box_dodecahedron(dut):
    """The step test on the 4,096-atom rhombic dodecahedron."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await vmd_env.water_step(env, 4096, FULL_SEED, "full dodecahedron step", shape="dodecahedron")


@cocotb.test(skip=not FULL_BOX)
async def triclinic_full_box_octahedron(dut):
    """The step test on the 4,096-atom truncated octahedron."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await vmd_env.water_step(env, 4096, FULL_SEED, "full octahedron step", shape="octahedron")
