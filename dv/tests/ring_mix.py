# =============================================================================
# ring_mix.py : random rings mixing every descriptor
# =============================================================================
#
# Stable interface for cases that add faults on top of these rings:
#
#   mix = MixRing(env, seed)              memory images, tables and atom sets
#   await mix.start()                      ring, box and first loads, checked
#   phase = mix.draw_phase(length)         Phase of setup writes and items
#   await mix.run_phase(phase)             setup, hand-over, settle, check
#
# Phase.items hold the descriptors in ring order (Item.desc) and register
# changes between them (Item.writes, written once every earlier descriptor
# has been taken and every earlier run has started). Every callable in
# mix.hooks is awaited as hook(mix, phase, position) before each doorbell,
# position being the index in phase.items of the first item handed over
# next; a hook may inject errors, abort or reset there, and Phase.fault is
# free for its own notes. Hand-over stops once the model has stopped.
# Phase.check(mix) compares the phase with the model, and Phase.marks holds
# the lengths of the model's record lists when the phase began, and
# mix.cover counts the meeting points reached.

import logging
import os
import random
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np
from cocotb.triggers import ClockCycles

import vmd_env
from test_top_halo import check_export
from vmd_env import Grid
from vmd_model import build as builder
from vmd_model import image, model, numeric, scenario, spread
from vmd_model import system as water

ATOMS         = 384
WATER_SEED    = 61
SHAPES        = ("ortho", "dodecahedron", "octahedron")
RUNS_MASK     = 0x30
RUNS_SHIFT    = 4
POLL_CYCLES   = 48
FLOOR2_MAX    = 1 << 18
HOST_CUTOFF   = 0.6
HOST_SKIN     = 0.03
CUTOFF2_SHORT = 9437184                  # 0.75 nm, in the table octaves of the default
CLASS_WEIGHTS = (0.8, 0.1, 0.1)
RECORD_RANGE  = 1 << 40
BIG_CAPACITY  = 1 << 20

# Run register sets: cutoff, floor cap and class map
REGISTER_SETS = (
    (scenario.DEFAULT_CUTOFF2, 0, scenario.DEFAULT_CLASS_MAP),
    (CUTOFF2_SHORT, FLOOR2_MAX, 0x005F7014),
    (scenario.DEFAULT_CUTOFF2, FLOOR2_MAX, 0x00003015),
    (scenario.DEFAULT_CUTOFF2, 0, 0x00DFB095),
)

# Grids of the build registers, each with its own store order of the atoms
GRIDS = (
    Grid((5, 5, 5), 2),
    Grid((3, 3, 3), 1),
    Grid((4, 6, 4), 1, (False, True, False)),
)

# Charge grids drawn for SPREAD_GRID
SPREAD_SIZES = ((32, 32, 32), (8, 8, 8), (8, 512, 16), (100, 9, 37), (512, 512, 512), (24, 40, 64))

# Short runs of kinds drawn in place of a single descriptor, each one or more
# meeting points in a row
MOTIFS = (
    ("run", "spread", "run"),
    ("spread", "spread", "spread"),
    ("spread", "load_atoms", "spread"),
    ("export", "import", "run", "export"),
    ("export", "export"),
    ("run", "store_groups", "run"),
    ("store_groups", "store_groups"),
    ("build", "spread", "run_built"),
    ("load_atoms", "run_built"),
    ("run", "load_table", "run"),
    ("run", "load_types", "run"),
    ("run", "registers", "run"),
    ("spread", "spread_grid", "spread"),
    ("import", "run", "run"),
    ("store", "run"),
    ("run", "run_registers", "run"),
    ("spread_wide", "run", "run"),
    ("spread_wide", "store_groups"),
    ("spread_wide", "export", "store"),
)
MOTIF_SHARE = 0.35

# Descriptor draw weights
WEIGHTS = {
    "run":          22,
    "run_built":     8,
    "store":         8,
    "export":        8,
    "import":        7,
    "build":         6,
    "spread":       10,
    "store_groups":  7,
    "fence":         7,
    "load_table":    4,
    "load_types":    3,
    "load_atoms":    4,
    "registers":     6,
}


# -----------------------------------------------------------------------------
# Phase
# -----------------------------------------------------------------------------
@dataclass
class Region:
    low: int
    high: int
    kind: str                            # list, store, export, groups, built, cells, rows, records, index, atoms
    item: int                            # index in phase.items, -1 for shared inputs


@dataclass
class Item:
    desc: image.Descriptor = None
    writes: list = None                  # (register, value) pairs
    label: str = ""
    regions: list = field(default_factory=list)
    build: object = None                 # vmd_env.BuildBuffers of a BUILD_LIST
    context: dict = field(default_factory=dict)


@dataclass
class Marks:
    stores: int
    exports: int
    imports: int
    builds: int
    spreads: int
    groups: int
    runs: int
    transfers: int
    reads: int
    writes: int
    cycle: int


@dataclass
class Phase:
    name: str
    setup: list                          # (register, value) written at idle
    items: list
    channel: dict = field(default_factory=dict)
    marks: Marks = None
    placed: list = field(default_factory=list)
    handed: int = 0                      # items handed over
    end_cycle: int = 0
    fault: object = None                 # free for the fault cases

    @property
    def descriptors(self):
        return [item.desc for item in self.items if item.desc is not None]

    async def check(self, mix):
        await mix.check_phase(self)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
@dataclass
class AtomSet:
    shape: str
    grid: Grid
    layout: vmd_env.CellLayout
    images: list                         # atom record addresses, one per group variant
    groups: list                         # group bits of every variant
    cells: int
    rows: int
    host: water.NeighborList
    box_reg: tuple
    tilt_reg: tuple

    @property
    def count(self):
        return self.layout.count

    @property
    def frac(self):
        return self.layout.system.frac.astype(np.int64)


