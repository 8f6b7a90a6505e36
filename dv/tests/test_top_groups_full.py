# =============================================================================
# test_top_groups_full.py : group sums of the 4,096-atom water box
# =============================================================================

import os
import time
from dataclasses import dataclass

import cocotb
import numpy as np

import vmd_env
from test_top_groups import (ATOMS, SEED, TIMED_PAIRS, batch_timeout, last_check, load_atoms, load_box, new_store,
                             used_pairs)
from vmd_model import image, numeric, scenario
from vmd_model import system as water

# The 4,096-atom box runs only on request:
#   make test-one T=top_groups_full VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX   = os.environ.get("VMD_FULL_BOX") == "1"
FULL_ATOMS = 4096
FULL_SEED  = 1
GROUP_SEED = 29
RING_SEED  = 613
BATCH      = 4


# -----------------------------------------------------------------------------
# Timed runs
# -----------------------------------------------------------------------------
@dataclass
class TimedRun:
    cycles: int
    counters: dict
    store: object
    sums: tuple


class TimedBuffers:
    """One list, store and group store for every timed batch, so that all batches make the same bursts."""

    def __init__(self, env, box, nlist):
        self.box = box
        self.nlist = nlist
        self.listed = scenario.write_list(env.memory, env.alloc, nlist)
        self.store = new_store(env, box.count)
        self.group_store = env.group_buffer()


async def align_ring(env, batch):
    """FENCE descriptors until the ring tail is a multiple of the batch size, so that timed batches share their
    place in the descriptor beats and never wrap."""
    pad = -env.ring.tail % batch
    if pad:
        await env.submit([image.fence(False)] * (pad - 1) + [image.fence(True)])
        await env.wait_fence(4000)


async def timed_run(env, buffers, groups):
    """RUN_PAIRS, STORE_FORCES, STORE_GROUPS and FENCE at fixed memory timing: the cycles from the doorbell to
    the FENCE interrupt, the counters, the store and the sums read back."""
    await align_ring(env, BATCH)
    env.prepare_store(buffers.store, buffers.box.count)
    env.ram.write(buffers.group_store, bytes([vmd_env.CANARY]) * image.GROUP_BYTES)
    descs = [image.run_pairs(*buffers.listed, groups=groups), image.store_forces(buffers.store),
             image.store_groups(buffers.group_store), image.fence(True)]
    cycles = await vmd_env.timed_ring(env, descs, batch_timeout(env, descs), RING_SEED)
    counters = await env.read_counters()
    env.check_stores()
    return TimedRun(cycles, counters, env.model.stores[-1], env.read_groups(buffers.group_store)[0])


def same_timing(plain, grouped, label):
    """Results, counters and cycles of a run with groups equal to those of the same run without."""
    vmd_env.same_results(plain.store, grouped.store, label)
    for name in ("CNT_RUN", "CNT_ISSUE", "CNT_STALL_BANK", "CNT_STALL_EMPTY", "CNT_STALL_CREDIT", "CNT_GAP_MAX"):
        assert plain.counters[name] == grouped.counters[name], "%s: %s %d without groups, %d with them" % (
            label, name, plain.counters[name], grouped.counters[name])
    assert plain.cycles == grouped.cycles, "%s: %d cycles without groups, %d with them" % (label, plain.cycles,
                                                                                           grouped.cycles)


# -----------------------------------------------------------------------------
# Runs with and without groups
# -----------------------------------------------------------------------------
async def groups_against_plain(env, atoms, seed, label, pairs=None, utilization_target=True):
    """The run without groups, then with the solute groups and with random groups, at the same memory timing.

    Each run with groups must give the forces, energy, virial, counters and
    cycles of the run without and group sums within the float64 target, and
    with utilization_target meet the utilization and gap targets, which are
    stated for the whole 4,096-atom box. Returns the utilization of each.
    """
    wall = time.time()
    box, nlist, table_set = vmd_env.water_case(atoms, seed)
    if pairs is not None:
        nlist = vmd_env.leading_lists(nlist, pairs)
    kinds = [("solute", water.solute_groups(box)),
             ("random", water.random_groups(box, np.random.default_rng(GROUP_SEED)))]
    plain_box = water.with_groups(box, np.zeros(box.count, dtype=np.int64))
    await load_box(env, plain_box, table_set)
    buffers = TimedBuffers(env, plain_box, nlist)
    plain = await timed_run(env, buffers, False)
    assert plain.sums == (0,) * numeric.GROUP_SUMS
    if pairs is None:
        vmd_env.float_check(box, nlist, table_set, plain.store, env.log)
    env.log.info("%s without groups: %d pairs, %d cycles", label, nlist.npairs, plain.cycles)

    utilizations = {}
    for kind, groups in kinds:
        grouped_box = water.with_groups(box, groups)
        await load_atoms(env, grouped_box)
        grouped = await timed_run(env, buffers, True)
        name = "%s, %s groups" % (label, kind)
        assert last_check(env)[1], "%s: the trailer does not bound the run" % name
        same_timing(plain, grouped, name)
        assert grouped.counters["CNT_ISSUE"] == nlist.npairs
        if utilization_target:
            utilization = vmd_env.check_targets(env, name, grouped.counters)
        else:
            utilization = vmd_env.check_targets(env, name, grouped.counters, {
                "utilization": "part of a list, and the target is stated for a whole run",
                "gap": vmd_env.SINGLE_RUN})
        vmd_env.group_float_check(grouped_box, nlist, table_set, grouped.sums, env.log, name)
        env.log.info("%s: %d cycles, the same as without groups, group pairs %s", name, grouped.cycles,
                     used_pairs(grouped.sums))
        utilizations[kind] = utilization
    await env.check_registers()
    await env.finish()
    env.log.info("%s: passed in %.1f s", label, time.time() - wall)
    return utilizations


@cocotb.test()
async def groups_reduced_box(dut):
    """Part of the reduced box with solute and with random groups against the same run without groups."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await groups_against_plain(env, ATOMS, SEED, "reduced box", pairs=TIMED_PAIRS, utilization_target=False)


@cocotb.test(skip=not FULL_BOX)
async def groups_full_box(dut):
    """The 4,096-atom water box with solute and with random groups against the same run without groups."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await groups_against_plain(env, FULL_ATOMS, FULL_SEED, "full box")
