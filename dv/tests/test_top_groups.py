# =============================================================================
# test_top_groups.py : group sums of water boxes against the model
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

import vmd_env
from vmd_env import Grid
from vmd_model import image, model, numeric, scenario
from vmd_model import system as water

ATOMS         = 768
SEED          = 11
GROUP_SEED    = 111
SHORT_PAIRS   = 6000
TIMED_PAIRS   = 16000
FLOOR2_NEAR   = 1 << 20
BUILD_ATOMS   = 384
BUILD_SEED    = 21
BUILD_CUTOFF  = 0.45
BUILD_LIST    = 0.5


# -----------------------------------------------------------------------------
# Boxes, loads and steps
# -----------------------------------------------------------------------------
def group_case(kind, atoms=ATOMS, seed=SEED):
    """The water box with its groups: "solute", "random" or one group number for every atom."""
    box, nlist, table_set = vmd_env.water_case(atoms, seed)
    if kind == "solute":
        groups = water.solute_groups(box)
    elif kind == "random":
        groups = water.random_groups(box, np.random.default_rng(GROUP_SEED + seed))
    else:
        groups = np.full(box.count, kind, dtype=np.int64)
    return water.with_groups(box, groups), nlist, table_set


async def load_box(env, box, table_set):
    """Tables, types and atoms, then a FENCE; returns the step buffers."""
    buffers = await env.write_inputs(box, table_set, [])
    await env.set_box(box.box_reg, env.box_tilt(box))
    await env.submit(scenario.load_descriptors(buffers, box.count, box.ntypes) + [image.fence(True)])
    await env.wait_fence(40000 + 4 * box.count)
    return buffers


async def load_atoms(env, box, groups=None, spare=None):
    """LOAD_ATOMS of the box with other group bits, and ignored bits, and a FENCE."""
    address = scenario.write_atoms(env.memory, env.alloc, box.frac, box.types, box.charges,
                                   box.groups if groups is None else groups, spare)
    await env.submit([image.load_atoms(address, box.count), image.fence(True)])
    await env.wait_fence(20000 + 4 * box.count)


def run_desc(env, nlist, energy=True, virial=True, groups=True):
    address, count, npairs = scenario.write_list(env.memory, env.alloc, nlist)
    return image.run_pairs(address, count, npairs, energy, virial, groups)


def new_store(env, count):
    address = env.alloc.alloc(scenario.store_size(count))
    env.prepare_store(address, count)
    return address


def batch_timeout(env, descs, extra=0):
    runs = [d for d in descs if d.opcode == image.OP_RUN_PAIRS]
    npairs = sum(d.npairs for d in runs)
    nlists = sum(d.count for d in runs)
    beats = 300 + sum(image.beats(2 * (2 * d.count + d.npairs)) for d in runs)
    beats += env.cfg["capacity"] // 2 * sum(1 for d in descs if d.opcode == image.OP_STORE_FORCES)
    return env.step_timeout(npairs, beats, nlists) + extra


async def run_batch(env, descs, label):
    """Descriptors and a FENCE, every store and STORE_GROUPS checked; returns the sums of each STORE_GROUPS."""
    descs = descs + [image.fence(True)]
    groups_before = len(env.model.group_stores)
    start = env.cycle
    await env.submit(descs)
    assert env.model.err_cause == 0, "%s: model stopped with %s" % (label, model.CAUSE_NAMES[env.model.err_cause])
    await env.wait_fence(batch_timeout(env, descs))
    env.check_stores()
    await env.check_registers()
    env.log.info("%s: %d descriptors, %d cycles", label, len(descs), env.cycle - start)
    return [env.read_groups(result.address)[0] for result in env.model.group_stores[groups_before:]]


def last_check(env):
    """The last STORE_GROUPS checked, and whether stored trailers bounded its runs."""
    assert env.group_checks, "no STORE_GROUPS was checked"
    return env.group_checks[-1]


def used_pairs(sums):
    return [p for p in range(numeric.GROUP_PAIRS) if sums[2 * p] or sums[2 * p + 1]]


async def group_step(env, box, table_set, lists, label):
    """The whole step with groups on every run and STORE_GROUPS behind STORE_FORCES, checked against the model,
    the trailer and float64."""
    info = await env.step(box, table_set, lists, groups=True, store_groups=True)
    store = env.model.stores[-1]
    sums, _ = env.read_groups(info.group_store)
    result, bounded = last_check(env)
    assert bounded, "%s: the trailer does not bound the runs of the STORE_GROUPS" % label
    assert numeric.wrap(sum(sums), 64) == store.energy != 0
    nlist = water.NeighborList([entry for part in lists for entry in part.lists])
    vmd_env.group_float_check(box, nlist, table_set, sums, env.log, label, env.model.regs["FLOOR2"])
    env.log.info("%s: %d pairs in %d runs, %d cycles, group pairs with energy %s", label, nlist.npairs, len(lists),
                 info.cycles, used_pairs(sums))
    return store, sums, info


