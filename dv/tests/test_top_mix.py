# =============================================================================
# test_top_mix.py : random rings mixing every descriptor
# =============================================================================

import os
import random

import cocotb

import vmd_env
from ring_mix import MixRing, Phase, ring_seed
from vmd_model import image, scenario

# More seeds and longer rings run only on request:
#   make test-one T=top_mix VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX     = os.environ.get("VMD_FULL_BOX") == "1"
LENGTHS      = (14, 14, 14)
# Seed 101 runs first, as its first build after reset once met the packer's unknown words past a list
FULL_SEEDS   = tuple(range(101, 109))
FULL_LENGTHS = (24,) * 6
DIRECTED     = 7

# Cover points: the meeting points that the default seeds reach together, and the large build's seed
SMALL_ROWS = frozenset((
    "any_after_build", "build_after_any", "build_regs_running", "build_while_held", "export_after_adds",
    "export_clear_import", "exports_overlap", "groups_after_run", "groups_and_totals", "groups_twice",
    "import_repeats", "import_run_same_atom", "overlap_groups_one", "run_after_groups", "run_after_groups_clear",
    "run_after_import", "run_after_store_clear", "run_regs_in_flight", "run_spread_run", "runs_same_atom",
    "spread_after_load_build", "spread_after_spread", "spread_beside_groups", "spread_beside_halo",
    "spread_beside_run", "spread_grid_held", "spread_two_held", "store_after_run", "store_and_groups",
    "table_during_runs", "waits_for_spread",
))
LARGE_ROWS = frozenset((
    "export_after_adds", "export_clear_import", "groups_and_totals", "groups_twice", "import_repeats",
    "import_run_same_atom", "overlap_groups_one", "run_after_groups", "run_after_groups_clear", "run_after_import",
    "run_regs_in_flight", "run_spread_run", "runs_same_atom", "spread_after_load_build", "spread_after_spread",
    "spread_beside_groups", "spread_beside_halo", "store_and_groups", "table_during_runs", "waits_for_spread",
))
REACHED = set()


# -----------------------------------------------------------------------------
# Random rings
# -----------------------------------------------------------------------------
async def mixed_ring(dut, seed, lengths, **kwargs):
    seed = ring_seed(seed)
    env = await vmd_env.make_env(dut, seed=seed, backpressure=random.Random(seed).uniform(0.1, 0.3),
                                 grid_patterns=True)
    mix = MixRing(env, seed, **kwargs)
    await mix.start()
    for length in lengths:
        await mix.run_phase(mix.draw_phase(length))
    mix.cover.report(env.log, "seed %d" % seed)
    REACHED.update(mix.cover.reached())
    await mix.finish()
    return mix


@cocotb.test()
async def mix_seed_1(dut):
    """Three phases of every descriptor, seed 1."""
    await mixed_ring(dut, 1, LENGTHS)


@cocotb.test()
async def mix_seed_2(dut):
    """Three phases of every descriptor, seed 2."""
    await mixed_ring(dut, 2, LENGTHS)


@cocotb.test()
async def mix_seed_4(dut):
    """Three phases of every descriptor, seed 4."""
    await mixed_ring(dut, 4, LENGTHS)


# Seed 3 reaches no row that seeds 1, 2 and 4 leave out, so it runs with the longer seeds
@cocotb.test(skip=not FULL_BOX)
async def full_box_mix_seed_3(dut):
    """Three phases of every descriptor, seed 3."""
    await mixed_ring(dut, 3, LENGTHS)


@cocotb.test(skip=not FULL_BOX)
@cocotb.parametrize(seed=FULL_SEEDS)
async def mix_full_box(dut, seed):
    """Six longer phases of every descriptor for each of eight further seeds."""
    await mixed_ring(dut, seed, FULL_LENGTHS)


# -----------------------------------------------------------------------------
# Reduced cases
# -----------------------------------------------------------------------------
async def loaded_mix(dut):
    env = await vmd_env.make_env(dut, seed=DIRECTED, backpressure=0.1, grid_patterns=True)
    mix = MixRing(env, DIRECTED)
    await mix.start(64)
    return mix


def fixed_phase(name, items):
    return Phase(name, [], items, dict(backpressure=0.1, write_latency=(2, 40), ready="high"))


def host_run(mix, pairs, **flags):
    nlist = mix.host_slice(pairs)
    address, count, npairs = scenario.write_list(mix.env.memory, mix.env.alloc, nlist)
    return mix.item(image.run_pairs(address, count, npairs, **flags), "run")


def store_item(mix, clear):
    env = mix.env
    address = env.alloc.alloc(scenario.store_size(mix.state.count))
    env.prepare_store(address, mix.state.count)
    return mix.item(image.store_forces(address, clear), "store")


@cocotb.test()
async def energy_through_store_groups_after_a_clear(dut):
    """STORE_FORCES with clear, RUN_PAIRS with energy and virial, FENCE, STORE_GROUPS, FENCE, STORE_FORCES: the
    second trailer holds the energy and virial of the run, because STORE_GROUPS neither writes nor clears the
    totals."""
    mix = await loaded_mix(dut)
    env = mix.env
    items = [store_item(mix, True), host_run(mix, 400, energy=True, virial=True),
             mix.item(image.fence(False), "fence"),
             mix.item(image.store_groups(env.group_buffer(), False), "store_groups"),
             mix.item(image.fence(False), "fence"), store_item(mix, True), mix.item(image.fence(True), "fence")]
    await mix.run_phase(fixed_phase("cleared store, run, STORE_GROUPS, store", items))
    await mix.finish()


@cocotb.test()
async def meeting_points_of_the_seeds(dut):
    """The default seeds, run before this case in the same simulation, reach every meeting point listed."""
    missing = sorted(SMALL_ROWS - REACHED)
    assert not missing, "meeting points not reached by seeds 1, 2 and 4: %s" % ", ".join(missing)
