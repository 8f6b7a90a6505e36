# =============================================================================
# halo.py : force import walk and water box decomposition
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import image, scenario
from . import system as water

RING_SIZE = 64

# -----------------------------------------------------------------------------
# Import walk
# -----------------------------------------------------------------------------
CAUSE_INDEX       = 6
CAUSE_LIST_FORMAT = 7
CAUSE_AXI_READ    = 9

INDEX_ATOM_MASK = 0x3FFF
INDEX_FLAGS_LSB = 14
FORCE_MASK      = (1 << 48) - 1
FLAGS_MASK      = 0x7


def import_walk(index_words, records, atom_count, index_beat_errors=frozenset(), record_beat_errors=frozenset()):
    """Adds of an IMPORT_FORCES in position order, and the cause that stops it or None.

    A position fails on the first of: a failed index or record beat, index
    flags not zero, an index at or past atom_count. Nothing at or after the
    first failing position is added.
    """
    if len(records) < len(index_words):
        raise ValueError("fewer records than index words")
    adds = []
    for position, word in enumerate(index_words):
        if (position // image.INDEX_WORDS_PER_BEAT in index_beat_errors
                or position // image.RECORDS_PER_BEAT in record_beat_errors):
            return adds, CAUSE_AXI_READ
        word = int(word) & 0xFFFF
        if word >> INDEX_FLAGS_LSB:
            return adds, CAUSE_LIST_FORMAT
        atom = word & INDEX_ATOM_MASK
        if atom >= atom_count:
            return adds, CAUSE_INDEX
        fx, fy, fz, flags = records[position]
        adds.append((atom, (int(fx) & FORCE_MASK, int(fy) & FORCE_MASK, int(fz) & FORCE_MASK),
                     int(flags) & FLAGS_MASK))
    return adds, None


# -----------------------------------------------------------------------------
# Decomposition
# -----------------------------------------------------------------------------
@dataclass
class Region:
    index: int
    owned: np.ndarray                              # global atoms, local 0 on
    halo: dict = field(default_factory=dict)       # neighbor: global atoms it owns, in store order
    ranges: dict = field(default_factory=dict)     # neighbor: (first, count) of its halo atoms
    imports: dict = field(default_factory=dict)    # neighbor: local owned index of each record it exports here
    order: np.ndarray = None                       # global atom of every local index
    nlist: water.NeighborList = None               # pairs evaluated here, local numbering

    @property
    def count(self):
        return len(self.order)

    @property
    def neighbors(self):
        return sorted(self.halo)


@dataclass
class Decomposition:
    system: water.System
    nlist: water.NeighborList
    grid: tuple
    owner: np.ndarray                              # region of every global atom
    regions: list


def region_of(frac, grid):
    """Region of every atom: cells of equal fraction along the box vectors."""
    frac = np.asarray(frac, dtype=np.int64)
    cell = [(frac[:, axis] * grid[axis]) >> 32 for axis in range(3)]
    return (cell[0] * grid[1] + cell[1]) * grid[2] + cell[2]


def neighbor_pairs(system, nlist, cutoff_nm):
    """Both orders of every pair within the cutoff, and of every listed pair."""
    i, j = water.find_pairs(system, cutoff_nm)
    li, lj, _ = nlist.flatten()
    a = np.concatenate([i, j, li, lj])
    b = np.concatenate([j, i, lj, li])
    return a, b


def decompose(system, nlist, grid, cutoff_nm=0.8):
    """Regions of a box cut into grid[0] x grid[1] x grid[2] cells of fractions.

    Each pair of the whole-box list is evaluated on the region that owns its
    i atom, in the same orientation, so every force and energy term is the
    one of the whole box.
    """
    grid = tuple(grid)
    owner = region_of(system.frac, grid)
    count = int(np.prod(grid))
    a, b = neighbor_pairs(system, nlist, cutoff_nm)
    foreign = owner[a] != owner[b]
    a, b = a[foreign], b[foreign]

    regions = []
    for index in range(count):
        region = Region(index, np.flatnonzero(owner == index))
        near = np.unique(b[owner[a] == index])
        for neighbor in range(count):
            atoms = near[owner[near] == neighbor]
            if len(atoms):
                region.halo[neighbor] = atoms
        parts = [region.owned]
        first = len(region.owned)
        for neighbor in region.neighbors:
            region.ranges[neighbor] = (first, len(region.halo[neighbor]))
            parts.append(region.halo[neighbor])
            first += len(region.halo[neighbor])
        region.order = np.concatenate(parts)
        regions.append(region)

    # index lists that map a neighbor's exported records onto owned atoms
    for region in regions:
        local = {int(g): k for k, g in enumerate(region.owned)}
        for other in regions:
            if region.index in other.halo:
                region.imports[other.index] = np.array([local[int(g)] for g in other.halo[region.index]],
                                                       dtype=np.int64)

    # pairs, by the owner of i
    pair_i, pair_j, classes = nlist.flatten()
    for region in regions:
        local = np.full(system.count, -1, dtype=np.int64)
        local[region.order] = np.arange(region.count)
        mine = owner[pair_i] == region.index
        li, lj = local[pair_i[mine]], local[pair_j[mine]]
        if np.any(lj < 0):
            raise ValueError("a pair partner is missing from the halo of region %d" % region.index)
        region.nlist = water.group_pairs(li, lj, classes[mine])
    return Decomposition(system, nlist, grid, owner, regions)


def region_atoms(decomposition, region):
    """frac, types and charges of a region's atom store."""
    system = decomposition.system
    return system.frac[region.order], system.types[region.order], system.charges[region.order]


def region_groups(decomposition, region):
    return decomposition.system.group_array()[region.order]


# -----------------------------------------------------------------------------
# Memory layout and descriptors
# -----------------------------------------------------------------------------
@dataclass
class RegionBuffers:
    atoms: int = 0
    list: tuple = None                             # (address, count, npairs)
    exports: dict = field(default_factory=dict)    # neighbor: address of the records for it
    first_store: int = 0
    identity: int = 0
    imports: dict = field(default_factory=dict)    # neighbor: address of the index list
    final_store: int = 0
    group_store: int = 0


@dataclass
class HaloPlan:
    decomposition: Decomposition
    slots: dict
    types: int
    buffers: list

    def load_descriptors(self):
        system = self.decomposition.system
        descs = [image.load_table(slot, address) for slot, address in sorted(self.slots.items())]
        descs.append(image.load_types(self.types, system.ntypes))
        return descs

    def first_pass(self, index, energy=True, virial=True, groups=False):
        """Run a region's pairs, export and clear its halo ranges, store the rest; with groups also run with
        groups set and store the group sums with clear."""
        region = self.decomposition.regions[index]
        buffers = self.buffers[index]
        address, count, npairs = buffers.list
        descs = [image.load_atoms(buffers.atoms, region.count)]
        descs.append(image.run_pairs(address, count, npairs, energy, virial, groups))
        for neighbor in region.neighbors:
            first, size = region.ranges[neighbor]
            descs.append(image.export_forces(buffers.exports[neighbor], first, size, clear=True))
        descs.append(image.store_forces(buffers.first_store, clear=True))
        if groups:
            descs.append(image.store_groups(buffers.group_store, clear=True))
        return descs

    def second_pass(self, index):
        """Restore a region's stored sums, import every neighbor's records and store."""
        region = self.decomposition.regions[index]
        buffers = self.buffers[index]
        descs = [image.load_atoms(buffers.atoms, region.count)]
        descs.append(image.import_forces(buffers.first_store, buffers.identity, region.count))
        for neighbor in sorted(region.imports):
            exported = self.buffers[neighbor].exports[index]
            descs.append(image.import_forces(exported, buffers.imports[neighbor], len(region.imports[neighbor])))
        descs.append(image.store_forces(buffers.final_store, clear=True))
        return descs


def write_plan(memory, alloc, decomposition, table_set, slots):
    """Tables, types and every region's atoms, list, index lists and result buffers."""
    system = decomposition.system
    table_slots = {slot: scenario.write_slot(memory, alloc, table_set.segments(slot)) for slot in slots}
    types = scenario.write_types(memory, alloc, system.type_entries())
    all_buffers = []
    for region in decomposition.regions:
        buffers = RegionBuffers()
        frac, kinds, charges = region_atoms(decomposition, region)
        buffers.atoms = scenario.write_atoms(memory, alloc, frac, kinds, charges,
                                             region_groups(decomposition, region))
        buffers.list = scenario.write_list(memory, alloc, region.nlist)
        for neighbor in region.neighbors:
            buffers.exports[neighbor] = alloc.alloc(image.export_bytes(region.ranges[neighbor][1]))
        buffers.first_store = alloc.alloc(scenario.store_size(region.count))
        buffers.identity = write_index_list(memory, alloc, range(region.count))
        for neighbor, words in sorted(region.imports.items()):
            buffers.imports[neighbor] = write_index_list(memory, alloc, words)
        buffers.final_store = alloc.alloc(scenario.store_size(region.count))
        buffers.group_store = alloc.alloc(image.GROUP_BYTES)
        all_buffers.append(buffers)
    return HaloPlan(decomposition, table_slots, types, all_buffers)


def write_index_list(memory, alloc, words):
    data = image.index_image(list(words))
    address = alloc.alloc(len(data))
    memory.write(address, data)
    return address


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
def owned_forces(decomposition, region_forces):
    """Whole-box force array from every region's owned rows of its final store."""
    forces = np.zeros((decomposition.system.count, 3), dtype=np.int64)
    for region, rows in zip(decomposition.regions, region_forces):
        forces[region.owned] = rows[:len(region.owned)]
    return forces


def whole_box_store(box, nlist, table_set, build="small", class_map=scenario.DEFAULT_CLASS_MAP):
    """The model's STORE_FORCES of the whole box in one step on one block."""
    return whole_box_results(box, nlist, table_set, build, class_map)[0]


def whole_box_results(box, nlist, table_set, build="small", class_map=scenario.DEFAULT_CLASS_MAP, groups=False):
    """The model's STORE_FORCES of the whole box in one step on one block, and with groups its STORE_GROUPS."""
    # imported here because the model imports this module for the walk
    from . import model

    memory = image.MemoryImage()
    alloc = image.Allocator()
    block = model.VmdModel(memory, build)
    ring = scenario.Ring(memory, alloc.alloc(RING_SIZE * image.DESC_BYTES), RING_SIZE)
    writes = [("RING_BASE_LO", ring.base & 0xFFFFFFFF), ("RING_BASE_HI", ring.base >> 32),
              ("RING_SIZE", RING_SIZE), ("CLASS_MAP", class_map)] + scenario.box_register_writes(box)
    for name, value in writes:
        block.write(model.OFFSET[name], value)
    buffers = scenario.write_step_inputs(memory, alloc, box, table_set, [nlist], scenario.used_slots(class_map))
    group_store = alloc.alloc(image.GROUP_BYTES) if groups else None
    tail, _ = ring.put(scenario.step_descriptors(buffers, box.count, box.ntypes, groups=groups,
                                                 group_store=group_store))
    block.write(model.OFFSET["RING_TAIL"], tail)
    if block.err_cause:
        raise RuntimeError("whole box step stopped with cause %d" % block.err_cause)
    return block.stores[-1], (block.group_stores[-1] if groups else None)
