# =============================================================================
# test_top_build_decomp.py : regions that build their own lists, halo exchange
# =============================================================================

import time
from dataclasses import dataclass, field

import cocotb
import numpy as np

import vmd_env
from test_top_halo_decomp import check_export, device_records, device_trailer
from vmd_env import Grid
from vmd_model import halo, image, model, numeric, scenario

ATOMS       = 768
SEED        = 11
GLOBAL      = (4, 4, 4)
REACH       = 1
LIST_CUTOFF = 0.48
CUTOFF      = 0.45
RING_SIZE   = 64


# -----------------------------------------------------------------------------
# Regions as windows of one global grid
# -----------------------------------------------------------------------------
@dataclass
class Region:
    index: int
    layout: vmd_env.CellLayout
    home_count: int
    buffers: vmd_env.BuildBuffers = None
    export: int = 0
    first_store: int = 0
    identity: int = 0
    imports: dict = field(default_factory=dict)     # neighbor: index list of its export
    final_store: int = 0

    @property
    def count(self):
        return self.layout.count

    @property
    def halo_count(self):
        return self.count - self.home_count

    @property
    def owned(self):
        return self.layout.order[:self.home_count]


def split_regions(system, axis, size=GLOBAL, reach=REACH, parts=2):
    """Regions of the global grid cut along one axis, each a window with R halo cells on both sides.

    The window axis is open and the others periodic. Home cells are stored in
    x-fastest order and every halo cell after them, in one block. A window
    wider than the grid holds some global cells on both sides, each side with
    its own copy of their atoms.
    """
    n = size[axis]
    bounds = [round(k * n / parts) for k in range(parts + 1)]
    periodic = [True, True, True]
    periodic[axis] = False
    global_cells = vmd_env.cell_coords(system.frac, size)
    regions = []
    for index in range(parts):
        start, width = bounds[index], bounds[index + 1] - bounds[index]
        local_size = list(size)
        local_size[axis] = width + 2 * reach
        lo = [0, 0, 0]
        hi = [m - 1 for m in size]
        lo[axis] = reach
        hi[axis] = reach + width - 1
        grid = Grid(tuple(local_size), reach, tuple(periodic), tuple(lo), tuple(hi))
        members = []
        for cell in range(grid.cells):
            local = list(grid.coords(cell))
            local[axis] = (start - reach + local[axis]) % n
            members.append(np.flatnonzero(np.all(global_cells == local, axis=1)))
        home = [c for c in range(grid.cells) if grid.is_home(np.array(grid.coords(c)))]
        halo_cells = [c for c in range(grid.cells) if c not in home]
        layout = vmd_env.layout_from_members(system, grid, members, home + halo_cells)
        regions.append(Region(index, layout, int(sum(len(members[c]) for c in home))))
    return regions


def whole_box_store(system, nlist, table_set, cutoff2, build):
    """The model's STORE_FORCES of the whole box with a host list, on a model of its own."""
    memory = image.MemoryImage()
    alloc = image.Allocator()
    block = model.VmdModel(memory, build)
    ring = scenario.Ring(memory, alloc.alloc(RING_SIZE * image.DESC_BYTES), RING_SIZE)
    writes = [("RING_BASE_LO", ring.base & 0xFFFFFFFF), ("RING_BASE_HI", ring.base >> 32),
              ("RING_SIZE", RING_SIZE), ("CUTOFF2", cutoff2)] + scenario.box_register_writes(system)
    for name, value in writes:
        block.write(model.OFFSET[name], value)
    buffers = scenario.write_step_inputs(memory, alloc, system, table_set, [nlist], scenario.used_slots())
    tail, _ = ring.put(scenario.step_descriptors(buffers, system.count, system.ntypes))
    block.write(model.OFFSET["RING_TAIL"], tail)
    assert not block.err_cause, "whole box step stopped with cause %d" % block.err_cause
    return block.stores[-1]


# -----------------------------------------------------------------------------
# Decomposed step
# -----------------------------------------------------------------------------
def place_region(env, region, list_cutoff2):
    layout = region.layout
    capacity = vmd_env.capacity_bound(layout, list_cutoff2)
    region.buffers = vmd_env.write_build_inputs(env, layout, capacity)
    region.export = env.alloc.alloc(image.export_bytes(region.halo_count))
    env.ram.write(region.export, bytes([vmd_env.CANARY]) * image.export_bytes(region.halo_count))
    env.allow_writes(region.export, image.export_bytes(region.halo_count))
    region.first_store = env.alloc.alloc(scenario.store_size(region.count))
    env.prepare_store(region.first_store, region.count)
    region.identity = halo.write_index_list(env.memory, env.alloc, range(region.count))
    region.final_store = env.alloc.alloc(scenario.store_size(region.count))
    env.prepare_store(region.final_store, region.count)


def link_regions(env, regions):
    """Index lists that map each neighbor's exported halo records onto owned atoms."""
    for region in regions:
        local = {int(g): k for k, g in enumerate(region.owned)}
        for other in regions:
            if other is region or other.halo_count == 0:
                continue
            halo_atoms = other.layout.order[other.home_count:]
            words = [local[int(g)] for g in halo_atoms]
            region.imports[other.index] = (halo.write_index_list(env.memory, env.alloc, words), len(words))