@dataclass
class Held:
    """The built list as the plan expects it."""
    address: int
    nlists: int
    npairs: int
    top: int                             # highest atom index it names, -1 when empty


@dataclass
class PlanState:
    atoms: AtomSet = None
    count: int = 0
    held: Held = None
    regs: dict = field(default_factory=dict)
    exports: list = field(default_factory=list)     # (first, count) of recent exports


@lru_cache(maxsize=None)
def prepared_set(atoms, shape, grid):
    """Water box of a shape in the store order of a grid, its host list, two group variants and its exclusion
    rows; shared by every case of a module."""
    system = vmd_env.water_system(atoms, WATER_SEED, shape)
    layout = vmd_env.bin_system(system, grid)
    stored = layout.system
    variants = (water.random_groups(stored, np.random.default_rng(atoms)), water.solute_groups(stored))
    rows = np.asarray(vmd_env.exclusion_words(stored, stored.count), dtype="<u2").tobytes()
    host = water.half_list(stored, HOST_CUTOFF, skin=HOST_SKIN)
    return system, layout, host, variants, rows


def ring_seed(seed):
    """The case's seed moved by SEED, 1 by default. cocotb's own seed also folds in the case name, which would
    give a reduced case other draws than the case it came from."""
    return seed + 1000 * (int(os.environ.get("COCOTB_RANDOM_SEED", "1")) - 1)


def halo_mask():
    return (1 << 48) - 1


def scaled_slot(segments):
    def scaled(cubic):
        return numeric.Cubic(cubic.c0 * 3 // 4, cubic.c1 * 3 // 4, cubic.c2 * 3 // 4, cubic.c3 * 3 // 4,
                             cubic.shift)
    return [numeric.Segment(scaled(seg.force), scaled(seg.energy)) for seg in segments]