# -----------------------------------------------------------------------------
# Water box steps
# -----------------------------------------------------------------------------
@cocotb.test()
async def solute_groups_reduced_box(dut):
    """The reduced water box with chains in group 1, waters in group 2 and the rest in group 0."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = group_case("solute")
    store, sums, _ = await group_step(env, box, table_set, [nlist], "solute groups, reduced box")
    assert used_pairs(sums) == [0, 1, 2, 4, 5, 7]
    assert store.forces.sum(axis=0).tolist() == [0, 0, 0]
    vmd_env.float_check(box, nlist, table_set, store, env.log)
    await env.finish()


@cocotb.test()
async def random_groups_back_to_back_runs(dut):
    """Random groups, the list in four back-to-back runs with groups: utilization, gap and float64."""
    env = await vmd_env.make_env(dut, backpressure=0)
    box, nlist, table_set = group_case("random")
    parts = water.split_for_runs(water.shuffle_lists(nlist, np.random.default_rng(SEED)), 4)
    await env.write_reg("CNT_CTRL", 1)
    store, sums, _ = await group_step(env, box, table_set, parts, "random groups, four runs")
    counters = await env.read_counters()
    assert used_pairs(sums) == list(range(numeric.GROUP_PAIRS))
    assert counters["CNT_ISSUE"] == nlist.npairs
    vmd_env.check_targets(env, "random groups, four runs", counters)
    await env.finish()


@cocotb.test()
async def every_atom_in_one_group(dut):
    """Every atom in group 0, then 1, 2 and 3: only that group's own pair gets energy, the same each time."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = group_case(0)
    short = vmd_env.leading_lists(nlist, SHORT_PAIRS)
    await load_box(env, box, table_set)
    seen = set()
    for group in range(numeric.GROUPS):
        await load_atoms(env, box, np.full(box.count, group))
        group_store = env.group_buffer()
        sums, = await run_batch(env, [run_desc(env, short), image.store_forces(new_store(env, box.count)),
                                      image.store_groups(group_store)], "every atom in group %d" % group)
        p = numeric.group_pair(group, group)
        assert used_pairs(sums) == [p], "group %d: energy in group pairs %s" % (group, used_pairs(sums))
        assert last_check(env)[1]
        seen.add(sums[2 * p:2 * p + 2])
    assert len(seen) == 1, "the one group pair gets other sums for other groups: %s" % seen
    await env.finish()


@cocotb.test()
async def excluded_and_14_pairs_in_every_group_pair(dut):
    """Excluded and 1-4 pairs in every group pair, alone and with normal pairs, and a run of excluded pairs only."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = group_case("random")
    rng = np.random.default_rng(env.seed)
    marked = water.mark_scaled(nlist, rng, 400)
    i, j, c = marked.flatten()
    groups = box.group_array()
    pair = model.GROUP_PAIR_INDEX[groups[i], groups[j]]
    special = c != numeric.CLASS_NORMAL
    for p in range(numeric.GROUP_PAIRS):
        for cls in (numeric.CLASS_EXCLUDED, numeric.CLASS_SCALED14):
            count = np.count_nonzero((pair == p) & (c == cls))
            assert count >= 3, "group pair %d has %d pairs of class %d" % (p, count, cls)
    keep = special | (rng.random(len(i)) < 0.05)
    mixed = water.group_pairs(i[keep], j[keep], c[keep])
    excluded = water.group_pairs(i[c == numeric.CLASS_EXCLUDED], j[c == numeric.CLASS_EXCLUDED],
                                 c[c == numeric.CLASS_EXCLUDED])
    await load_box(env, box, table_set)

    mixed_sums, excluded_sums = await run_batch(env, [
        run_desc(env, mixed), image.store_forces(new_store(env, box.count)), image.store_groups(env.group_buffer()),
        run_desc(env, excluded), image.store_forces(new_store(env, box.count)),
        image.store_groups(env.group_buffer())], "excluded and 1-4 pairs")
    assert used_pairs(mixed_sums) == list(range(numeric.GROUP_PAIRS))
    assert all(excluded_sums[2 * p] == 0 and excluded_sums[2 * p + 1] != 0 for p in range(numeric.GROUP_PAIRS)), (
        "excluded pairs must add to the Coulomb sums only")
    vmd_env.group_float_check(box, mixed, table_set, mixed_sums, env.log, "excluded and 1-4 pairs")
    await env.finish()


@cocotb.test()
async def group_bits_in_runs_without_groups(dut):
    """Group bits and ignored bits set in the records: a run without groups gives the results of plain records
    and leaves the sums zero; a run with groups after it reads the bits."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = group_case("random")
    short = vmd_env.leading_lists(nlist, SHORT_PAIRS)
    plain = water.with_groups(box, np.zeros(box.count, dtype=np.int64))
    await load_box(env, plain, table_set)
    run = run_desc(env, short, groups=False)
    first = new_store(env, box.count)
    await run_batch(env, [run, image.store_forces(first)], "plain records")
    reference = env.model.stores[-1]

    rng = np.random.default_rng(env.seed)
    await load_atoms(env, box, spare=rng.integers(0, 256, size=box.count))
    zeros, = await run_batch(env, [run, image.store_forces(new_store(env, box.count)),
                                   image.store_groups(env.group_buffer(), clear=False)], "group bits, no groups")
    vmd_env.same_results(reference, env.model.stores[-1], "group and ignored bits in a run without groups")
    assert zeros == (0,) * 20

    sums, = await run_batch(env, [run_desc(env, short), image.store_forces(new_store(env, box.count)),
                                  image.store_groups(env.group_buffer())], "group bits, groups")
    assert used_pairs(sums) == list(range(numeric.GROUP_PAIRS))
    vmd_env.same_results(reference, env.model.stores[-1], "the same records with groups")
    await env.finish()


