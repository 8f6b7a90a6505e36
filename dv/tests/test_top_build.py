# =============================================================================
# test_top_build.py : BUILD_LIST directed cases against the model
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

import vmd_env
from vmd_env import Grid
from vmd_model import model

WATER_ATOMS = 768
SMALL_ATOMS = 384
WATER_SEED  = 11
SMALL_SEED  = 21


def small_layout(grid, atoms=SMALL_ATOMS, seed=SMALL_SEED):
    return vmd_env.bin_system(vmd_env.water_system(atoms, seed), grid)


def check_complete(env, step, layout, list_cutoff2):
    delta = vmd_env.filter_delta_nm(layout.system, list_cutoff2)
    pairs = vmd_env.check_pairs(layout, step.nlist, list_cutoff2, delta)
    env.log.info("complete: %d pairs within %.4f nm by float64 all listed, %d listed in all", pairs,
                 vmd_env.cutoff_nm(list_cutoff2) - delta, step.nlist.npairs)


async def built_against_host(env, layout, list_cutoff, cutoff, label):
    """BUILD_LIST and RUN_PAIRS built back to back, then RUN_PAIRS of the host list of the same atoms."""
    cutoff2 = vmd_env.cutoff2_register(cutoff)
    list_cutoff2 = vmd_env.cutoff2_register(list_cutoff)
    table_set = vmd_env.build_tables(cutoff2)
    await env.write_reg("CUTOFF2", cutoff2)
    step = await vmd_env.built_step(env, layout, list_cutoff2, table_set, label=label)
    check_complete(env, step, layout, list_cutoff2)
    assert step.store.forces.sum(axis=0).tolist() == [0, 0, 0], "forces of the built list do not sum to zero"
    assert not step.store.overflow.any()

    host = vmd_env.host_list(layout, cutoff2)
    await env.step(layout.system, table_set, [host])
    vmd_env.same_results(step.store, env.model.stores[-1], "%s, built list against host list" % label)
    await env.finish()


# -----------------------------------------------------------------------------
# Water boxes
# -----------------------------------------------------------------------------
@cocotb.test()
async def water_r2_built_then_run(dut):
    """Reduced water box, R = 2 on 5 periodic cells: the list, its completeness and the forces of the host list."""
    env = await vmd_env.make_env(dut)
    layout = vmd_env.bin_system(vmd_env.water_system(WATER_ATOMS, WATER_SEED), Grid((5, 5, 5), 2))
    await built_against_host(env, layout, 0.75, 0.6, "water box, R=2")


@cocotb.test()
async def water_r1_minimum_grid(dut):
    """R = 1 on the minimum grid of 3 cells, so that every row wraps in x."""
    env = await vmd_env.make_env(dut)
    layout = small_layout(Grid((3, 3, 3), 1))
    await built_against_host(env, layout, 0.5, 0.45, "water box, R=1, minimum grid")


# -----------------------------------------------------------------------------
# Grid shapes
# -----------------------------------------------------------------------------
@cocotb.test()
async def periodic_and_open_axes(dut):
    """Each axis open in turn, every axis open, and R = 2 with open axes below 2R + 1 cells."""
    env = await vmd_env.make_env(dut)
    list_cutoff2 = vmd_env.cutoff2_register(0.38)
    cases = [
        Grid((4, 4, 4), 1, (False, True, True)),
        Grid((4, 4, 4), 1, (True, False, True)),
        Grid((4, 4, 4), 1, (True, True, False)),
        Grid((4, 4, 4), 1, (False, False, False)),
        Grid((4, 4, 4), 2, (False, False, False)),
        Grid((4, 5, 4), 2, (False, True, False)),
    ]
    for grid in cases:
        layout = small_layout(grid)
        step = await vmd_env.built_step(env, layout, list_cutoff2, label="periodic %s R=%d" % (
            grid.periodic, grid.reach))
        check_complete(env, step, layout, list_cutoff2)
    await env.finish()


@cocotb.test()
async def empty_cells_and_empty_windows(dut):
    """A grid with many empty cells and two empty slabs, a window of empty cells and a window with lo > hi."""
    env = await vmd_env.make_env(dut)
    system = vmd_env.water_system(SMALL_ATOMS, SMALL_SEED)
    keep = np.flatnonzero((system.frac[:, 0].astype(np.int64) >> 30) != 1)
    sparse = vmd_env.remap_system(system, keep)
    list_cutoff2 = vmd_env.cutoff2_register(0.39)

    # cells x = 2 and 3 of 8 are empty, as are most others
    layout = vmd_env.bin_system(sparse, Grid((8, 8, 8), 2))
    assert np.count_nonzero(layout.table[:, 1] == 0) > layout.grid.cells // 3
    step = await vmd_env.built_step(env, layout, list_cutoff2, label="sparse grid")
    check_complete(env, step, layout, list_cutoff2)

    # home window of empty cells only: the walk visits them and lists nothing
    layout = vmd_env.bin_system(sparse, Grid((8, 8, 8), 2, lo=(2, 0, 0), hi=(3, 7, 7)))
    step = await vmd_env.built_step(env, layout, list_cutoff2, label="window of empty cells")
    assert step.nlist.count == 0

    # lo > hi on one axis: an empty window builds zero lists and holds a built list
    for axis in range(3):
        lo = [0, 0, 0]
        hi = [7, 7, 7]
        lo[axis], hi[axis] = 5, 4
        layout = vmd_env.bin_system(sparse, Grid((8, 8, 8), 2, lo=tuple(lo), hi=tuple(hi)))
        step = await vmd_env.built_step(env, layout, list_cutoff2, label="empty window on axis %d" % axis)
        assert step.nlist.count == 0
        assert (await env.reg("LOADED")) & vmd_env.LOADED_LIST, "no built list after an empty window"
    await env.finish()


@cocotb.test()
async def dense_cluster_long_lists(dut):
    """A cluster whose i atoms have more than 256 neighbors, built without exclusion rows."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed)
    box_reg = (int(2.0 / 2.0 ** -24),) * 3
    system = vmd_env.random_system(440, box_reg, rng)
    cluster = vmd_env.random_system(320, box_reg, rng, centre=(0.3, 0.5, 0.95), spread=0.08)
    frac = system.frac.copy()
    frac[:cluster.count] = cluster.frac
    system = replace(system, frac=frac)
    list_cutoff2 = vmd_env.cutoff2_register(0.6)
    layout = vmd_env.bin_system(system, Grid((3, 3, 3), 1))
    step = await vmd_env.built_step(env, layout, list_cutoff2, excl=False, label="dense cluster")
    longest = max(len(j) for _, j, _ in step.nlist.lists)
    split = step.nlist.count - len({i for i, _, _ in step.nlist.lists})
    assert longest == vmd_env.LIST_ENTRIES_MAX and split > 0, "no list reached 256 entries (longest %d)" % longest
    assert not np.any(step.nlist.flatten()[2]), "a class without exclusion rows"
    env.log.info("%d lists split at 256 entries", split)
    check_complete(env, step, layout, list_cutoff2)
    await env.finish()
