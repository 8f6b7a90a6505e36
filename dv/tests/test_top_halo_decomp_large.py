# =============================================================================
# test_top_halo_decomp_large.py : halo exchange of water boxes, large build
# =============================================================================

import os

import cocotb

import vmd_env
from test_top_halo_decomp import FOUR_REGIONS, FULL_SEED, TWO_REGIONS, decomposed_step
from vmd_model import scenario

# The 4,096-atom boxes in four regions run only on request:
#   make test-one T=top_halo_decomp_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"
CI_ATOMS = scenario.SKEWED_REDUCED_ATOMS
CI_SEED = 11


@cocotb.test()
async def halo_decomp_two_regions_large(dut):
    """A reduced rhombic dodecahedron in two regions on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await decomposed_step(env, CI_ATOMS, CI_SEED, "dodecahedron", TWO_REGIONS,
                          "two regions, reduced dodecahedron, large build")


@cocotb.test(skip=not FULL_BOX)
async def halo_decomp_full_box_ortho_large(dut):
    """The 4,096-atom cube in four regions on the large build, and the whole box on the block."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await decomposed_step(env, 4096, FULL_SEED, "ortho", FOUR_REGIONS, "four regions, full cube, large build",
                          True)


@cocotb.test(skip=not FULL_BOX)
async def halo_decomp_full_box_dodecahedron_large(dut):
    """The 4,096-atom rhombic dodecahedron in four regions on the large build, and the whole box."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await decomposed_step(env, 4096, FULL_SEED, "dodecahedron", FOUR_REGIONS,
                          "four regions, full dodecahedron, large build", True)