async def run_batch(env, descs, timeout, label):
    exports = len(env.model.exports)
    cycles = await vmd_env.run_build(env, descs + [image.fence(True)], timeout)
    env.check_stores()
    for export in env.model.exports[exports:]:
        check_export(env, export)
    await env.check_registers(vmd_env.BUILD_REGISTERS)
    env.log.info("%s: %d cycles", label, cycles)


async def decomposed_build(env, axis, label, system=None, size=GLOBAL, reach=REACH, list_cutoff=LIST_CUTOFF,
                           cutoff=CUTOFF):
    """Every region builds its own list, runs it and exchanges halo forces; owned forces against the whole box."""
    wall = time.time()
    if system is None:
        system = vmd_env.water_system(ATOMS, SEED)
    cutoff2 = vmd_env.cutoff2_register(cutoff)
    list_cutoff2 = vmd_env.cutoff2_register(list_cutoff)
    table_set = vmd_env.build_tables(cutoff2)
    host = water_host_list(system, cutoff2)
    reference = whole_box_store(system, host, table_set, cutoff2, env.build)
    assert not reference.overflow.any()

    regions = split_regions(system, axis, size, reach)
    env.log.info("%s: regions of %s home and halo atoms", label, [(r.home_count, r.halo_count) for r in regions])
    await env.write_reg("CUTOFF2", cutoff2)
    await env.set_box(system.box_reg)
    step = scenario.write_step_inputs(env.memory, env.alloc, system, table_set, [], scenario.used_slots())
    for region in regions:
        place_region(env, region, list_cutoff2)
    link_regions(env, regions)
    loads = [image.load_table(slot, address) for slot, address in sorted(step.slots.items())]
    loads.append(image.load_types(step.types, system.ntypes))

    # each region: build, run, export its halo and store
    delta = vmd_env.filter_delta_nm(system, list_cutoff2)
    for region in regions:
        await vmd_env.set_grid(env, region.layout.grid, list_cutoff2)
        descs = loads + [image.load_atoms(region.buffers.atoms, region.count),
                         vmd_env.build_descriptor(region.buffers), vmd_env.run_built(),
                         image.export_forces(region.export, region.home_count, region.halo_count, clear=True),
                         image.store_forces(region.first_store, clear=True)]
        loads = []
        timeout = vmd_env.build_timeout(env, region.layout) + env.step_timeout(
            region.buffers.capacity, region.buffers.capacity // 16, region.count)
        await run_batch(env, descs, timeout, "%s, region %d build and run" % (label, region.index))
        vmd_env.check_list_memory(env, region.buffers)
        nlist = await vmd_env.read_built_list(env, region.buffers)
        pairs = vmd_env.check_pairs(region.layout, nlist, list_cutoff2, delta)
        env.log.info("%s, region %d: %d lists, %d pairs, %d float64 pairs", label, region.index, nlist.count,
                     nlist.npairs, pairs)

    # each region: restore its sums, import its neighbors' halo records and store
    for region in regions:
        descs = [image.load_atoms(region.buffers.atoms, region.count),
                 image.import_forces(region.first_store, region.identity, region.count)]
        for neighbor, (index_list, count) in sorted(region.imports.items()):
            descs.append(image.import_forces(regions[neighbor].export, index_list, count))
        descs.append(image.store_forces(region.final_store, clear=True))
        await run_batch(env, descs, 40000 + 64 * region.count, "%s, region %d imports" % (label, region.index))

    # owned forces, energy and virial against the whole box
    forces = np.zeros((system.count, 3), dtype=np.int64)
    owner_seen = np.zeros(system.count, dtype=np.int64)
    for region in regions:
        rows, overflow = device_records(env, region.final_store, region.count)
        assert not overflow.any(), "overflow bits in region %d" % region.index
        assert not rows[region.home_count:].any(), "halo rows of region %d not cleared" % region.index
        forces[region.owned] = rows[:region.home_count]
        owner_seen[region.owned] += 1
    assert np.all(owner_seen == 1), "home cells do not partition the atoms"
    wrong = np.flatnonzero(np.any(forces != reference.forces, axis=1))
    assert len(wrong) == 0, "owned forces differ from the whole box at %d atoms, first %s" % (
        len(wrong), wrong[:8].tolist())
    totals = [device_trailer(env, region.first_store, region.count) for region in regions]
    energy = numeric.wrap(sum(e for e, _ in totals), 64)
    virial = tuple(numeric.wrap(sum(v[k] for _, v in totals), 64) for k in range(6))
    assert energy == reference.energy, "region energies sum to %d, whole box %d" % (energy, reference.energy)
    assert virial == reference.virial, "region virials sum to %s, whole box %s" % (virial, reference.virial)
    await env.finish()
    env.log.info("%s: passed in %.1f s", label, time.time() - wall)


def water_host_list(system, cutoff2):
    """Host half list of the whole box a little past the force cutoff, with the topology's classes."""
    return vmd_env.water.half_list(system, vmd_env.cutoff_nm(cutoff2), skin=0.03)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def build_regions_along_x(dut):
    """Two regions split along x, each building its own list, give the forces of the whole box."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await decomposed_build(env, 0, "two regions along x")


@cocotb.test()
async def build_regions_along_y(dut):
    """Two regions split along y, each building its own list, give the forces of the whole box."""
    env = await vmd_env.make_env(dut, backpressure=0)
    await decomposed_build(env, 1, "two regions along y")