# -----------------------------------------------------------------------------
# Ring
# -----------------------------------------------------------------------------
class MixRing:
    def __init__(self, env, seed, atoms=ATOMS, weights=None):
        self.env = env
        self.seed = seed
        self.rng = random.Random(seed)
        self.timing = random.Random("timing %d" % seed)
        self.nprng = np.random.default_rng(seed)
        self.weights = dict(WEIGHTS if weights is None else weights)
        self.hooks = []
        self.phases = []
        self.cover = Coverage(self)
        env.read_log = CycleLog(env)
        env.write_log = CycleLog(env)
        self.exports_checked = 0
        self.atom_total = atoms
        self.state = PlanState()

        memory, alloc = env.memory, env.alloc
        _, _, self.table_set = vmd_env.water_case(512, WATER_SEED)
        self.slots = {}
        for slot in range(8):
            segments = self.table_set.segments(slot)
            self.slots[slot] = [scenario.write_slot(memory, alloc, segments),
                                scenario.write_slot(memory, alloc, scaled_slot(segments))]

        self.sets = {}
        for shape in SHAPES:
            self.sets[shape] = [self.atom_set(shape, grid) for grid in GRIDS]
        first = self.sets["ortho"][0].layout.system
        entries = first.type_entries()
        self.type_sets = [
            (scenario.write_types(memory, alloc, entries), first.ntypes),
            (scenario.write_types(memory, alloc, [(c6 * 3 // 4, c12 * 3 // 4) for c6, c12 in entries]),
             first.ntypes),
            (scenario.write_types(memory, alloc, entries[:image.type_entry_count(2)]), 2),
        ]
        env.log.info("mixed ring seed %d", seed)

    def atom_set(self, shape, grid):
        env = self.env
        system, layout, host, variants, rows = prepared_set(self.atom_total, shape, grid)
        stored = layout.system
        variants = list(variants) + [np.full(stored.count, self.rng.randrange(4), dtype=np.int64)]
        images = [scenario.write_atoms(env.memory, env.alloc, stored.frac, stored.types, stored.charges, groups)
                  for groups in variants]
        table = layout.table_image()
        cells = env.alloc.alloc(len(table))
        env.memory.write(cells, table)
        rows_address = env.alloc.alloc(len(rows))
        env.memory.write(rows_address, rows)
        return AtomSet(shape, grid, layout, images, variants, cells, rows_address, host, tuple(system.box_reg),
                       tuple(system.tilt_reg))

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------
    async def start(self, ring_size=None):
        env = self.env
        for channel in (env.axil.write_if, env.axil.read_if):
            channel.log.setLevel(logging.WARNING)
        await env.setup_ring(size=ring_size or self.rng.choice((16, 32, 64)))
        self.state.regs = dict(env.model.regs)
        atoms = self.sets["ortho"][0]
        setup = self.box_writes(atoms)
        slots = list(range(8))
        self.rng.shuffle(slots)
        items = [self.item(self.load_atoms_desc(atoms, atoms.count), "load_atoms")]
        items += [self.item(image.load_table(slot, self.slots[slot][0]), "load_table") for slot in slots]
        address, ntypes = self.type_sets[0]
        items.append(self.item(image.load_types(address, ntypes), "load_types"))
        items.append(self.item(image.fence(True), "fence"))
        await self.run_phase(Phase("loads", setup, items, self.channel_draw()))

    # -------------------------------------------------------------------------
    # Draws
    # -------------------------------------------------------------------------
    def item(self, desc, label, regions=()):
        return Item(desc=desc, label=label, regions=list(regions))

    def box_writes(self, atoms):
        names = vmd_env.BOX_NAMES + vmd_env.TILT_NAMES
        values = tuple(atoms.box_reg) + tuple(v & 0xFFFFFFFF for v in atoms.tilt_reg)
        return self.set_regs(list(zip(names, values)))

    def set_regs(self, writes):
        for name, value in writes:
            self.state.regs[name] = value
        return list(writes)

    def load_atoms_desc(self, atoms, count):
        state = self.state
        state.atoms = atoms
        state.count = count
        variant = self.rng.randrange(len(atoms.images))
        return image.load_atoms(atoms.images[variant], count)

    def draw_load_atoms(self):
        held = self.state.held is not None
        item = self.draw_atoms()
        item.context["held"] = held
        return item

    def draw_atoms(self):
        rng = self.rng
        shape = rng.choice(SHAPES) if rng.random() < 0.3 else self.state.atoms.shape
        atoms = rng.choice(self.sets[shape])
        count = atoms.count if rng.random() < 0.7 else rng.randrange(atoms.count // 2, atoms.count)
        return self.item(self.load_atoms_desc(atoms, count), "load_atoms")

    def draw_load_table(self):
        slot = self.rng.randrange(8)
        return self.item(image.load_table(slot, self.slots[slot][self.rng.randrange(2)]), "load_table")

    def draw_load_types(self):
        address, ntypes = self.rng.choice(self.type_sets)
        return self.item(image.load_types(address, ntypes), "load_types")

    def classes(self, size):
        return self.nprng.choice(3, size=size, p=CLASS_WEIGHTS).astype(np.int64)

    def host_slice(self, pairs):
        """Shuffled host lists with every index below the loaded count."""
        count = self.state.count
        source = self.state.atoms.host
        lists = []
        total = 0
        for k in self.nprng.permutation(len(source.lists)):
            i, j, c = source.lists[k]
            if i >= count:
                continue
            keep = j < count
            if keep.any():
                lists.append((i, j[keep], c[keep]))
                total += int(keep.sum())
            if total >= pairs:
                break
        return water.NeighborList(lists)

    def random_list(self):
        rng = self.rng
        count = self.state.count
        shape = rng.choice(("host", "host", "swapped", "empty", "single", "long", "repeat"))
        if shape == "host":
            nlist = self.host_slice(rng.randrange(100, 1500))
        elif shape == "swapped":
            nlist = water.swap_pairs(self.host_slice(rng.randrange(100, 1000)), self.nprng)
        elif shape == "empty":
            base = water.NeighborList([]) if rng.random() < 0.5 else self.host_slice(rng.randrange(30, 200))
            nlist = water.add_empty_lists(base, self.nprng, rng.randrange(1, 30), count)
        elif shape == "single":
            nlist = water.split_lists(self.host_slice(rng.randrange(20, 100)), self.nprng, max_length=1)
        elif shape == "long":
            i = rng.randrange(count)
            j = self.nprng.integers(0, count, size=rng.randrange(257, 520))
            j = np.where(j == i, (i + 1) % count, j)
            nlist = water.NeighborList([(i, j, self.classes(len(j)))])
        else:
            target = rng.randrange(count)
            lists = []
            for i in self.nprng.choice(count, size=rng.randrange(6, 24), replace=False).tolist():
                if i == target:
                    continue
                tail = self.nprng.integers(0, count, size=rng.randrange(0, 6))
                tail = np.where(tail == i, (i + 1) % count, tail)
                j = np.concatenate([np.full(rng.randrange(1, 12), target), tail]).astype(np.int64)
                lists.append((i, j, self.classes(len(j))))
            nlist = water.NeighborList(lists)
        return shape, nlist

    def run_flags(self):
        rng = self.rng
        return dict(energy=rng.random() < 0.7, virial=rng.random() < 0.6, groups=rng.random() < 0.5)

    def draw_run(self):
        shape, nlist = self.random_list()
        address, count, npairs = scenario.write_list(self.env.memory, self.env.alloc, nlist)
        desc = image.run_pairs(address, count, npairs, **self.run_flags())
        return self.item(desc, "run %s" % shape, [Region(address, address + 2 * (2 * count + npairs), "list", 0)])

    def draw_store(self):
        env = self.env
        count = self.state.count
        address = env.alloc.alloc(scenario.store_size(count))
        env.prepare_store(address, count)
        desc = image.store_forces(address, self.rng.random() < 0.6)
        return self.item(desc, "store", [Region(address, address + scenario.store_size(count), "store", 0)])

    def draw_store_groups(self):
        address = self.env.group_buffer()
        desc = image.store_groups(address, self.rng.random() < 0.6)
        return self.item(desc, "store_groups", [Region(address, address + image.GROUP_BYTES, "groups", 0)])

    def draw_fence(self):
        return self.item(image.fence(self.rng.random() < 0.5), "fence")

    def draw_run_built(self):
        return self.item(vmd_env.run_built(**self.run_flags()), "run built")

    def draw_export(self):
        env, rng = self.env, self.rng
        count = self.state.count
        recent = self.state.exports
        if recent and rng.random() < 0.5:
            # overlap a recent range
            first, length = rng.choice(recent)
            first = min(count - 1, max(0, first + rng.randrange(-length // 2 - 1, length // 2 + 2)))
        else:
            first = rng.randrange(count)
        length = rng.choice((1, 2, rng.randrange(1, 64), rng.randrange(1, count - first + 1)))
        length = max(1, min(length, count - first))
        recent.append((first, length))
        del recent[:-4]
        size = image.export_bytes(length) + image.BEAT_BYTES
        address = env.alloc.alloc(size)
        env.ram.write(address, bytes([vmd_env.CANARY]) * size)
        env.allow_writes(address, length * image.RECORD_BYTES)
        desc = image.export_forces(address, first, length, rng.random() < 0.5)
        return self.item(desc, "export", [Region(address, address + image.export_bytes(length), "export", 0)])

    def draw_import(self):
        env, rng = self.env, self.rng
        count = self.state.count
        length = rng.choice((1, 2, rng.randrange(1, 40), rng.randrange(40, 300)))
        if rng.random() < 0.5:
            atoms = [rng.randrange(count) for _ in range(length)]
        else:
            # few atoms, each named many times
            pool = [rng.randrange(count) for _ in range(rng.randrange(1, 4))]
            atoms = [rng.choice(pool) for _ in range(length)]
        values = []
        for _ in range(length):
            parts = [(rng.randrange(-RECORD_RANGE, RECORD_RANGE) & halo_mask()) | rng.getrandbits(16) << 48
                     for _ in range(3)]
            values.append((parts[0], parts[1], parts[2], 0))
        records = image.force_records_image(values)
        record_address = env.alloc.alloc(len(records))
        env.memory.write(record_address, records)
        words = atoms + [0xFFFF] * (-length % image.INDEX_WORDS_PER_BEAT)
        index = image.index_image(words)
        index_address = env.alloc.alloc(len(index))
        env.memory.write(index_address, index)
        desc = image.import_forces(record_address, index_address, length)
        return self.item(desc, "import repeated" if len(set(atoms)) < length else "import", [Region(record_address, record_address + len(records), "records", 0),
                                          Region(index_address, index_address + len(index), "index", 0)])

    def draw_spread(self):
        rng = self.rng
        count = self.state.count
        if rng.random() < 0.1:
            first, length = 0, count
        else:
            length = rng.randrange(1, 5)
            first = rng.randrange(count - length + 1)
        return self.item(image.spread_charges(first, length), "spread")

    def draw_build(self, window=None, list_cutoff=None):
        env, rng = self.env, self.rng
        atoms = self.state.atoms
        regs = self.state.regs
        if window is None:
            writes = self.build_register_draw(atoms)
        else:
            writes = dict(window.registers())
            writes["LIST_CUTOFF2"] = vmd_env.cutoff2_register(list_cutoff)
        planned = dict(regs)
        planned.update(writes)
        excl = rng.random() < 0.6
        held = self.state.held is not None
        need = self.build_words(atoms, planned, excl)
        capacity = need + rng.choice((0, 0, 1, rng.randrange(2, 200), rng.randrange(200, 4000)))
        buffers = vmd_env.BuildBuffers(capacity=capacity, cells=atoms.cells, excl=atoms.rows if excl else None)
        buffers.list = env.alloc.alloc(buffers.region, align=4096)
        env.memory.write(buffers.list, bytes([vmd_env.CANARY]) * buffers.region)
        env.allow_writes(buffers.list, 2 * capacity)
        items = []
        if writes:
            items.append(Item(writes=self.set_regs(list(writes.items())), label="build registers"))
        item = self.item(vmd_env.build_descriptor(buffers), "build %d words" % need,
                         [Region(buffers.list, buffers.list + max(2 * need, 2), "built", 0),
                          Region(atoms.cells, atoms.cells + 4 * atoms.grid.cells, "cells", 0)])
        item.build = buffers
        item.context["held"] = held
        items.append(item)
        return items

    def build_register_draw(self, atoms):
        """Build registers for the next build: the set's own grid with a random home window, or as they are."""
        rng = self.rng
        if rng.random() < 0.25 and self.state.regs.get("GRID_SIZE") == atoms.grid.registers()["GRID_SIZE"]:
            return {}
        grid = atoms.grid
        lo, hi = [], []
        for n in grid.size:
            a = rng.randrange(n)
            b = min(n - 1, a + rng.choice((0, 0, 1, 2, n)))
            lo.append(a)
            hi.append(b)
        if rng.random() < 0.15:
            axis = rng.randrange(3)
            if grid.size[axis] > 1:
                lo[axis], hi[axis] = grid.size[axis] - 1, grid.size[axis] - 2
        window = Grid(grid.size, grid.reach, grid.periodic, tuple(lo), tuple(hi))
        writes = dict(window.registers())
        writes["LIST_CUTOFF2"] = vmd_env.cutoff2_register(rng.uniform(0.3, 0.62))
        return writes

    def build_words(self, atoms, regs, excl):
        """Words of the list a build will write, from the model's builder."""
        grid = builder.Grid.from_registers(regs["GRID_SIZE"], regs["GRID_CTRL"], regs["HOME_LO"], regs["HOME_HI"])
        assert grid.range_ok(), "drawn grid out of range: %s" % (grid,)
        box6 = tuple(regs[name] for name in vmd_env.BOX_NAMES + vmd_env.TILT_NAMES)
        fc = builder.filter_setup(box6, regs["LIST_CUTOFF2"])
        cell_words = np.frombuffer(self.env.shadow.read(atoms.cells, 4 * grid.ncells), dtype="<u4")
        frac = self.state.atoms.frac[:self.state.count]
        rows = None
        if excl:
            def rows(atom):
                data = self.env.shadow.read(atoms.rows + vmd_env.EXCL_ROW_BYTES * atom, vmd_env.EXCL_ROW_BYTES)
                return np.frombuffer(data, dtype="<u2").tolist()
        result = builder.build_list(grid, cell_words, frac, fc, BIG_CAPACITY, rows)
        assert result.cause is None, "drawn build stops with cause %s" % result.cause
        words = np.asarray(result.words, dtype=np.int64)
        top = -1
        if len(words):
            top = int(np.max(words[(words >> 14) != 3] & 0x3FFF, initial=-1))
            heads = words[(words >> 14) == 3] & 0x3FFF
            top = max(top, int(np.max(heads, initial=-1)))
        self.state.held = Held(0, result.nlists, result.npairs, top)
        return len(words)

    def draw_registers(self):
        """Run, build or charge grid registers changed between descriptors, once every earlier one has sampled."""
        rng = self.rng
        choice = rng.randrange(4)
        if choice == 0:
            atoms = rng.choice(self.sets[rng.choice(SHAPES)])
            writes = self.box_writes(atoms)
        elif choice == 1:
            cutoff2, floor_cap, class_map = rng.choice(REGISTER_SETS)
            writes = self.set_regs([("CUTOFF2", cutoff2), ("FLOOR2", rng.randrange(floor_cap + 1)),
                                    ("CLASS_MAP", class_map)])
        elif choice == 2:
            writes = self.set_regs([("SPREAD_GRID", spread.grid_value(*rng.choice(SPREAD_SIZES)))])
        else:
            atoms = self.state.atoms
            writes = self.set_regs(list(self.build_register_draw(atoms).items()) or
                                   [("LIST_CUTOFF2", vmd_env.cutoff2_register(0.5))])
        return Item(writes=writes, label="registers")

    def draw_spread_wide(self):
        count = self.state.count
        length = self.rng.randrange(16, 65)
        return self.item(image.spread_charges(self.rng.randrange(count - length + 1), length), "spread")

    def draw_run_registers(self):
        rng = self.rng
        if rng.random() < 0.5:
            writes = self.box_writes(rng.choice(self.sets[rng.choice(SHAPES)]))
        else:
            cutoff2, floor_cap, class_map = rng.choice(REGISTER_SETS)
            writes = self.set_regs([("CUTOFF2", cutoff2), ("FLOOR2", rng.randrange(floor_cap + 1)),
                                    ("CLASS_MAP", class_map)])
        return Item(writes=writes, label="registers")

    def draw_spread_grid(self):
        return Item(writes=self.set_regs([("SPREAD_GRID", spread.grid_value(*self.rng.choice(SPREAD_SIZES)))]),
                    label="registers")

    def draw_one(self, kind):
        item = getattr(self, "draw_" + kind)()
        return item if isinstance(item, list) else [item]

    def usable(self, kind):
        state = self.state
        full = state.count == state.atoms.count
        if kind == "run_built":
            return state.held is not None and state.held.top < state.count
        if kind == "build":
            # the build's own registers must suit its cell table
            return full
        return True

    def draw_phase(self, length, name=None):
        rng = self.rng
        setup = self.phase_setup()
        items = []
        while len(items) < length:
            if rng.random() < MOTIF_SHARE:
                for kind in rng.choice(MOTIFS):
                    if self.usable(kind):
                        items += self.draw_one(kind)
                continue
            kinds = [k for k in self.weights if self.usable(k)]
            kind = rng.choices(kinds, weights=[self.weights[k] for k in kinds])[0]
            items += self.draw_one(kind)
        items += [self.draw_store(), self.draw_store_groups(), self.item(image.fence(True), "fence")]
        return Phase(name or "phase %d" % len(self.phases), setup, items, self.channel_draw())

    def phase_setup(self):
        rng = self.rng
        writes = []
        if rng.random() < 0.4:
            atoms = rng.choice(self.sets[rng.choice(SHAPES)])
            writes += self.box_writes(atoms)
        cutoff2, floor_cap, class_map = rng.choice(REGISTER_SETS)
        writes += self.set_regs([("CUTOFF2", cutoff2), ("FLOOR2", rng.randrange(floor_cap + 1)),
                                 ("CLASS_MAP", class_map)])
        if rng.random() < 0.5:
            writes += self.set_regs([("SPREAD_GRID", spread.grid_value(*rng.choice(SPREAD_SIZES)))])
        return writes

    def channel_draw(self):
        rng = self.rng
        return dict(
            backpressure=rng.uniform(0.05, 0.35),
            write_latency=rng.choice(((2, 40), (2, 40), (20, 300), (1, 3))),
            ready=rng.choice(("high", "random", "stretches", "long")),
        )

    # -------------------------------------------------------------------------
    # Hand-over
    # -------------------------------------------------------------------------
    def apply_channels(self, phase):
        env = self.env
        channel = phase.channel
        env.set_backpressure(channel["backpressure"])
        env.write_latency = channel["write_latency"]
        sink = env.grid
        ready = channel["ready"]
        if ready == "high":
            sink.ready_high()
        elif ready == "random":
            sink.ready_random(self.timing.choice((0.3, 0.5, 0.8)))
        elif ready == "stretches":
            sink.ready_stretches()
        else:
            sink.ready_stretches(low=(200, 1500), high=(50, 400))

    def mark(self):
        env = self.env
        m = env.model
        return Marks(len(m.stores), len(m.exports), len(m.imports), len(m.builds), len(m.spreads),
                     len(m.group_stores), len(m.runs), len(env.grid.transfers), len(env.read_log),
                     len(env.write_log), env.cycle)

    async def run_phase(self, phase):
        env = self.env
        self.phases.append(phase)
        for position, item in enumerate(phase.items):
            for region in item.regions:
                region.item = position
        self.apply_channels(phase)
        env.log.info("%s: setup %s, channels %s", phase.name, phase.setup, phase.channel)
        for name, value in phase.setup:
            await env.write_reg(name, value)
        await env.write_reg("CNT_CTRL", 1)
        phase.marks = self.mark()
        await self.hand_over(phase)
        await self.settle(phase)
        self.cover.phase(phase)
        await phase.check(self)

    async def hand_over(self, phase):
        env, rng = self.env, self.timing
        items = phase.items
        position = 0
        while position < len(items) and not env.model.stopped:
            item = items[position]
            if item.writes is not None:
                await self.sync()
                before = await env.reg("STATUS")
                item.context["cycle"] = env.cycle
                env.log.info("%s: cycle %d writes %s", phase.name, env.cycle, item.writes)
                for name, value in item.writes:
                    await env.write_reg(name, value)
                after = await env.reg("STATUS")
                item.context.update(runs=min(before & RUNS_MASK, after & RUNS_MASK) >> RUNS_SHIFT,
                                    grid=env.grid.pending())
                position += 1
                phase.handed = position
                continue
            size = rng.choice((1, 1, 2, 3, 5, 8))
            chunk = []
            end = position
            while end < len(items) and len(chunk) < size and items[end].writes is None:
                chunk.append(items[end].desc)
                end += 1
            for hook in self.hooks:
                await hook(self, phase, position)
            if env.model.stopped:
                break
            await env.wait_ring_room(len(chunk))
            placed = await env.submit(chunk)
            for index, desc, item in zip(placed, chunk, items[position:end]):
                env.log.info("%s: cycle %d ring %d %s (%s)", phase.name, env.cycle, index, desc, item.label)
            phase.placed += placed
            position = end
            phase.handed = position
            gap = rng.choice((0, 0, rng.randrange(1, 40), rng.randrange(100, 800)))
            if gap:
                await ClockCycles(env.dut.clk, gap)

    async def sync(self, timeout=400000):
        """Wait until every descriptor handed over has been taken and every run has started."""
        env = self.env
        start = env.cycle
        while True:
            head = await env.reg("RING_HEAD")
            started = await env.reg("RUNS_STARTED")
            if head == env.ring.tail and started == env.model.runs_started & 0xFFFFFFFF:
                return
            assert env.cycle - start < timeout, "descriptors not taken within %d cycles (RING_HEAD %d, tail %d, " \
                "RUNS_STARTED %d of %d)" % (timeout, head, env.ring.tail, started, env.model.runs_started)
            await ClockCycles(env.dut.clk, 16)

    def timeout(self, phase):
        env = self.env
        m = env.model
        pairs = sum(r.npairs for r in m.runs[phase.marks.runs:])
        beats = sum(4 * s.count for s in m.spreads[phase.marks.spreads:])
        return env.step_timeout(pairs, 600 * len(phase.items) + 8 * beats, 64 * len(phase.items)) + 200000

    async def settle(self, phase):
        env = self.env
        start = env.cycle
        limit = self.timeout(phase)
        while True:
            status = await env.reg("STATUS")
            runs = (status & RUNS_MASK) >> RUNS_SHIFT
            assert runs <= 2, "STATUS shows %d runs in flight" % runs
            busy = status & (model.STATUS_BUSY | model.STATUS_ABORT_BUSY | model.STATUS_SWEEP)
            if status & model.STATUS_STOPPED and not status & RUNS_MASK or not busy:
                break
            assert env.cycle - start < limit, "%s: not idle within %d cycles (STATUS 0x%x)" % (
                phase.name, limit, status)
            await ClockCycles(env.dut.clk, POLL_CYCLES)
        phase.end_cycle = env.cycle

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    async def check_phase(self, phase):
        env = self.env
        m = env.model
        marks = phase.marks
        assert not m.stopped, "%s: the model stopped with %s" % (phase.name, model.CAUSE_NAMES[m.err_cause])
        missing = env.grid.pending()
        assert missing == 0, "%s: idle with %d grid beats still to come" % (phase.name, missing)
        env.check_stores()
        for export in m.exports[self.exports_checked:]:
            check_export(env, export)
        self.exports_checked = len(m.exports)
        for item in phase.items[:phase.handed]:
            if item.build is not None:
                vmd_env.check_list_memory(env, item.build)
        await env.check_registers()
        for name in ("RING_TAIL", "LIST_NLISTS", "LIST_NPAIRS"):
            await env.check_reg(name)
        assert int(env.dut.irq.value) == int(m.irq), "irq pin differs from the model"

        counters = await env.read_counters()
        issued = sum(r.npairs for r in m.runs[marks.runs:])
        assert counters["CNT_ISSUE"] == issued, "%s: CNT_ISSUE %d, the runs hold %d pairs" % (
            phase.name, counters["CNT_ISSUE"], issued)
        elapsed = env.cycle - marks.cycle
        assert counters["CNT_BUSY"] <= elapsed + 16, "CNT_BUSY %d in %d cycles" % (counters["CNT_BUSY"], elapsed)
        assert counters["CNT_RUN"] <= counters["CNT_BUSY"], "CNT_RUN above CNT_BUSY"
        assert issued <= env.cfg["pipes"] * counters["CNT_RUN"], "CNT_ISSUE %d in %d run cycles" % (
            issued, counters["CNT_RUN"])

        if m.irq_status:
            await env.clear_irq(m.irq_status)
        env.log.info("%s: %d items, %d pairs; checked %d stores, %d exports, %d builds, %d group stores, %d grid "
                     "beats; %d imports; done at cycle %d", phase.name, len(phase.items), issued,
                     len(m.stores) - marks.stores, len(m.exports) - marks.exports, len(m.builds) - marks.builds,
                     len(m.group_stores) - marks.groups, len(env.grid.transfers) - marks.transfers,
                     len(m.imports) - marks.imports, env.cycle)

    async def finish(self):
        await self.env.finish()


# -----------------------------------------------------------------------------
# Meeting points reached
# -----------------------------------------------------------------------------
# Rows of the Interface Specification's table of meeting points (section 8.2),
# in its order, with the key each seed counts them under
ROWS = (
    ("runs_same_atom",          "two RUN_PAIRS add to the same atom"),
    ("store_after_run",         "STORE_FORCES after RUN_PAIRS"),
    ("run_after_store_clear",   "RUN_PAIRS after STORE_FORCES with clear"),
    ("tail_abort_busy",         "RING_TAIL written while ABORT_BUSY"),
    ("tail_sweep",              "RING_TAIL written during the reset sweep"),
    ("abort_in_abort",          "CTRL.ABORT written while an abort runs"),
    ("register_same_cycle",     "register write and read in the same cycle"),
    ("run_regs_in_flight",      "run registers written while a run is in flight"),
    ("run_regs_waiting",        "run registers written while a run waits to start"),
    ("table_during_runs",       "LOAD_TABLE or LOAD_TYPES while runs are in flight"),
    ("irq_clear_race",          "IRQ_STATUS cleared as the engine sets the bit"),
    ("counter_clear_race",      "a counter cleared as it counts"),
    ("import_run_same_atom",    "IMPORT_FORCES and RUN_PAIRS add to the same atom"),
    ("import_repeats",          "one atom several times in one index list"),
    ("export_clear_import",     "EXPORT_FORCES with clear, then IMPORT_FORCES"),
    ("export_after_adds",       "EXPORT_FORCES after RUN_PAIRS or IMPORT_FORCES"),
    ("run_after_import",        "RUN_PAIRS after IMPORT_FORCES"),
    ("exports_overlap",         "two EXPORT_FORCES with overlapping ranges"),
    ("abort_halo",              "abort during EXPORT_FORCES or IMPORT_FORCES"),
    ("error_import",            "error during IMPORT_FORCES"),
    ("build_after_any",         "BUILD_LIST after any other descriptor"),
    ("any_after_build",         "any descriptor after BUILD_LIST"),
    ("built_after_build",       "RUN_PAIRS with built after BUILD_LIST"),
    ("build_while_held",        "BUILD_LIST while a built list is held"),
    ("load_atoms_while_held",   "LOAD_ATOMS while a built list is held"),
    ("build_regs_running",      "build registers written while a build runs"),
    ("build_regs_waiting",      "build registers written while a build waits"),
    ("abort_build",             "abort during BUILD_LIST"),
    ("reset_build",             "reset during BUILD_LIST"),
    ("abort_held",              "abort while a built list is held"),
    ("error_held",              "error stop of a later descriptor"),
    ("list_over_cells",         "list region over the cell table or rows"),
    ("spread_beside_run",       "SPREAD_CHARGES beside RUN_PAIRS"),
    ("spread_beside_halo",      "SPREAD_CHARGES beside STORE_FORCES, EXPORT_FORCES or IMPORT_FORCES"),
    ("spread_after_load_build", "SPREAD_CHARGES after LOAD_ATOMS or BUILD_LIST"),
    ("waits_for_spread",        "LOAD_ATOMS, BUILD_LIST or FENCE after SPREAD_CHARGES"),
    ("spread_after_spread",     "SPREAD_CHARGES after SPREAD_CHARGES"),
    ("spread_two_held",         "SPREAD_CHARGES while two are held"),
    ("run_spread_run",          "RUN_PAIRS, SPREAD_CHARGES, RUN_PAIRS"),
    ("spread_grid_held",        "SPREAD_GRID written while a spread is held"),
    ("error_spread",            "error stop while a spread is held"),
    ("abort_spread",            "abort while a spread is held"),
    ("reset_spread",            "reset while a spread is held"),
    ("groups_after_run",        "STORE_GROUPS after RUN_PAIRS"),
    ("run_after_groups_clear",  "RUN_PAIRS after STORE_GROUPS with clear"),
    ("run_after_groups",        "RUN_PAIRS after STORE_GROUPS"),
    ("overlap_groups_one",      "two overlapped runs, groups set on one only"),
    ("store_and_groups",        "STORE_FORCES and the group sums"),
    ("groups_and_totals",       "STORE_GROUPS and the energy and virial totals"),
    ("spread_beside_groups",    "SPREAD_CHARGES beside STORE_GROUPS"),
    ("groups_twice",            "two STORE_GROUPS in a row"),
    ("abort_groups",            "abort during a run with groups or during STORE_GROUPS"),
)
ROW_NAMES = dict(ROWS)
RUN_REGISTERS   = vmd_env.BOX_NAMES + vmd_env.TILT_NAMES + ("CUTOFF2", "FLOOR2", "CLASS_MAP")
BUILD_REGISTERS = vmd_env.BOX_NAMES + vmd_env.TILT_NAMES + vmd_env.GRID_NAMES


class CycleLog(list):
    """A transfer log that also keeps the cycle of every entry."""

    def __init__(self, env):
        super().__init__()
        self.env = env
        self.cycles = []

    def append(self, entry):
        super().append(entry)
        self.cycles.append(self.env.cycle)


def span(cycles):
    return (min(cycles), max(cycles)) if cycles else None


def within(cycle, interval):
    return interval is not None and interval[0] <= cycle <= interval[1]


class Coverage:
    """Meeting points that the handed-over descriptors and the port activity of each phase reach."""

    def __init__(self, mix):
        self.mix = mix
        self.counts = {key: 0 for key, _ in ROWS}

    def reach(self, key, times=1):
        assert key in self.counts, key
        self.counts[key] += times

    def spans(self, phase):
        """Read and write spans of every item's regions in the phase."""
        env = self.mix.env
        marks = phase.marks
        reads = list(zip(env.read_log[marks.reads:], env.read_log.cycles[marks.reads:]))
        writes = list(zip(env.write_log[marks.writes:], env.write_log.cycles[marks.writes:]))
        spans = {}
        for position, item in enumerate(phase.items):
            cycles = []
            for region in item.regions:
                cycles += [cycle for (address, beats), cycle in reads
                           if address < region.high and region.low < address + image.BEAT_BYTES * beats]
                cycles += [cycle for (address, _), cycle in writes if region.low <= address < region.high]
            spans[position] = span(cycles)
        return spans

    def phase(self, phase):
        env = self.mix.env
        handed = [(k, item) for k, item in enumerate(phase.items[:phase.handed])]
        descs = [(k, item, item.desc) for k, item in handed if item.desc is not None]
        spans = self.spans(phase)
        beats = [t.cycle for t in env.grid.transfers[phase.marks.transfers:]]

        def op(desc):
            return desc.opcode

        def is_run(desc):
            return desc.opcode == image.OP_RUN_PAIRS

        def built(desc):
            return is_run(desc) and desc.flag(builder.BUILT_BIT)

        # ring order
        for (_, a_item, a), (_, b_item, b) in zip(descs, descs[1:]):
            if is_run(a) and is_run(b):
                self.reach("runs_same_atom")
                if a.groups != b.groups:
                    self.reach("overlap_groups_one")
            if is_run(a) and op(b) == image.OP_STORE_FORCES:
                self.reach("store_after_run")
            if op(a) == image.OP_STORE_FORCES and a.clear and is_run(b):
                self.reach("run_after_store_clear")
            if is_run(a) and op(b) in (image.OP_LOAD_TABLE, image.OP_LOAD_TYPES):
                self.reach("table_during_runs")
            if {op(a), op(b)} == {image.OP_RUN_PAIRS, image.OP_IMPORT_FORCES}:
                self.reach("import_run_same_atom")
            if op(a) == image.OP_EXPORT_FORCES and a.clear and op(b) == image.OP_IMPORT_FORCES:
                self.reach("export_clear_import")
            if op(a) in (image.OP_RUN_PAIRS, image.OP_IMPORT_FORCES) and op(b) == image.OP_EXPORT_FORCES:
                self.reach("export_after_adds")
            if op(a) == image.OP_IMPORT_FORCES and is_run(b):
                self.reach("run_after_import")
            if op(b) == builder.OP_BUILD_LIST:
                self.reach("build_after_any")
            if op(a) == builder.OP_BUILD_LIST:
                self.reach("any_after_build")
            if op(a) in (image.OP_LOAD_ATOMS, builder.OP_BUILD_LIST) and op(b) == image.OP_SPREAD_CHARGES:
                self.reach("spread_after_load_build")
            if op(a) == image.OP_SPREAD_CHARGES and op(b) in (image.OP_LOAD_ATOMS, builder.OP_BUILD_LIST,
                                                              image.OP_FENCE):
                self.reach("waits_for_spread")
            if op(a) == image.OP_SPREAD_CHARGES and op(b) == image.OP_SPREAD_CHARGES:
                self.reach("spread_after_spread")
            if is_run(a) and a.groups and op(b) == image.OP_STORE_GROUPS:
                self.reach("groups_after_run")
            if op(a) == image.OP_STORE_GROUPS and is_run(b):
                self.reach("run_after_groups")
                if a.clear and b.groups:
                    self.reach("run_after_groups_clear")
            if op(a) == image.OP_STORE_GROUPS and op(b) == image.OP_STORE_GROUPS:
                self.reach("groups_twice")
        for (_, _, a), (_, _, b), (_, _, c) in zip(descs, descs[1:], descs[2:]):
            if is_run(a) and op(b) == image.OP_SPREAD_CHARGES and is_run(c):
                self.reach("run_spread_run")
            if op(a) == op(b) == op(c) == image.OP_SPREAD_CHARGES:
                self.reach("spread_two_held")

        # descriptors with their own state
        exports = []
        build_seen = False
        grouped = False
        stored_after_groups = False
        energy_kept = False
        for k, item, desc in descs:
            if op(desc) == image.OP_IMPORT_FORCES and item.label == "import repeated":
                self.reach("import_repeats")
            if op(desc) == image.OP_EXPORT_FORCES:
                if exports and exports[-1][0] < desc.first + desc.count and desc.first < sum(exports[-1]):
                    self.reach("exports_overlap")
                exports.append((desc.first, desc.count))
            if op(desc) == builder.OP_BUILD_LIST:
                build_seen = True
                if item.context.get("held"):
                    self.reach("build_while_held")
            if build_seen and built(desc):
                self.reach("built_after_build")
                build_seen = False
            if op(desc) == image.OP_LOAD_ATOMS and item.context.get("held") and any(
                    built(later) for j, _, later in descs if j > k):
                self.reach("load_atoms_while_held")
            if is_run(desc):
                grouped |= desc.groups
                energy_kept |= desc.energy
            if op(desc) == image.OP_STORE_FORCES:
                stored_after_groups = grouped
                if desc.clear:
                    energy_kept = False
            if op(desc) == image.OP_STORE_GROUPS:
                if stored_after_groups:
                    self.reach("store_and_groups")
                if energy_kept:
                    self.reach("groups_and_totals")
                grouped = stored_after_groups = False

        # register changes between descriptors
        for k, item in handed:
            if item.writes is None:
                continue
            names = {name for name, _ in item.writes}
            context = item.context
            if names & set(RUN_REGISTERS) and context.get("runs"):
                self.reach("run_regs_in_flight")
            if "SPREAD_GRID" in names and context.get("grid"):
                self.reach("spread_grid_held")
            if names & set(BUILD_REGISTERS):
                for j, other, desc in descs:
                    if j < k and op(desc) == builder.OP_BUILD_LIST and spans[j] is not None \
                            and spans[j][1] > context["cycle"]:
                        self.reach("build_regs_running")

        # activity side by side at the ports
        for k, item, desc in descs:
            if spans[k] is None:
                continue
            beside = sum(1 for cycle in beats if within(cycle, spans[k]))
            if not beside:
                continue
            if is_run(desc):
                self.reach("spread_beside_run")
            elif op(desc) in (image.OP_STORE_FORCES, image.OP_EXPORT_FORCES, image.OP_IMPORT_FORCES):
                self.reach("spread_beside_halo")
            elif op(desc) == image.OP_STORE_GROUPS:
                self.reach("spread_beside_groups")

    def reached(self):
        return [key for key, _ in ROWS if self.counts[key]]

    def report(self, log, label):
        reached = self.reached()
        log.info("%s: %d of %d meeting points reached", label, len(reached), len(ROWS))
        for key, case in ROWS:
            log.info("  %-24s %5d  %s", key, self.counts[key], case)