@cocotb.test()
async def near_coincident_pairs_at_the_floor(dut):
    """Pairs 1 to 4 units apart and a self pair, clamped at the table floor, in four group pairs, with groups."""
    env = await vmd_env.make_env(dut)
    box, nlist, table_set = group_case("random")
    atoms = [40, 41, 42, 43, 44]
    frac = box.frac.copy()
    for k, atom in enumerate(atoms[1:]):
        frac[atom] = frac[atoms[0]] + np.array([k + 1, 2 * k, 0], dtype=np.uint32)
    groups = box.group_array().copy()
    groups[atoms] = [0, 1, 2, 3, 1]
    near = water.with_groups(replace(box, frac=frac), groups)
    directed = water.NeighborList([(atoms[0], np.array(atoms), np.array([0, 0, 1, 2, 0])),
                                   (atoms[3], np.array(atoms[:3]), np.array([2, 0, 1]))])
    await env.write_reg("FLOOR2", FLOOR2_NEAR)
    store, sums, _ = await group_step(env, near, table_set, [directed, vmd_env.leading_lists(nlist, 2000)],
                                      "near-coincident pairs")
    assert env.model.flags & model.FLAG_CLAMP and env.model.runs[-2].clamp
    await env.write_reg("FLOOR2", 0)
    await env.finish()


# -----------------------------------------------------------------------------
# Built list
# -----------------------------------------------------------------------------
@cocotb.test()
async def built_list_with_groups(dut):
    """BUILD_LIST and a RUN_PAIRS of the built list with groups give the sums of the host list's run."""
    env = await vmd_env.make_env(dut)
    system = vmd_env.water_system(BUILD_ATOMS, BUILD_SEED)
    system = water.with_groups(system, water.random_groups(system, np.random.default_rng(GROUP_SEED)))
    layout = vmd_env.bin_system(system, Grid((3, 3, 3), 1))
    cutoff2 = vmd_env.cutoff2_register(BUILD_CUTOFF)
    list_cutoff2 = vmd_env.cutoff2_register(BUILD_LIST)
    table_set = vmd_env.build_tables(cutoff2)
    await env.write_reg("CUTOFF2", cutoff2)
    buffers = vmd_env.write_build_inputs(env, layout, vmd_env.capacity_bound(layout, list_cutoff2), True, None,
                                         table_set)
    await env.set_box(layout.system.box_reg)
    await vmd_env.set_grid(env, layout.grid, list_cutoff2)
    group_store = env.group_buffer()
    descs = scenario.load_descriptors(buffers.step, layout.count, layout.system.ntypes)
    descs += [vmd_env.build_descriptor(buffers), vmd_env.run_built(groups=True),
              image.store_forces(buffers.step.store), image.store_groups(group_store), image.fence(True)]
    cycles = await vmd_env.run_build(env, descs, vmd_env.build_timeout(env, layout) + 100000)
    vmd_env.check_list_memory(env, buffers)
    env.check_stores()
    built = env.model.stores[-1]
    built_sums, _ = env.read_groups(group_store)
    assert last_check(env)[1] and used_pairs(built_sums) == list(range(numeric.GROUP_PAIRS))

    host = vmd_env.host_list(layout, cutoff2)
    info = await env.step(layout.system, table_set, [host], groups=True, store_groups=True)
    host_sums, _ = env.read_groups(info.group_store)
    vmd_env.same_results(built, env.model.stores[-1], "built list against host list")
    assert built_sums == host_sums, "the built list's run gives other group sums than the host list's"
    env.log.info("built list with groups: %d cycles, host list %d pairs", cycles, host.npairs)
    await env.finish()
