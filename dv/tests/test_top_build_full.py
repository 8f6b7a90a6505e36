# =============================================================================
# test_top_build_full.py : water box built on the block, rate and runs
# =============================================================================

import os
import time

import cocotb

import vmd_env
from vmd_env import Grid
from vmd_model import image, scenario

# The 4,096-atom boxes run only on request:
#   make test-one T=top_build_full VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX         = os.environ.get("VMD_FULL_BOX") == "1"
CI_ATOMS         = 768
CI_SEED          = 11
CI_LIST_CUTOFF   = 0.48
CI_CUTOFF        = 0.45
FULL_ATOMS       = 4096
FULL_SEED        = 1
FULL_LIST_CUTOFF = 0.9
FULL_CUTOFF      = 0.8
FULL_REACH       = 2


async def measured_build(env, system, grid, list_cutoff, cutoff, label, full=False):
    """BUILD_LIST with its rate, RUN_PAIRS of the built list with its utilization, then the host list.

    The rate and utilization targets, and the accuracy against float64, apply
    to the full box only, so a reduced box prints its figures without them.

    The build rate is the fraction of filter lane slots that carry a
    candidate: the model's candidate count of the build divided by NUM_BANKS
    times the build's cycles. The cycles are counted on m_axi from the
    handshake of the first read address into the cell table to the handshake
    of the last write data beat into the list region, both included, so the
    cell table's read latency and the list's last writes are part of it and
    the final write response is not.
    """
    wall = time.time()
    layout = vmd_env.bin_system(system, grid)
    cutoff2 = vmd_env.cutoff2_register(cutoff)
    list_cutoff2 = vmd_env.cutoff2_register(list_cutoff)
    table_set = vmd_env.build_tables(cutoff2)
    await env.write_reg("CUTOFF2", cutoff2)
    capacity = vmd_env.capacity_bound(layout, list_cutoff2)
    buffers = vmd_env.write_build_inputs(env, layout, capacity, table_set=table_set)
    await env.set_box(system.box_reg, env.box_tilt(system))
    await vmd_env.set_grid(env, grid, list_cutoff2)

    # build alone, watched at the ports
    marks = vmd_env.BuildMarks()
    table_bytes = vmd_env.CELL_BYTES * grid.cells
    monitor = cocotb.start_soon(vmd_env.watch_build(env, buffers.cells, table_bytes, buffers.list,
                                                    buffers.list + 2 * capacity, marks))
    descs = scenario.load_descriptors(buffers.step, system.count, system.ntypes)
    descs += [vmd_env.build_descriptor(buffers), image.fence(True)]
    cycles = await vmd_env.run_build(env, descs, vmd_env.build_timeout(env, layout))
    monitor.cancel()
    vmd_env.check_list_memory(env, buffers)
    await env.check_registers(vmd_env.BUILD_REGISTERS)
    nlist = await vmd_env.read_built_list(env, buffers)
    delta = vmd_env.filter_delta_nm(layout.system, list_cutoff2)
    pairs = vmd_env.check_pairs(layout, nlist, list_cutoff2, delta)
    env.log.info("%s: %d atoms, grid %s R=%d, %d lists, %d pairs (%d within the list cutoff less delta), "
                 "%d cycles with the loads", label, system.count, grid.size, grid.reach, nlist.count, nlist.npairs,
                 pairs, cycles)
    vmd_env.check_build_rate(env, label, vmd_env.candidate_count(env, buffers), marks, full)

    # the built list alone, with the counters
    await env.write_reg("CNT_CTRL", 1)
    descs = [vmd_env.run_built(), image.store_forces(buffers.step.store), image.fence(True)]
    await vmd_env.run_build(env, descs, env.step_timeout(nlist.npairs, nlist.npairs // 16, nlist.count))
    counters = await env.read_counters()
    stores = env.check_stores()
    assert len(stores) == 1
    built = stores[0]
    assert counters["CNT_ISSUE"] == nlist.npairs, "CNT_ISSUE %d for %d pairs" % (counters["CNT_ISSUE"],
                                                                                 nlist.npairs)
    unapplied = {"gap": vmd_env.SINGLE_RUN}
    if not full:
        unapplied["utilization"] = "the target is stated for the 4,096-atom box"
    vmd_env.check_targets(env, "%s, built list" % label, counters, unapplied)
    assert built.forces.sum(axis=0).tolist() == [0, 0, 0], "forces of the built list do not sum to zero"
    assert not built.overflow.any()
    if full:
        vmd_env.float_check(layout.system, nlist, table_set, built, env.log)

    # the host list of the same atoms
    await env.step(layout.system, table_set, [vmd_env.host_list(layout, cutoff2)])
    vmd_env.same_results(built, env.model.stores[-1], "%s, built list against host list" % label)
    await env.check_registers(vmd_env.BUILD_REGISTERS)
    await env.finish()
    env.log.info("%s: passed in %.1f s", label, time.time() - wall)


async def reduced_box(env, label):
    system = vmd_env.water_system(CI_ATOMS, CI_SEED)
    await measured_build(env, system, Grid((4, 4, 4), 1), CI_LIST_CUTOFF, CI_CUTOFF, label)


async def full_box(env, shape, label):
    system = vmd_env.water_system(FULL_ATOMS, FULL_SEED, shape)
    assert system.within_limits(FULL_LIST_CUTOFF, vmd_env.cutoff2_register(FULL_LIST_CUTOFF))
    grid = vmd_env.grid_for(system, FULL_LIST_CUTOFF, FULL_REACH)
    await measured_build(env, system, grid, FULL_LIST_CUTOFF, FULL_CUTOFF, label, full=True)


@cocotb.test()
async def build_rate_reduced_box(dut):
    """The reduced water box built and run with its rate and utilization, and against the host list."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await reduced_box(env, "reduced box build")


@cocotb.test(skip=not FULL_BOX)
async def build_full_box_ortho(dut):
    """The 4,096-atom cube, R = 2 at a 0.9 nm list cutoff."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await full_box(env, "ortho", "full cube build")


@cocotb.test(skip=not FULL_BOX)
async def build_full_box_dodecahedron(dut):
    """The 4,096-atom rhombic dodecahedron, R = 2 at a 0.9 nm list cutoff."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await full_box(env, "dodecahedron", "full dodecahedron build")

