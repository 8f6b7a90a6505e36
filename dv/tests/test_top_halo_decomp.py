# =============================================================================
# test_top_halo_decomp.py : water box split into regions with halo exchange
# =============================================================================

import os
import time

import cocotb
import numpy as np

import vmd_env
from vmd_model import halo, image, numeric, scenario

# The 4,096-atom boxes in four regions run only on request:
#   make test-one T=top_halo_decomp VMD_FULL_BOX=1 COCOTB_TEST_FILTER=full_box
FULL_BOX = os.environ.get("VMD_FULL_BOX") == "1"
CI_ATOMS = 768
CI_SEED = 11
FULL_SEED = 1
TWO_REGIONS = (2, 1, 1)
FOUR_REGIONS = (2, 2, 1)


# -----------------------------------------------------------------------------
# Buffers and checks
# -----------------------------------------------------------------------------
def prepare_outputs(env, plan):
    """Canaries in every store and export buffer, and their writes allowed."""
    for region, buffers in zip(plan.decomposition.regions, plan.buffers):
        env.prepare_store(buffers.first_store, region.count)
        env.prepare_store(buffers.final_store, region.count)
        for neighbor, address in buffers.exports.items():
            size = image.export_bytes(region.ranges[neighbor][1])
            env.ram.write(address, bytes([vmd_env.CANARY]) * size)
            env.allowed_writes.append((address, address + size))


def check_export(env, export):
    data = env.ram.read(export.address, export.count * image.RECORD_BYTES)
    forces, overflow, upper = image.parse_records(data, export.count)
    mismatch = np.flatnonzero(np.any(forces != export.forces, axis=1))
    assert len(mismatch) == 0, "export at 0x%x differs at %d records, first %s: got %s expected %s" % (
        export.address, len(mismatch), mismatch[:4].tolist(), forces[mismatch[:4]].tolist(),
        export.forces[mismatch[:4]].tolist())
    bad = np.flatnonzero(np.any((overflow != export.overflow) & export.overflow_known, axis=1))
    assert len(bad) == 0, "export overflow bits differ at records %s" % bad[:8].tolist()
    assert not np.any(upper), "export record bits 255:195 not zero"
    if export.count % 2:
        gap = env.ram.read(export.address + export.count * image.RECORD_BYTES, image.RECORD_BYTES)
        assert gap == bytes([vmd_env.CANARY]) * image.RECORD_BYTES, "strobe-low half of the last export beat written"


def batch_timeout(env, plan, descs):
    """Watchdog of a batch from its pairs, lists and beats."""
    npairs = sum(d.npairs for d in descs if d.opcode == image.OP_RUN_PAIRS)
    nlists = sum(d.count for d in descs if d.opcode == image.OP_RUN_PAIRS)
    beats = 300
    for desc in descs:
        if desc.opcode == image.OP_LOAD_ATOMS:
            beats += image.beats(desc.count * image.ATOM_BYTES)
        elif desc.opcode == image.OP_RUN_PAIRS:
            beats += image.beats(2 * (2 * desc.count + desc.npairs))
        elif desc.opcode in (image.OP_EXPORT_FORCES, image.OP_IMPORT_FORCES):
            beats += 2 * image.export_bytes(desc.count) // image.BEAT_BYTES
        elif desc.opcode == image.OP_STORE_FORCES:
            beats += env.cfg["capacity"] // 2
    return env.step_timeout(npairs, beats, nlists)


async def run_batch(env, plan, descs, label):
    """Descriptors and a FENCE, then every store and export against the model."""
    descs = descs + [image.fence(True)]
    exports_before = len(env.model.exports)
    start = env.cycle
    await env.submit(descs)
    assert env.model.err_cause == 0, "model stopped in %s" % label
    await env.wait_fence(batch_timeout(env, plan, descs))
    env.check_stores()
    for export in env.model.exports[exports_before:]:
        check_export(env, export)
    await env.check_registers()
    env.log.info("%s: %d descriptors, %d cycles", label, len(descs), env.cycle - start)


def device_records(env, address, count):
    forces, overflow, _ = image.parse_records(env.ram.read(address, count * image.RECORD_BYTES), count)
    return forces, overflow


def device_trailer(env, address, count):
    energy, virial, _ = image.parse_trailer(env.ram.read(image.store_layout(address, count)[1],
                                                         image.TRAILER_BYTES))
    return energy, virial


