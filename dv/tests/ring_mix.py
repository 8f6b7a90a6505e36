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
# next; a hook may inject errors, abort or reset there. Hand-over stops
# once the model has stopped. Phase.check(mix) compares the phase with the
# model; Phase.expected() gives the model's records of the phase.

import logging
import random
from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import ClockCycles

import vmd_env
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
        self.nprng = np.random.default_rng(seed)
        self.weights = dict(WEIGHTS if weights is None else weights)
        self.hooks = []
        self.phases = []
        self.cover = {}
        self.regions = []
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

    def atom_set(self, shape, grid):
        env = self.env
        system = vmd_env.water_system(self.atom_total, WATER_SEED, shape)
        layout = vmd_env.bin_system(system, grid)
        stored = layout.system
        variants = [water.random_groups(stored, self.nprng), water.solute_groups(stored),
                    np.full(stored.count, self.rng.randrange(4), dtype=np.int64)]
        images = [scenario.write_atoms(env.memory, env.alloc, stored.frac, stored.types, stored.charges, groups)
                  for groups in variants]
        table = layout.table_image()
        cells = env.alloc.alloc(len(table))
        env.memory.write(cells, table)
        words = vmd_env.exclusion_words(stored, stored.count)
        data = np.asarray(words, dtype="<u2").tobytes()
        rows = env.alloc.alloc(len(data))
        env.memory.write(rows, data)
        host = water.half_list(stored, HOST_CUTOFF, skin=HOST_SKIN)
        return AtomSet(shape, grid, layout, images, variants, cells, rows, host, tuple(system.box_reg),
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
        items += [self.item(image.load_types(address, ntypes), "load_types"), self.item(image.fence(True), "fence")]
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

    def draw_one(self, kind):
        return getattr(self, "draw_" + kind)()

    def usable(self, kind):
        return kind in ("run", "store", "store_groups", "fence", "load_table", "load_types", "load_atoms")

    def draw_phase(self, length, name=None):
        rng = self.rng
        setup = self.phase_setup()
        items = []
        while len(items) < length:
            kinds = [k for k in self.weights if self.usable(k)]
            kind = rng.choices(kinds, weights=[self.weights[k] for k in kinds])[0]
            items.append(self.draw_one(kind))
        items += [self.draw_store(), self.draw_store_groups(), self.item(image.fence(True), "fence")]
        for position, item in enumerate(items):
            for region in item.regions:
                region.item = position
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
            sink.ready_random(self.rng.choice((0.3, 0.5, 0.8)))
        elif ready == "stretches":
            sink.ready_stretches()
        else:
            sink.ready_stretches(low=(200, 1500), high=(8, 200))

    def mark(self):
        env = self.env
        m = env.model
        return Marks(len(m.stores), len(m.exports), len(m.imports), len(m.builds), len(m.spreads),
                     len(m.group_stores), len(m.runs), len(env.grid.transfers), len(env.read_log),
                     len(env.write_log), env.cycle)

    async def run_phase(self, phase):
        env = self.env
        self.phases.append(phase)
        self.apply_channels(phase)
        env.log.info("%s: setup %s, channels %s", phase.name, phase.setup, phase.channel)
        for name, value in phase.setup:
            await env.write_reg(name, value)
        await env.write_reg("CNT_CTRL", 1)
        phase.marks = self.mark()
        await self.hand_over(phase)
        await self.settle(phase)
        await phase.check(self)

    async def hand_over(self, phase):
        env, rng = self.env, self.rng
        items = phase.items
        position = 0
        while position < len(items) and not env.model.stopped:
            item = items[position]
            if item.writes is not None:
                await self.sync()
                env.log.info("%s: cycle %d writes %s", phase.name, env.cycle, item.writes)
                for name, value in item.writes:
                    await env.write_reg(name, value)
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
        env.log.info("%s: %d items, %d pairs, %d spreads, done at cycle %d", phase.name, len(phase.items), issued,
                     len(m.spreads) - marks.spreads, env.cycle)

    async def finish(self):
        await self.env.finish()
