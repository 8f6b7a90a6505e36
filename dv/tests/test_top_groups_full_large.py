# =============================================================================
# test_top_groups_full_large.py : group sums on the large build
# =============================================================================

import os

import cocotb

import vmd_env
from test_top_groups import ATOMS, SEED, TIMED_PAIRS
from test_top_groups_full import FULL_ATOMS, FULL_SEED, groups_against_plain
from test_top_groups_store import store_groups_cycles

# The 4,096-atom box runs only on request:
#   make test-one T=top_groups_full_large VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"


@cocotb.test()
async def groups_reduced_box_large(dut):
    """Part of the reduced box with solute and random groups against the run without, and the read-out time of
    STORE_GROUPS, on the large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await env.check_reg("BUILD")
    await groups_against_plain(env, ATOMS, SEED, "reduced box, large build", pairs=2 * TIMED_PAIRS,
                               utilization_target=False)
    await store_groups_cycles(env, "STORE_GROUPS with clear, large build", clear=True, backpressure=0)
    await store_groups_cycles(env, "STORE_GROUPS without clear, large build", clear=False, backpressure=0)
    await env.finish()


@cocotb.test(skip=not FULL_BOX)
async def groups_full_box_large(dut):
    """The 4,096-atom water box with solute and with random groups against the same run without, large build."""
    env = await vmd_env.make_env(dut, "large", backpressure=0)
    await groups_against_plain(env, FULL_ATOMS, FULL_SEED, "full box, large build")
