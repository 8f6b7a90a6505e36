# =============================================================================
# test_top_build_decomp_large.py : regions building their own lists, large build
# =============================================================================

import os

import cocotb

import vmd_env
from test_top_build_decomp import decomposed_build
from test_top_build_full import FULL_ATOMS, FULL_CUTOFF, FULL_LIST_CUTOFF, FULL_REACH, FULL_SEED

# The 4,096-atom box in two regions runs only on request:
#   make test-one T=top_build_decomp_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"


async def full_box_regions(env, axis, label):
    """The 4,096-atom cube in two regions, whose windows with their duplicated cells pass the small build's store."""
    system = vmd_env.water_system(FULL_ATOMS, FULL_SEED)
    grid = vmd_env.grid_for(system, FULL_LIST_CUTOFF, FULL_REACH)
    await decomposed_build(env, axis, label, system, grid.size, FULL_REACH, FULL_LIST_CUTOFF, FULL_CUTOFF)


@cocotb.test()
async def build_regions_along_x_large(dut):
    """The reduced box in two regions along x on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await decomposed_build(env, 0, "two regions along x, large build")


@cocotb.test(skip=not FULL_BOX)
async def build_regions_full_box_x_large(dut):
    """The 4,096-atom cube split along x, each region building its own list, against the whole box."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await full_box_regions(env, 0, "two regions along x, full cube, large build")


@cocotb.test(skip=not FULL_BOX)
async def build_regions_full_box_y_large(dut):
    """The 4,096-atom cube split along y, each region building its own list, against the whole box."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await full_box_regions(env, 1, "two regions along y, full cube, large build")