# -----------------------------------------------------------------------------
# Decomposed step
# -----------------------------------------------------------------------------
async def decomposed_step(env, atoms, seed, shape, grid, label, whole_on_block=False):
    """A water box run region by region on one block, checked against the whole box.

    Every region runs its pairs, exports and clears its halo ranges and stores
    its owned sums. Once every export is in memory, each region restores its
    stored sums by an import with the identity list, imports every neighbor's
    records and stores again.
    """
    wall = time.time()
    box, nlist, table_set = vmd_env.water_case(atoms, seed, None if shape == "ortho" else shape)
    decomposition = halo.decompose(box, nlist, grid)
    class_map = env.model.regs["CLASS_MAP"]
    reference = halo.whole_box_store(box, nlist, table_set, env.build, class_map)
    assert not reference.overflow.any(), "overflow in the whole box"
    env.log.info("%s: %d atoms, %d pairs, regions of %s atoms", label, box.count, nlist.npairs,
                 [(len(r.owned), r.count) for r in decomposition.regions])

    # the whole box on the block, against the model's reference
    if whole_on_block:
        await env.step(box, table_set, [nlist])
        store = env.model.stores[-1]
        assert np.array_equal(store.forces, reference.forces) and store.energy == reference.energy
        forces, _ = device_records(env, store.address, box.count)
        assert np.array_equal(forces, reference.forces), "whole box on the block differs from the model"

    await env.set_box(box.box_reg, env.box_tilt(box))
    plan = halo.write_plan(env.memory, env.alloc, decomposition, table_set, scenario.used_slots(class_map))
    prepare_outputs(env, plan)

    # pairs, exports and first stores
    loads = plan.load_descriptors()
    for index in range(len(decomposition.regions)):
        await run_batch(env, plan, loads + plan.first_pass(index), "%s, region %d pairs" % (label, index))
        loads = []

    # restores and imports
    for index in range(len(decomposition.regions)):
        await run_batch(env, plan, plan.second_pass(index), "%s, region %d imports" % (label, index))

    # owned forces from the block's final stores
    region_forces = []
    for region, buffers in zip(decomposition.regions, plan.buffers):
        forces, overflow = device_records(env, buffers.final_store, region.count)
        assert not overflow.any(), "overflow bits in region %d" % region.index
        assert not forces[len(region.owned):].any(), "halo rows of region %d not cleared" % region.index
        region_forces.append(forces)
    forces = halo.owned_forces(decomposition, region_forces)
    wrong = np.flatnonzero(np.any(forces != reference.forces, axis=1))
    assert len(wrong) == 0, "owned forces differ from the whole box at %d atoms, first %s" % (
        len(wrong), wrong[:8].tolist())

    # energy and virial of the regions add up to the whole box
    totals = [device_trailer(env, buffers.first_store, region.count)
              for region, buffers in zip(decomposition.regions, plan.buffers)]
    energy = numeric.wrap(sum(e for e, _ in totals), 64)
    virial = tuple(numeric.wrap(sum(v[k] for _, v in totals), 64) for k in range(6))
    assert energy == reference.energy, "region energies sum to %d, whole box %d" % (energy, reference.energy)
    assert virial == reference.virial, "region virials sum to %s, whole box %s" % (virial, reference.virial)
    for region, buffers in zip(decomposition.regions, plan.buffers):
        assert device_trailer(env, buffers.final_store, region.count) == (0, (0,) * 6)

    await env.finish()
    env.log.info("%s: passed in %.1f s", label, time.time() - wall)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def halo_decomp_two_regions(dut):
    """A reduced water box in two regions gives the forces, energy and virial of the whole box."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await decomposed_step(env, CI_ATOMS, CI_SEED, "ortho", TWO_REGIONS, "two regions, reduced box")


@cocotb.test(skip=not FULL_BOX)
async def halo_decomp_full_box_ortho(dut):
    """The 4,096-atom cube in four regions, and the whole box on the block."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await decomposed_step(env, 4096, FULL_SEED, "ortho", FOUR_REGIONS, "four regions, full cube", True)


@cocotb.test(skip=not FULL_BOX)
async def halo_decomp_full_box_dodecahedron(dut):
    """The 4,096-atom rhombic dodecahedron in four regions, and the whole box on the block."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await decomposed_step(env, 4096, FULL_SEED, "dodecahedron", FOUR_REGIONS, "four regions, full dodecahedron",
                          True)
