# =============================================================================
# ring_faults.py : errors, aborts and resets placed in random rings
# =============================================================================

import random
from collections import Counter
from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import ClockCycles
from cocotbext.axi.constants import AxiResp

import vmd_env
from test_top_halo import record_value, write_index, write_records
from vmd_env import Grid
from vmd_model import build as builder
from vmd_model import image, model, numeric, scenario, spread
from vmd_model import system as water

ATOMS          = 384
ATOM_SEED      = 21
GRID           = Grid((3, 3, 3), 1)
CUTOFF         = 0.45
LIST_CUTOFF    = 0.5
SLOTS          = tuple(range(8))
HEADER         = 0xC000
CLASS_LSB      = 14
STOP_TIMEOUT   = 200000
ABORT_TIMEOUT  = 40000
POLL_CYCLES    = 32
RUNS_MASK      = 0x30
RUNS_SHIFT     = 4
FORCE_BITS     = 48
FORCE_MASK     = (1 << FORCE_BITS) - 1
RESPONSES      = (vmd_env.RESP_SLVERR, vmd_env.RESP_DECERR)
BAD_OPCODES    = (0x00, 0x0C, 0x0D, 0x3F, 0x80, 0xFF)
IMPORT_RECORDS = (1, 2, 33, 96, 300)
RESERVED_FIELD = ((1 << 256) - 1)

OPCODE_NAMES = {**image.OPCODE_NAMES, builder.OP_BUILD_LIST: "BUILD_LIST"}
IDLE_BITS = model.STATUS_BUSY | model.STATUS_ABORT_BUSY | model.STATUS_SWEEP
LOAD_OPS  = (image.OP_LOAD_ATOMS, image.OP_LOAD_TABLE, image.OP_LOAD_TYPES)


# -----------------------------------------------------------------------------
# Meeting points and causes
# -----------------------------------------------------------------------------
# Rows of the meeting-point table of the Interface Specification (section
# 8.2) by a short key. Each is counted when a ring or an episode puts the
# two requests together and the outcome is checked at the ports.
ROWS = {
    "runs_same_atom":        "two RUN_PAIRS add to the same atom",
    "store_after_run":       "STORE_FORCES after RUN_PAIRS",
    "run_after_store_clear": "RUN_PAIRS after STORE_FORCES with clear",
    "tail_in_abort":         "RING_TAIL written while ABORT_BUSY",
    "tail_in_sweep":         "RING_TAIL written during the reset sweep",
    "abort_in_abort":        "CTRL.ABORT written while an abort runs",
    "reg_same_cycle":        "register write and read in the same cycle",
    "run_regs_in_flight":    "run registers written while a run is in flight",
    "run_regs_waiting":      "run registers written while a run waits to start",
    "load_while_runs":       "LOAD_TABLE or LOAD_TYPES while runs are in flight",
    "irq_clear_as_set":      "IRQ_STATUS cleared as the engine sets the bit",
    "counter_clear_counting": "a counter cleared as it counts",
    "import_and_run":        "IMPORT_FORCES and RUN_PAIRS add to the same atom",
    "import_repeat":         "one atom several times in one index list",
    "export_clear_import":   "EXPORT_FORCES with clear, then IMPORT_FORCES",
    "export_after_add":      "EXPORT_FORCES after RUN_PAIRS or IMPORT_FORCES",
    "run_after_import":      "RUN_PAIRS after IMPORT_FORCES",
    "exports_overlap":       "two EXPORT_FORCES with overlapping ranges",
    "abort_export_import":   "abort during EXPORT_FORCES or IMPORT_FORCES",
    "import_error":          "error during IMPORT_FORCES",
    "build_after_any":       "BUILD_LIST after any other descriptor",
    "any_after_build":       "any descriptor after BUILD_LIST",
    "built_after_build":     "RUN_PAIRS with built after BUILD_LIST",
    "build_while_held":      "BUILD_LIST while a built list is held",
    "load_atoms_held":       "LOAD_ATOMS while a built list is held",
    "build_regs_running":    "build registers written while a build runs",
    "build_regs_waiting":    "build registers written while a build waits",
    "abort_build":           "abort during BUILD_LIST",
    "reset_build":           "reset during BUILD_LIST",
    "abort_held":            "abort while a built list is held",
    "error_held":            "error stop of a later descriptor",
    "list_over_cells":       "list region over the cell table or rows",
    "spread_beside_run":     "SPREAD_CHARGES beside RUN_PAIRS",
    "spread_beside_store":   "SPREAD_CHARGES beside STORE_FORCES, EXPORT_FORCES or IMPORT_FORCES",
    "spread_after_load":     "SPREAD_CHARGES after LOAD_ATOMS or BUILD_LIST",
    "after_spread":          "LOAD_ATOMS, BUILD_LIST or FENCE after SPREAD_CHARGES",
    "spread_after_spread":   "SPREAD_CHARGES after SPREAD_CHARGES",
    "spread_two_held":       "SPREAD_CHARGES while two are held",
    "run_spread_run":        "RUN_PAIRS, SPREAD_CHARGES, RUN_PAIRS",
    "spread_grid_held":      "SPREAD_GRID written while a spread is held",
    "error_spread_held":     "error stop while a spread is held",
    "abort_spread_held":     "abort while a spread is held",
    "reset_spread_held":     "reset while a spread is held",
    "groups_after_run":      "STORE_GROUPS after RUN_PAIRS",
    "run_after_groups_clear": "RUN_PAIRS after STORE_GROUPS with clear",
    "run_after_groups":      "RUN_PAIRS after STORE_GROUPS",
    "overlap_groups_one":    "two overlapped runs, groups set on one only",
    "store_and_groups":      "STORE_FORCES and the group sums",
    "groups_and_energy":     "STORE_GROUPS and the energy and virial totals",
    "spread_beside_groups":  "SPREAD_CHARGES beside STORE_GROUPS",
    "groups_twice":          "two STORE_GROUPS in a row",
    "abort_groups":          "abort during a run with groups or during STORE_GROUPS",
}


class Cover:
    """Meeting-point rows and cause codes reached, by descriptor."""

    def __init__(self, log):
        self.log = log
        self.rows = Counter()
        self.causes = Counter()

    def hit(self, row):
        assert row in ROWS, row
        self.rows[row] += 1

    def cause(self, opcode, cause):
        self.causes[(OPCODE_NAMES.get(opcode, "BAD_OPCODE"), model.CAUSE_NAMES[cause])] += 1

    def ring(self, descs, stop=None):
        """Rows that the ring order of descs brings together, up to the failing descriptor."""
        ops = [d.opcode for d in (descs if stop is None else descs[:stop])]
        flags = [d for d in (descs if stop is None else descs[:stop])]
        for k, op in enumerate(ops):
            before = ops[:k]
            prev = ops[k - 1] if k else None
            desc = flags[k]
            built = op == image.OP_RUN_PAIRS and desc.flag(builder.BUILT_BIT)
            if op == image.OP_RUN_PAIRS:
                if image.OP_RUN_PAIRS in before:
                    self.hit("runs_same_atom")
                if image.OP_IMPORT_FORCES in before:
                    self.hit("import_and_run")
                if prev == image.OP_IMPORT_FORCES:
                    self.hit("run_after_import")
                if prev == image.OP_STORE_GROUPS:
                    self.hit("run_after_groups")
                    if flags[k - 1].clear:
                        self.hit("run_after_groups_clear")
                if any(o == image.OP_STORE_FORCES and flags[m].clear for m, o in enumerate(before)):
                    self.hit("run_after_store_clear")
                if built and builder.OP_BUILD_LIST in before:
                    self.hit("built_after_build")
                if k >= 2 and prev == spread.OP_SPREAD_CHARGES and ops[k - 2] == image.OP_RUN_PAIRS:
                    self.hit("run_spread_run")
                if prev == image.OP_RUN_PAIRS and flags[k - 1].groups != desc.groups:
                    self.hit("overlap_groups_one")
            elif op == image.OP_STORE_FORCES:
                if image.OP_RUN_PAIRS in before:
                    self.hit("store_after_run")
                self.hit("store_and_groups")
            elif op == image.OP_STORE_GROUPS:
                if image.OP_RUN_PAIRS in before:
                    self.hit("groups_after_run")
                if prev == image.OP_STORE_GROUPS:
                    self.hit("groups_twice")
                self.hit("groups_and_energy")
            elif op == image.OP_EXPORT_FORCES:
                if image.OP_RUN_PAIRS in before or image.OP_IMPORT_FORCES in before:
                    self.hit("export_after_add")
                for m, o in enumerate(before):
                    other = flags[m]
                    if o == image.OP_EXPORT_FORCES and other.first < desc.first + desc.count \
                            and desc.first < other.first + other.count:
                        self.hit("exports_overlap")
                        break
            elif op == image.OP_IMPORT_FORCES:
                if any(o == image.OP_EXPORT_FORCES and flags[m].clear for m, o in enumerate(before)):
                    self.hit("export_clear_import")
            elif op == builder.OP_BUILD_LIST:
                if before:
                    self.hit("build_after_any")
            elif op in (image.OP_LOAD_TABLE, image.OP_LOAD_TYPES):
                if prev == image.OP_RUN_PAIRS:
                    self.hit("load_while_runs")
            elif op == spread.OP_SPREAD_CHARGES:
                if image.OP_LOAD_ATOMS in before or builder.OP_BUILD_LIST in before:
                    self.hit("spread_after_load")
                if prev == spread.OP_SPREAD_CHARGES:
                    self.hit("spread_after_spread")
                if k >= 2 and ops[k - 2] == spread.OP_SPREAD_CHARGES and prev == spread.OP_SPREAD_CHARGES:
                    self.hit("spread_two_held")
            if k and ops[k - 1] == builder.OP_BUILD_LIST:
                self.hit("any_after_build")
            if op in (image.OP_LOAD_ATOMS, builder.OP_BUILD_LIST, image.OP_FENCE) \
                    and spread.OP_SPREAD_CHARGES in before:
                self.hit("after_spread")

    def report(self, label):
        reached = sorted(self.rows)
        missing = sorted(set(ROWS) - set(self.rows))
        self.log.info("%s: meeting-point rows reached (%d of %d): %s", label, len(reached), len(ROWS),
                      ", ".join("%s=%d" % (row, self.rows[row]) for row in reached))
        self.log.info("%s: rows not reached: %s", label, ", ".join(missing))
        self.log.info("%s: causes reached: %s", label, ", ".join(
            "%s/%s=%d" % (op, cause, n) for (op, cause), n in sorted(self.causes.items())))
        codes = sorted({cause for _, cause in self.causes})
        self.log.info("%s: cause codes reached: %s", label, ", ".join(codes))
        return reached, codes


# -----------------------------------------------------------------------------
# Port activity
# -----------------------------------------------------------------------------
class CycleLog(list):
    """A memory log that also hands each new address to a callback."""

    def __init__(self, items, note):
        super().__init__(items)
        self.note = note

    def append(self, item):
        super().append(item)
        self.note(item[0])


class PortWatch:
    """Cycles of m_axi read and write bursts into tagged regions, and of grid transfers.

    The memory model logs every read burst as it takes its address, and the
    write address channel is followed as the model takes each burst, so the
    watch costs no cycle of its own.
    """

    def __init__(self, env):
        self.env = env
        self.regions = []
        self.events = []
        env.read_log = CycleLog(env.read_log, self.seen)
        channel = env.ram.write_if.aw_channel
        receive = channel.recv

        async def recv():
            aw = await receive()
            self.seen(int(aw.awaddr))
            return aw

        channel.recv = recv

    def tag(self, low, high, name):
        self.regions.append((low, high, name))

    def seen(self, address):
        for low, high, name in reversed(self.regions):
            if low <= address < high:
                self.events.append((self.env.cycle, name))
                return

    def cycles(self, name, since):
        if name == "grid":
            return [t.cycle for t in self.env.grid.transfers if t.cycle >= since]
        return [c for c, n in self.events if n == name and c >= since]

    def window(self, name, since=0):
        cycles = self.cycles(name, since)
        return (min(cycles), max(cycles)) if cycles else None

    def beside(self, first, second, since=0):
        """Whether an event of second falls inside the span of first's events."""
        span = self.window(first, since)
        if span is None:
            return False
        return any(span[0] <= c <= span[1] for c in self.cycles(second, since))


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
@dataclass
class Fault:
    label: str
    cause: int
    desc: image.Descriptor
    late: bool = False               # fails after it is taken, so later spreads may be sent
    pairs: int = 0                   # pairs of the failing run that may issue
    atoms: np.ndarray = None         # atoms the failing run may add to
    cleared: tuple = None            # (first, count) rows the failing descriptor may have cleared
    written: tuple = None            # (address, expected bytes) whose written beats must match
    build: object = None             # BuildBuffers of a failing BUILD_LIST
    ring_beat: bool = False          # the error sits on the descriptor's own ring beat
    after: list = field(default_factory=list)
    setup: list = field(default_factory=list)   # register writes (name, value) before, undone after
    undo: list = field(default_factory=list)


def list_atoms(nlist):
    i, j, _ = nlist.flatten()
    return np.unique(np.concatenate([i, j])) if len(i) else np.zeros(0, dtype=np.int64)


def words_of(nlist):
    return list(image.list_words(nlist))


class World:
    """One binned water box with random groups, its tables and types, its cell table and exclusion rows,
    written once, and the descriptors of every kind drawn on them."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)
        memory, alloc = env.memory, env.alloc
        layout = vmd_env.bin_system(vmd_env.water_system(ATOMS, ATOM_SEED), GRID)
        self.layout = layout
        system = water.with_groups(layout.system, self.nprng.integers(0, 4, size=layout.count))
        self.system = system
        self.count = system.count
        self.cutoff2 = vmd_env.cutoff2_register(CUTOFF)
        self.list_cutoff2 = vmd_env.cutoff2_register(LIST_CUTOFF)
        self.table_set = vmd_env.build_tables(self.cutoff2)
        self.nlist = vmd_env.host_list(layout, self.cutoff2)
        self.atoms = scenario.write_atoms(memory, alloc, system.frac, system.types, system.charges, system.groups)
        self.slots = {slot: scenario.write_slot(memory, alloc, self.table_set.segments(slot)) for slot in SLOTS}
        self.types = scenario.write_types(memory, alloc, system.type_entries())
        self.cells = alloc.alloc(len(layout.table_image()))
        memory.write(self.cells, layout.table_image())
        self.rows = vmd_env.exclusion_words(system, self.count)
        self.excl = self.write_rows(self.rows)
        self.capacity = vmd_env.capacity_bound(layout, self.list_cutoff2)
        self.watch = PortWatch(env)
        self.cover = Cover(env.log)

    # -------------------------------------------------------------------------
    # Registers and loads
    # -------------------------------------------------------------------------
    async def registers(self):
        env = self.env
        await env.set_box(self.system.box_reg, env.box_tilt(self.system))
        await env.write_reg("CUTOFF2", self.cutoff2)
        await env.write_reg("FLOOR2", 0)
        await env.write_reg("CLASS_MAP", scenario.DEFAULT_CLASS_MAP)
        await vmd_env.set_grid(env, GRID, self.list_cutoff2)

    def load_atoms(self, count=None):
        return image.load_atoms(self.atoms, self.count if count is None else count)

    def load_table(self, slot):
        return image.load_table(slot, self.slots[slot])

    def load_types(self):
        return image.load_types(self.types, self.system.ntypes)

    def loads(self):
        return [self.load_atoms()] + [self.load_table(slot) for slot in SLOTS] + [self.load_types()]

    def missing_loads(self):
        """Loads that bring the model to every input loaded with the whole box."""
        m = self.env.model
        descs = []
        if not m.atoms_loaded or m.atom_count != self.count:
            descs.append(self.load_atoms())
        descs += [self.load_table(slot) for slot in SLOTS if not m.slot_loaded[slot]]
        if not m.types_loaded or m.ntypes != self.system.ntypes:
            descs.append(self.load_types())
        return descs

    # -------------------------------------------------------------------------
    # Buffers
    # -------------------------------------------------------------------------
    def write_rows(self, rows):
        data = np.asarray(rows, dtype="<u2").tobytes()
        address = self.env.alloc.alloc(len(data))
        self.env.memory.write(address, data)
        return address

    def list_beats(self):
        """Beats of the list of a clean build, from the model's builds."""
        done = [b for b in self.env.model.builds if b.cause == 0 and b.result is not None]
        if not done:
            return 8
        return image.beats(2 * len(done[-1].result.words))

    def canary(self, nbytes, allowed=None):
        """A region under canary bytes with a spare beat behind it; allowed bytes of it may be written."""
        address = self.env.alloc.alloc(nbytes + image.BEAT_BYTES)
        self.env.ram.write(address, bytes([vmd_env.CANARY]) * (nbytes + image.BEAT_BYTES))
        self.env.allow_writes(address, nbytes if allowed is None else allowed)
        return address

    def untouched(self, address, nbytes):
        return self.env.ram.read(address, nbytes) == bytes([vmd_env.CANARY]) * nbytes

    # -------------------------------------------------------------------------
    # Descriptors
    # -------------------------------------------------------------------------
    def slice(self, pairs):
        """Shuffled i-lists of the host list holding about the given number of pairs."""
        lists = []
        total = 0
        for k in self.nprng.permutation(len(self.nlist.lists)):
            entry = self.nlist.lists[k]
            if len(entry[1]) == 0:
                continue
            lists.append(entry)
            total += len(entry[1])
            if total >= pairs:
                break
        return water.NeighborList(lists)

    def run(self, pairs=None, groups=None, nlist=None):
        rng = self.rng
        if nlist is None:
            nlist = self.slice(rng.randrange(100, 1200) if pairs is None else pairs)
        address, count, npairs = scenario.write_list(self.env.memory, self.env.alloc, nlist)
        self.watch.tag(address, address + max(2 * (2 * count + npairs), 1), "list")
        groups = rng.random() < 0.4 if groups is None else groups
        desc = image.run_pairs(address, count, npairs, rng.random() < 0.8, rng.random() < 0.7, groups)
        return desc, nlist

    def store(self, clear=None):
        address = self.env.alloc.alloc(scenario.store_size(self.count) + image.BEAT_BYTES)
        self.env.prepare_store(address, self.count)
        self.watch.tag(address, address + scenario.store_size(self.count), "store")
        return image.store_forces(address, self.rng.random() < 0.5 if clear is None else clear)

    def export(self, first=None, count=None, clear=None):
        rng = self.rng
        if first is None:
            first = rng.randrange(self.count)
        if count is None:
            count = rng.randrange(1, self.count - first + 1)
        address = self.canary(count * image.RECORD_BYTES)
        self.watch.tag(address, address + image.export_bytes(count), "export")
        return image.export_forces(address, first, count, rng.random() < 0.5 if clear is None else clear)

    def import_data(self, count=None, repeat=False):
        rng = self.rng
        count = rng.choice(IMPORT_RECORDS) if count is None else count
        words = [rng.randrange(self.count) for _ in range(count)]
        if repeat and count > 1:
            words[rng.randrange(count)] = words[0]
        values = [record_value(rng, 1 << 36, rng.randrange(8) if rng.random() < 0.2 else 0) for _ in words]
        return words, values

    def import_(self, words=None, values=None):
        if words is None:
            words, values = self.import_data(repeat=self.rng.random() < 0.5)
        address = write_records(self.env, values)
        index = write_index(self.env, words)
        self.watch.tag(address, address + image.export_bytes(len(words)), "import")
        self.watch.tag(index, index + 2 * len(words), "import")
        return image.import_forces(address, index, len(words))

    def spread(self, first=None, count=None):
        rng = self.rng
        if first is None:
            first = rng.randrange(self.count)
        if count is None:
            count = rng.randrange(1, min(64, self.count - first) + 1)
        return vmd_env.spread_charges(first, count)

    def store_groups(self, clear=None):
        address = self.env.group_buffer()
        self.watch.tag(address, address + image.GROUP_BYTES, "groups")
        return image.store_groups(address, self.rng.random() < 0.5 if clear is None else clear)

    def build(self, capacity=None, cells=None, rows=None, excl=True):
        capacity = self.capacity if capacity is None else capacity
        buffers = vmd_env.BuildBuffers(atoms=self.atoms, cells=self.cells if cells is None else cells,
                                       excl=(self.excl if rows is None else rows) if excl else None,
                                       capacity=capacity)
        buffers.list = self.env.alloc.alloc(buffers.region, align=4096)
        self.env.memory.write(buffers.list, bytes([vmd_env.CANARY]) * buffers.region)
        self.env.allow_writes(buffers.list, 2 * capacity)
        self.watch.tag(buffers.list, buffers.list + buffers.region, "build")
        self.watch.tag(buffers.cells, buffers.cells + 4 * GRID.cells, "build")
        return vmd_env.build_descriptor(buffers), buffers

    def clean(self, length, groups=True, builds=True):
        """Random descriptors of every kind on the loaded box, each with its results compared."""
        rng = self.rng
        descs = []
        builds = []
        for _ in range(length):
            pick = rng.random()
            if pick < 0.34:
                desc, _ = self.run()
            elif pick < 0.44:
                desc = self.store()
            elif pick < 0.52:
                desc = self.export()
            elif pick < 0.61:
                desc = self.import_()
            elif pick < 0.70:
                desc = self.spread()
            elif pick < 0.78 and groups:
                desc = self.store_groups()
            elif pick < 0.84 and builds:
                desc, buffers = self.build()
                builds.append(buffers)
            elif pick < 0.90 and (builds or self.env.model.built is not None):
                desc = vmd_env.run_built(rng.random() < 0.8, rng.random() < 0.7, groups=rng.random() < 0.3)
            elif pick < 0.94:
                desc = self.load_table(rng.choice(SLOTS))
            else:
                desc = image.fence(rng.random() < 0.3)
            descs.append(desc)
        return descs, builds


# -----------------------------------------------------------------------------
# Fault catalogue
# -----------------------------------------------------------------------------
def reserved_bit(desc):
    """A random reserved bit of the descriptor's opcode."""
    op = desc.opcode
    if op == builder.OP_BUILD_LIST:
        used = builder.USED_BITS
        if not desc.flag(builder.EXCL_BIT):
            used &= ~(((1 << 64) - 1) << 192)
    else:
        used = image.USED_BITS[op]
    free = [b for b in range(256) if not (used >> b) & 1 and not (desc.word >> b) & 1]
    return random.Random(desc.word).choice(free)


def with_bits(desc, bits):
    return image.Descriptor(desc.word | bits)


def with_field(desc, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return image.Descriptor((desc.word & ~mask) | ((value << lsb) & mask))


def skew_address(desc, lsb):
    offset = random.Random(desc.word).choice((1, 2, 8, 16, 32, 63))
    return with_field(desc, lsb, 64, ((desc.word >> lsb) & ((1 << 64) - 1)) + offset)


def run_list_fault(world, kind):
    """A RUN_PAIRS whose list breaks the rules of the list format at a random place."""
    rng = world.rng
    nlist = world.slice(rng.randrange(200, 1200))
    words = words_of(nlist)
    count, npairs = nlist.count, nlist.npairs
    starts = []
    position = 0
    for _, j, _ in nlist.lists:
        starts.append(position)
        position += 2 + len(j)
    which = rng.randrange(len(starts))
    head = starts[which]
    length = words[head + 1]
    if kind == "index_j" and length:
        words[head + 2 + rng.randrange(length)] = world.count + rng.randrange(0x3FFF - world.count)
        cause = model.CAUSE_INDEX
    elif kind == "index_i":
        words[head] = HEADER | (world.count + rng.randrange(0x3FFF - world.count))
        cause = model.CAUSE_INDEX
    elif kind == "header":
        words[head] = (words[head] & 0x3FFF) | (rng.randrange(3) << CLASS_LSB)
        cause = model.CAUSE_LIST_FORMAT
    elif kind == "class3" and length:
        k = head + 2 + rng.randrange(length)
        words[k] = words[k] | (3 << CLASS_LSB)
        cause = model.CAUSE_LIST_FORMAT
    elif kind == "short":
        npairs -= rng.randrange(1, max(2, length + 1))
        cause = model.CAUSE_LIST_COUNT
    elif kind == "long":
        npairs += rng.randrange(1, 40)
        cause = model.CAUSE_LIST_COUNT
    else:
        # the extra lists are read from the words behind the list, so the first of them is written as a
        # header whose entries run past npairs
        count += rng.randrange(1, 4)
        words += [HEADER | rng.randrange(world.count), rng.randrange(1, 9)]
        cause = model.CAUSE_LIST_COUNT
    address = scenario.write_words(world.env.memory, world.env.alloc, np.array(words, dtype=np.uint16))
    world.watch.tag(address, address + 2 * len(words), "list")
    desc = image.run_pairs(address, count, max(npairs, 0), rng.random() < 0.8, rng.random() < 0.7,
                           rng.random() < 0.4)
    return Fault("RUN_PAIRS %s" % kind, cause, desc, late=True, pairs=nlist.npairs, atoms=list_atoms(nlist))


def decode_fault(world, desc, cause, label):
    return Fault("%s %s" % (label, model.CAUSE_NAMES[cause]), cause, desc)


def make_fault(world, kind):
    """The failing descriptor of one fault kind, with what its stop may leave."""
    env, rng = world.env, world.rng
    count = env.model.atom_count

    # decode checks on every opcode
    if kind == "bad_opcode":
        return decode_fault(world, image.descriptor(rng.choice(BAD_OPCODES), extra=rng.getrandbits(32) << 32),
                            model.CAUSE_BAD_OPCODE, "opcode")
    if kind == "reserved":
        makers = [lambda: world.load_atoms(), lambda: world.load_table(rng.choice(SLOTS)), world.load_types,
                  lambda: world.run()[0], world.store, lambda: image.fence(rng.random() < 0.5), world.export,
                  world.import_, lambda: world.build()[0], world.spread, world.store_groups,
                  lambda: vmd_env.run_built()]
        base = rng.choice(makers)()
        desc = with_bits(base, 1 << reserved_bit(base))
        return decode_fault(world, desc, model.CAUSE_RESERVED, image.OPCODE_NAMES.get(base.opcode, "BUILD_LIST"))
    if kind == "reserved_built":
        lsb = rng.choice((image.COUNT_LSB, image.ADDRESS_LSB + 6, image.NPAIRS_LSB))
        return decode_fault(world, vmd_env.run_built(extra=1 << lsb), model.CAUSE_RESERVED, "RUN_PAIRS built")
    if kind == "reserved_rows":
        desc, _ = world.build(excl=False)
        return decode_fault(world, with_bits(desc, (world.excl & ((1 << 64) - 1)) << 192), model.CAUSE_RESERVED,
                            "BUILD_LIST rows without excl")
    if kind == "misaligned":
        makers = [(world.load_atoms, image.ADDRESS_LSB), (lambda: world.load_table(rng.choice(SLOTS)),
                                                          image.ADDRESS_LSB),
                  (world.load_types, image.ADDRESS_LSB), (lambda: world.run()[0], image.ADDRESS_LSB),
                  (world.store, image.ADDRESS_LSB), (world.export, image.ADDRESS_LSB),
                  (world.import_, image.ADDRESS_LSB), (world.import_, image.INDEX_LSB),
                  (world.store_groups, image.ADDRESS_LSB), (lambda: world.build()[0], image.ADDRESS_LSB),
                  (lambda: world.build()[0], vmd_env.CELL_ADDRESS_LSB),
                  (lambda: world.build()[0], vmd_env.EXCL_ADDRESS_LSB)]
        maker, lsb = rng.choice(makers)
        base = maker()
        return decode_fault(world, skew_address(base, lsb), model.CAUSE_MISALIGNED,
                            image.OPCODE_NAMES.get(base.opcode, "BUILD_LIST"))
    if kind == "range":
        choices = [
            lambda: image.load_atoms(world.atoms, rng.choice((0, env.cfg["capacity"] + 1, 1 << 31))),
            lambda: image.load_table(rng.randrange(8, 128), world.slots[0]),
            lambda: image.load_types(world.types, rng.choice((0, 65, 127))),
            lambda: image.run_pairs(world.atoms, rng.choice((1 << 28, (1 << 28) - 15)), rng.choice((0, 1 << 20))),
            lambda: image.export_forces(world.canary(64), rng.randrange(count), 0),
            lambda: image.export_forces(world.canary(64), count + rng.randrange(0, 1 << 20), 1),
            lambda: image.export_forces(world.canary(64), count - 3, 4),
            lambda: image.export_forces(world.canary(64), (1 << 32) - 16, 32),
            lambda: image.import_forces(world.atoms, world.atoms, rng.choice((0, 65537, 1 << 31))),
            lambda: vmd_env.spread_charges(rng.randrange(count), 0),
            lambda: vmd_env.spread_charges(count, 1),
            lambda: vmd_env.spread_charges(count - 2, 3),
            lambda: vmd_env.spread_charges((1 << 32) - 8, 16),
        ]
        desc = rng.choice(choices)()
        name = image.OPCODE_NAMES.get(desc.opcode, "BUILD_LIST")
        return decode_fault(world, desc, model.CAUSE_RANGE, name)
    if kind == "range_grid":
        desc, _ = world.build()
        bad = rng.choice([("GRID_SIZE", 0x00030300), ("GRID_SIZE", 0x00414141), ("GRID_SIZE", 0x00101010),
                          ("GRID_CTRL", 0x700), ("GRID_CTRL", 0x703), ("GRID_CTRL", 0x702),
                          ("HOME_LO", 0x000300), ("HOME_HI", 0x030000)])
        fault = decode_fault(world, desc, model.CAUSE_RANGE, "BUILD_LIST grid %s=0x%x" % bad)
        fault.setup = [bad]
        fault.undo = [(bad[0], GRID.registers()[bad[0]])]
        return fault
    if kind == "range_spread_grid":
        value = rng.choice((spread.grid_value(7, 32, 32), spread.grid_value(32, 513, 32), spread.grid_value(8, 8, 0)))
        fault = decode_fault(world, world.spread(), model.CAUSE_RANGE, "SPREAD_CHARGES grid 0x%x" % value)
        fault.setup = [("SPREAD_GRID", value)]
        fault.undo = [("SPREAD_GRID", vmd_env.SPREAD_GRID_RESET)]
        return fault

    # list contents
    if kind.startswith("run_"):
        return run_list_fault(world, kind[4:])
    if kind == "built_index":
        desc = vmd_env.run_built(groups=rng.random() < 0.5)
        fault = Fault("RUN_PAIRS built over fewer atoms", model.CAUSE_INDEX, desc, late=True)
        fault.pairs = env.model.list_npairs
        fault.atoms = np.arange(world.count)
        return fault
    if kind in ("import_index", "import_format", "import_record", "import_index_beat"):
        words, values = world.import_data(rng.choice((33, 96, 300)))
        position = rng.randrange(len(words))
        if kind == "import_index":
            words[position] = count + rng.randrange(0x3FFF - count)
            cause = model.CAUSE_INDEX
        elif kind == "import_format":
            words[position] = words[position] | (rng.randrange(1, 4) << CLASS_LSB)
            cause = model.CAUSE_LIST_FORMAT
        else:
            cause = model.CAUSE_AXI_READ
        desc = world.import_(words, values)
        if kind == "import_record":
            beat = desc.address + image.BEAT_BYTES * (position // image.RECORDS_PER_BEAT)
            env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        elif kind == "import_index_beat":
            beat = desc.index + image.BEAT_BYTES * (position // image.INDEX_WORDS_PER_BEAT)
            env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        return Fault("IMPORT_FORCES %s at %d of %d" % (kind, position, len(words)), cause, desc, late=True)

    # reads
    if kind == "read_list":
        desc, nlist = world.run(rng.randrange(200, 1500))
        beats = image.beats(2 * (2 * desc.count + desc.npairs))
        beat = desc.address + image.BEAT_BYTES * rng.randrange(beats)
        env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        return Fault("RUN_PAIRS list beat", model.CAUSE_AXI_READ, desc, late=True, pairs=desc.npairs,
                     atoms=list_atoms(nlist))
    if kind == "read_atoms":
        beat = world.atoms + image.BEAT_BYTES * rng.randrange(image.beats(world.count * image.ATOM_BYTES))
        env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        return Fault("LOAD_ATOMS beat", model.CAUSE_AXI_READ, world.load_atoms())
    if kind == "read_table":
        slot = rng.choice(SLOTS)
        address = scenario.write_slot(env.memory, env.alloc, world.table_set.segments(slot))
        beat = address + image.BEAT_BYTES * rng.randrange(image.beats(image.TABLE_BYTES))
        env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        return Fault("LOAD_TABLE %d beat" % slot, model.CAUSE_AXI_READ, image.load_table(slot, address), late=True)
    if kind == "read_types":
        nbytes = image.type_entry_count(world.system.ntypes) * image.TYPE_ENTRY_BYTES
        beat = world.types + image.BEAT_BYTES * rng.randrange(image.beats(nbytes))
        env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        return Fault("LOAD_TYPES beat", model.CAUSE_AXI_READ, world.load_types(), late=True)
    if kind == "read_ring":
        fault = Fault("descriptor beat", model.CAUSE_AXI_READ, world.run()[0] if rng.random() < 0.5 else
                      world.store(), ring_beat=True)
        return fault
    if kind in ("read_cells", "index_cells"):
        desc, buffers = world.build()
        beats = image.beats(4 * GRID.cells)
        beat = rng.randrange(beats)
        if kind == "read_cells":
            data = world.layout.table_image()
            buffers.cells = env.alloc.alloc(len(data))
            env.memory.write(buffers.cells, data)
            desc = vmd_env.build_descriptor(buffers)
            env.inject_read_error(buffers.cells + 64 * beat, buffers.cells + 64 * beat + 64, rng.choice(RESPONSES))
            cause = model.CAUSE_AXI_READ
        else:
            table = world.layout.table.copy()
            cell = rng.randrange(GRID.cells)
            first, size = (int(v) for v in table[cell])
            table[cell] = (count + 1 - size, size) if size else (count + rng.randrange(1, 100), 0)
            words = (table[:, 0] & 0xFFFF) | ((table[:, 1] & 0xFFFF) << 16)
            data = image.pad_beats(np.asarray(words, dtype="<u4").tobytes())
            buffers.cells = env.alloc.alloc(len(data))
            env.memory.write(buffers.cells, data)
            desc = vmd_env.build_descriptor(buffers)
            cause = model.CAUSE_INDEX
        return Fault("BUILD_LIST cell table %s" % kind, cause, desc, build=buffers)
    if kind in ("read_row", "format_row", "index_row"):
        atom = rng.randrange(world.count)
        rows = world.rows.copy()
        if kind == "format_row":
            rows[atom, rng.randrange(32)] = 3 << CLASS_LSB | rng.randrange(world.count)
            cause = model.CAUSE_LIST_FORMAT
        elif kind == "index_row":
            rows[atom, rng.randrange(32)] = rng.randrange(1, 3) << CLASS_LSB | (count + rng.randrange(100))
            cause = model.CAUSE_INDEX
        else:
            cause = model.CAUSE_AXI_READ
        excl = world.write_rows(rows)
        desc, buffers = world.build(rows=excl)
        if kind == "read_row":
            row = excl + vmd_env.EXCL_ROW_BYTES * atom
            env.inject_read_error(row, row + vmd_env.EXCL_ROW_BYTES, rng.choice(RESPONSES))
        return Fault("BUILD_LIST row of atom %d %s" % (atom, kind), cause, desc, build=buffers)
    if kind == "list_full":
        desc, buffers = world.build(capacity=rng.randrange(0, world.capacity // 2))
        return Fault("BUILD_LIST capacity %d" % buffers.capacity, vmd_env.CAUSE_LIST_FULL, desc, build=buffers)

    # writes
    if kind == "write_store":
        desc = world.store()
        size = scenario.store_size(world.count)
        beat = desc.address + image.BEAT_BYTES * rng.randrange(image.beats(size))
        env.inject_write_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        fault = Fault("STORE_FORCES beat", model.CAUSE_AXI_WRITE, desc, late=True)
        fault.cleared = (0, world.count) if desc.clear else None
        fault.written = ("store", desc)
        return fault
    if kind == "write_export":
        desc = world.export(count=rng.randrange(1, world.count + 1) if rng.random() < 0.5 else None)
        beat = desc.address + image.BEAT_BYTES * rng.randrange(image.beats(desc.count * image.RECORD_BYTES))
        env.inject_write_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        fault = Fault("EXPORT_FORCES beat", model.CAUSE_AXI_WRITE, desc, late=True)
        fault.cleared = (desc.first, desc.count) if desc.clear else None
        fault.written = ("export", desc)
        return fault
    if kind == "write_groups":
        desc = world.store_groups()
        beat = desc.address + image.BEAT_BYTES * rng.randrange(image.GROUP_BEATS)
        env.inject_write_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        fault = Fault("STORE_GROUPS beat", model.CAUSE_AXI_WRITE, desc, late=True)
        fault.written = ("groups", desc)
        return fault
    if kind == "write_build":
        desc, buffers = world.build()
        beat = rng.randrange(world.list_beats())
        low = buffers.list + image.BEAT_BYTES * beat
        env.inject_write_error(low, low + image.BEAT_BYTES * rng.randrange(1, 4), rng.choice(RESPONSES))
        return Fault("BUILD_LIST list beat %d" % beat, model.CAUSE_AXI_WRITE, desc, build=buffers)
    raise ValueError("no fault kind %s" % kind)


# Kinds that need the inputs loaded, and those that need some input missing
ERROR_KINDS = (
    "bad_opcode", "reserved", "reserved_built", "reserved_rows", "misaligned", "range", "range_grid",
    "range_spread_grid", "run_index_j", "run_index_i", "run_header", "run_class3", "run_short", "run_long",
    "run_lists", "import_index", "import_format", "import_record", "import_index_beat", "read_list",
    "read_atoms", "read_table", "read_types", "read_ring", "read_cells", "index_cells", "read_row", "format_row",
    "index_row", "list_full", "write_store", "write_export", "write_groups", "write_build",
)
NOT_LOADED_OPS = ("STORE_FORCES", "EXPORT_FORCES", "IMPORT_FORCES", "BUILD_LIST", "SPREAD_CHARGES", "RUN_PAIRS")


# -----------------------------------------------------------------------------
# Waiting
# -----------------------------------------------------------------------------
async def wait_status(env, done, timeout, what):
    start = env.cycle
    while True:
        status = await env.reg("STATUS")
        runs = (status & RUNS_MASK) >> RUNS_SHIFT
        assert runs <= 2, "STATUS shows %d runs in flight" % runs
        if done(status):
            return status
        assert env.cycle - start < timeout, "%s not reached within %d cycles (STATUS 0x%x)" % (what, timeout, status)
        await ClockCycles(env.dut.clk, POLL_CYCLES)


def idle(status):
    return not status & IDLE_BITS


def stopped(status):
    return status & model.STATUS_STOPPED and not status & RUNS_MASK


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def wrap48(values):
    values = np.asarray(values, dtype=object)
    return np.vectorize(lambda v: numeric.wrap(int(v), FORCE_BITS), otypes=[object])(values)


def check_accumulators(env, label, run_atoms=None, cleared=None):
    """Every accumulator row of the block against the model's.

    run_atoms are the atoms a run cut by its error may have added to: there the
    difference from the model must sum to zero modulo 2^48 on each axis, since
    every issued pair adds to both of its atoms. cleared is a (first, count)
    range that a store or export cut by a write error may have zeroed.
    """
    forces, overflow = env.read_accumulators()
    want, want_overflow, known = env.model.accumulators.read(env.model.capacity)
    wrong = np.any(forces != want, axis=1) | np.any((overflow != want_overflow) & known, axis=1)
    if cleared is not None:
        rows = slice(cleared[0], cleared[0] + cleared[1])
        zero = ~np.any(forces[rows], axis=1) & ~np.any(overflow[rows], axis=1)
        wrong[rows] &= ~zero
    if run_atoms is not None and len(run_atoms):
        delta = (forces.astype(object) - want.astype(object))
        outside = np.ones(len(forces), dtype=bool)
        outside[run_atoms] = False
        wrong &= outside
        total = [numeric.wrap(int(sum(delta[:, axis])), FORCE_BITS) for axis in range(3)]
        assert total == [0, 0, 0], "%s: the pairs issued before the stop add %s over all atoms, not zero" % (
            label, total)
    bad = np.flatnonzero(wrong)
    assert len(bad) == 0, "%s: accumulators differ at %d atoms, first %s: got %s %s, expected %s %s" % (
        label, len(bad), bad[:4].tolist(), forces[bad[:4]].tolist(), overflow[bad[:4]].astype(int).tolist(),
        want[bad[:4]].tolist(), want_overflow[bad[:4]].astype(int).tolist())


def expected_bytes(env, kind, desc, sums=None):
    """(address, bytes, overflow known) that a store, export or group store cut short would have written,
    from the model's state before it; sums are the group sums, None when the model does not know them."""
    m = env.model
    if kind == "store":
        forces, overflow, known = m.accumulators.read(m.atom_count)
        data = b"".join(image.record_bytes(f.tolist(), o) for f, o in zip(forces, overflow))
        data += bytes(-len(data) % image.BEAT_BYTES)
        return desc.address, data + image.trailer_bytes(m.energy_total, m.virial_total), known
    if kind == "export":
        forces, overflow, known = m.accumulators.read(desc.count, desc.first)
        data = b"".join(image.record_bytes(f.tolist(), o) for f, o in zip(forces, overflow))
        return desc.address, data, known
    if sums is None:
        return desc.address, None, None
    return desc.address, image.group_bytes(sums), None


def check_written(env, expected, writes, label):
    """Every byte that a store, export or group store cut short wrote must hold what it would have written.

    Record bytes whose overflow bit depends on the order of the adds are
    left out.
    """
    address, data, known = expected
    if data is None:
        return 0
    compared = 0
    for beat, strobe in writes:
        offset = beat - address
        if not 0 <= offset < len(data):
            continue
        got = env.ram.read(beat, image.BEAT_BYTES)
        for k in range(image.BEAT_BYTES):
            if not strobe >> k & 1 or offset + k >= len(data):
                continue
            if known is not None:
                record = (offset + k) // image.RECORD_BYTES
                if record < len(known) and (offset + k) % image.RECORD_BYTES == 24 and not known[record].all():
                    continue
            assert got[k] == data[offset + k], "%s: byte 0x%x written 0x%02x, expected 0x%02x" % (
                label, beat + k, got[k], data[offset + k])
            compared += 1
    return compared


async def check_counters(env, issue_low, issue_high, since, label):
    pipes = env.cfg["pipes"]
    counters = await env.read_counters()
    issue = counters["CNT_ISSUE"]
    assert issue_low <= issue <= issue_high, "%s: CNT_ISSUE %d, expected %d to %d" % (label, issue, issue_low,
                                                                                     issue_high)
    elapsed = env.cycle - since
    assert counters["CNT_BUSY"] <= elapsed + 16, "%s: CNT_BUSY %d in %d cycles" % (label, counters["CNT_BUSY"],
                                                                                  elapsed)
    assert counters["CNT_RUN"] <= counters["CNT_BUSY"], "%s: CNT_RUN %d above CNT_BUSY %d" % (
        label, counters["CNT_RUN"], counters["CNT_BUSY"])
    assert issue <= pipes * counters["CNT_RUN"], "%s: CNT_ISSUE %d in %d run cycles" % (label, issue,
                                                                                       counters["CNT_RUN"])
    for name in ("CNT_STALL_BANK", "CNT_STALL_EMPTY", "CNT_STALL_CREDIT"):
        assert counters[name] <= pipes * counters["CNT_BUSY"], "%s: %s %d in %d busy cycles" % (
            label, name, counters[name], counters["CNT_BUSY"])
    return counters


def run_pairs(descs, env):
    total = 0
    for desc in descs:
        if desc.opcode == image.OP_RUN_PAIRS:
            total += env.model.list_npairs if desc.flag(builder.BUILT_BIT) else desc.npairs
    return total


def check_exports(env, state):
    for export in env.model.exports[state["exports"]:]:
        count = export.count
        data = env.ram.read(export.address, count * image.RECORD_BYTES)
        forces, overflow, upper = image.parse_records(data, count)
        bad = np.flatnonzero(np.any(forces != export.forces, axis=1)
                             | np.any((overflow != export.overflow) & export.overflow_known, axis=1))
        assert len(bad) == 0, "export of %d from %d: records %s differ: got %s expected %s" % (
            count, export.first, bad[:4].tolist(), forces[bad[:4]].tolist(), export.forces[bad[:4]].tolist())
        assert not np.any(upper), "export record bits 255:195 not zero"
    state["exports"] = len(env.model.exports)


def check_builds(env, builds):
    for buffers in builds:
        if any(b.address == buffers.list for b in env.model.builds):
            vmd_env.check_list_memory(env, buffers)


REGISTERS = ("RING_HEAD", "COMPLETED", "IRQ_STATUS", "ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI", "FLAGS", "LOADED",
             "ATOM_COUNT", "STATUS", "ENERGY_LO", "ENERGY_HI", "LIST_NLISTS", "LIST_NPAIRS", "RING_TAIL")


# -----------------------------------------------------------------------------
# Episodes
# -----------------------------------------------------------------------------
class FaultRunner:
    """Random rings with one fault each, the checks of the stop, and the recovery."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.world = World(env, seed)
        self.cover = self.world.cover
        self.watch = self.world.watch
        self.state = {"exports": 0}
        self.since = 0
        self.issue = [0, 0]
        self.episodes = []

    async def start(self):
        await self.world.registers()
        await self.env.setup_ring(size=self.rng.choice((16, 32, 64)))
        await self.clean(0)

    async def clear_counters(self):
        await self.env.write_reg("CNT_CTRL", 1)
        self.since = self.env.cycle
        self.issue = [0, 0]

    # -------------------------------------------------------------------------
    # Hand-over
    # -------------------------------------------------------------------------
    async def hand_over(self, descs, model_stop=None):
        """Doorbells of random chunks, most while the block is busy; model_stop as for env.submit."""
        env, rng = self.env, self.rng
        placed = []
        while len(placed) < len(descs):
            size = rng.choice((1, 2, 3, 5, 8, 16))
            chunk = descs[len(placed):len(placed) + size]
            await env.wait_ring_room(len(chunk))
            stop = None
            if model_stop is not None:
                stop = model_stop - len(placed)
                if stop >= len(chunk):
                    stop = None
                elif stop < 0:
                    stop = 0
            new = await env.submit(chunk, model_stop=stop)
            for index, desc in zip(new, chunk):
                env.log.info("cycle %d ring %d %s", env.cycle, index, desc)
            placed += new
            if env.model.stopped:
                break
            gap = rng.choice((0, 0, rng.randrange(1, 40), rng.randrange(100, 600)))
            if gap:
                await ClockCycles(env.dut.clk, gap)
        return placed

    # -------------------------------------------------------------------------
    # Clean phase
    # -------------------------------------------------------------------------
    async def clean(self, length):
        """Reloads where needed, then a random ring whose every result is compared."""
        env, world = self.env, self.world
        await self.clear_counters()
        descs = world.missing_loads()
        more, builds = world.clean(length)
        descs += more + [world.store(), world.store_groups(), image.fence(True)]
        mark = self.env.cycle
        await self.hand_over(descs)
        assert env.model.err_cause == 0, "model stopped in a clean phase: %s" % model.CAUSE_NAMES[
            env.model.err_cause]
        self.cover.ring(descs)
        self.issue = [x + run_pairs(descs, env) for x in self.issue]
        await wait_status(env, lambda s: idle(s) or s & model.STATUS_STOPPED, self.timeout(descs), "clean ring")
        status = await env.reg("STATUS")
        if status & model.STATUS_STOPPED:
            cause = await env.reg("ERR_CAUSE")
            raise AssertionError("clean ring stopped with %s at 0x%x" % (
                model.CAUSE_NAMES.get(cause, cause), (await env.reg("ERR_ADDR_HI")) << 32
                | await env.reg("ERR_ADDR_LO")))
        await self.check_all("clean ring")
        await check_counters(env, self.issue[0], self.issue[1], self.since, "clean ring")
        check_builds(env, builds)
        self.port_rows(mark)
        if env.model.irq_status:
            await env.clear_irq(env.model.irq_status)
        env.log.info("clean ring of %d descriptors, %d pairs, done at cycle %d", len(descs),
                     run_pairs(descs, env), env.cycle)

    def port_rows(self, since):
        watch = self.watch
        if watch.beside("list", "grid", since):
            self.cover.hit("spread_beside_run")
        if any(watch.beside(kind, "grid", since) for kind in ("store", "export", "import")):
            self.cover.hit("spread_beside_store")
        if watch.beside("groups", "grid", since):
            self.cover.hit("spread_beside_groups")

    async def check_all(self, label):
        env = self.env
        env.check_stores()
        check_exports(env, self.state)
        for name in REGISTERS + ("RUNS_STARTED",):
            await env.check_reg(name)
        assert int(env.dut.irq.value) == int(env.model.irq), "%s: irq pin differs from the model" % label

    def timeout(self, descs):
        loads = sum(1 for d in descs if d.opcode in LOAD_OPS)
        others = len(descs) - loads
        builds = sum(1 for d in descs if d.opcode == builder.OP_BUILD_LIST)
        return env_timeout(self.env, run_pairs(descs, self.env), loads, others, builds)

    # -------------------------------------------------------------------------
    # Error stop
    # -------------------------------------------------------------------------
    async def error(self, kind, before=None, after=None):
        """A random ring, one failing descriptor drawn by kind, its stop checked in full, then an abort."""
        env, world, rng = self.env, self.world, self.rng
        await self.clear_counters()
        prefix, builds = world.clean(rng.randrange(0, 4) if before is None else before)
        if kind == "built_index":
            if env.model.built is None:
                desc, buffers = world.build()
                await self.flush([desc], [buffers])
            prefix, builds = [world.load_atoms(rng.randrange(1, world.count))], []
        fault = make_fault(world, kind)
        if fault.setup:
            prefix, builds = [], []
        for name, value in fault.setup:
            await env.write_reg(name, value)
        tail = world.clean(rng.randrange(0, 3) if after is None else after)[0] + [world.store(), image.fence(True)]
        if fault.ring_beat:
            await self.flush(prefix, builds)
            if env.ring.tail % 2:
                await self.flush([image.fence(False)], [])
            await wait_status(env, idle, STOP_TIMEOUT, "idle before a descriptor beat error")
            prefix = []
            beat = env.ring.address(env.ring.tail)
            env.inject_read_error(beat, beat + image.BEAT_BYTES, rng.choice(RESPONSES))
        descs = prefix + [fault.desc] + tail
        at = len(prefix)

        # later spreads may be taken before a late error, and then are sent in full
        placed = await self.hand_over(descs)
        model_ = env.model
        label = "%s (%s)" % (fault.label, kind)
        assert model_.err_cause == fault.cause, "%s: the model gives %s, the fault wants %s" % (
            label, model.CAUSE_NAMES[model_.err_cause], model.CAUSE_NAMES[fault.cause])
        assert model_.err_addr == env.ring.address(placed[at]), "%s: the model stops at another descriptor" % label
        if fault.late:
            for desc in descs[at + 1:len(placed)]:
                if desc.opcode == spread.OP_SPREAD_CHARGES:
                    env.grid.expect_spread(world.system.frac, world.system.charges, desc.first, desc.count,
                                           model_.regs["SPREAD_GRID"])
                    # sent in full, so it completes and the next FENCE counts it
                    model_.since_fence += 1
        self.cover.ring(descs, at)
        self.cover.cause(fault.desc.opcode, fault.cause)
        following = descs[at + 1] if len(placed) > at + 1 else None
        next_run = following is not None and following.opcode == image.OP_RUN_PAIRS and \
            fault.desc.opcode == image.OP_RUN_PAIRS
        issue_before = run_pairs(descs[:at], env)
        extra = (fault.pairs or 0) + (run_pairs([following], env) if next_run else 0)
        self.issue = [self.issue[0] + issue_before, self.issue[1] + issue_before + extra]
        writes = len(env.write_log)
        spreads_held = any(d.opcode == spread.OP_SPREAD_CHARGES for d in descs[:at])

        # the stop
        await wait_status(env, stopped, self.timeout(descs), "error stop of %s" % label)
        env.expect(env.ram.write_if.outstanding == 0, "%s: stop reported with write responses still due" % label)
        assert env.grid.pending() == sum(len(p.beats) - p.received for p in env.grid.packets if p.cut), (
            "%s: error reported with grid beats of earlier spreads still to come" % label)
        if spreads_held:
            self.cover.hit("error_spread_held")
        if env.model.built is not None and fault.desc.opcode != builder.OP_BUILD_LIST:
            self.cover.hit("error_held")
        if fault.desc.opcode == image.OP_IMPORT_FORCES:
            self.cover.hit("import_error")
        seen = await env.reg("ERR_CAUSE")
        assert seen == fault.cause, "%s: ERR_CAUSE %s, expected %s" % (label, model.CAUSE_NAMES.get(seen, seen),
                                                                     model.CAUSE_NAMES[fault.cause])
        env.check_stores()
        check_exports(env, self.state)
        check_builds(env, builds)
        if fault.build is not None:
            vmd_env.check_list_memory(env, fault.build)
        started = await env.reg("RUNS_STARTED")
        if fault.desc.opcode == image.OP_RUN_PAIRS and fault.late:
            # the failing run may stop before it starts and the run after it may start first
            low, high = model_.runs_started - 1, model_.runs_started + int(next_run)
            assert low <= started <= high, "%s: RUNS_STARTED %d, expected %d to %d" % (label, started, low, high)
            model_.runs_started = started
        for name in REGISTERS + ("RUNS_STARTED",):
            await env.check_reg(name)
        await check_counters(env, self.issue[0], self.issue[1], self.since, label)
        run_atoms = None
        if fault.atoms is not None:
            run_atoms = fault.atoms
            if next_run:
                run_atoms = np.arange(world.count)
        check_accumulators(env, label, run_atoms, fault.cleared)
        compared = 0
        if fault.written is not None:
            kind_written, desc = fault.written
            sums = None
            if kind_written == "groups":
                result = model_.group_stores[-1]
                sums = result.sums if result.known else None
            expected = expected_bytes(env, kind_written, desc, sums)
            compared = check_written(env, expected, env.write_log[writes:], label)
        for desc in descs[at + 1:]:
            self.untouched_after(desc, label)
        env.log.info("%s: %s at ring index %d reported, %d bytes of the cut write compared", label,
                     model.CAUSE_NAMES[fault.cause], placed[at], compared)

        # abort and recovery
        await env.clear_irq(model.IRQ_ERROR)
        if env.model.built is not None:
            self.cover.hit("abort_held")
        await self.abort_and_settle(label)
        env.clear_errors()
        for name, value in fault.undo:
            await env.write_reg(name, value)
        self.episodes.append(("error", kind, fault.label, model.CAUSE_NAMES[fault.cause]))
        return fault

    def untouched_after(self, desc, label):
        """A store, export, group store or build behind the failing descriptor writes nothing."""
        env, world = self.env, self.world
        op = desc.opcode
        if op == image.OP_STORE_FORCES:
            size = scenario.store_size(world.count)
        elif op == image.OP_EXPORT_FORCES:
            size = image.export_bytes(desc.count)
        elif op == image.OP_STORE_GROUPS:
            size = image.GROUP_BYTES
        elif op == builder.OP_BUILD_LIST:
            size = 2 * (desc.count)
        else:
            return
        assert world.untouched(desc.address, size), "%s: %s behind the failing descriptor wrote memory" % (
            label, image.OPCODE_NAMES.get(op, "BUILD_LIST"))

    async def flush(self, descs, builds):
        """Hand over descs with a FENCE and wait for it, all compared."""
        env = self.env
        if not descs:
            return
        descs = descs + [image.fence(True)]
        await self.hand_over(descs)
        assert env.model.err_cause == 0
        self.issue = [x + run_pairs(descs, env) for x in self.issue]
        # a FENCE of descs may raise the interrupt before the last one, so wait for idle
        await wait_status(env, idle, self.timeout(descs), "flush")
        await env.check_reg("IRQ_STATUS")
        await env.clear_irq(env.model.irq_status)
        env.check_stores()
        check_exports(env, self.state)
        check_builds(env, builds)

    async def abort_and_settle(self, label, runs_cut=0):
        env = self.env
        await env.abort(runs_cut)
        await wait_status(env, lambda s: not s & model.STATUS_ABORT_BUSY, ABORT_TIMEOUT, "abort of %s" % label)
        env.grid.settle_abort()
        for name in REGISTERS:
            await env.check_reg(name)
        forces, overflow = env.read_accumulators()
        assert not forces.any() and not overflow.any(), "%s: accumulators not zero after the abort" % label
        await env.clear_irq(env.model.irq_status)

    # -------------------------------------------------------------------------
    # NOT_LOADED: a load cut by a read error, then a descriptor that needs it
    # -------------------------------------------------------------------------
    async def not_loaded(self, what):
        env, world, rng = self.env, self.world, self.rng
        if what == "atoms":
            await self.error("read_atoms")
            assert not env.model.atoms_loaded
            op = rng.choice(NOT_LOADED_OPS)
            makers = {"STORE_FORCES": world.store, "EXPORT_FORCES": lambda: image.export_forces(
                          world.canary(64), 0, 1, True),
                      "IMPORT_FORCES": world.import_, "BUILD_LIST": lambda: world.build()[0],
                      "SPREAD_CHARGES": lambda: world.spread(0, 1),
                      "RUN_PAIRS": lambda: world.run()[0]}
            desc = makers[op]()
        elif what == "types":
            await self.error("read_types")
            desc = world.run()[0]
        elif what == "slot":
            await self.error("read_table")
            desc = world.run()[0]
        elif what == "list":
            if env.model.built is not None:
                await self.error("list_full", before=0, after=0)
            desc = vmd_env.run_built(groups=rng.random() < 0.5)
        else:
            raise ValueError(what)
        fault = Fault("%s without %s" % (image.OPCODE_NAMES.get(desc.opcode, "BUILD_LIST"), what),
                      model.CAUSE_NOT_LOADED, desc)
        await self.stop_on(fault)

    async def stop_on(self, fault):
        """Stop on a prepared fault with no ring around it."""
        env = self.env
        await self.clear_counters()
        descs = [image.fence(False), fault.desc, image.fence(True)]
        placed = await self.hand_over(descs)
        assert env.model.err_cause == fault.cause, "%s: the model gives %s" % (fault.label, model.CAUSE_NAMES[
            env.model.err_cause])
        self.cover.cause(fault.desc.opcode, fault.cause)
        await wait_status(env, stopped, STOP_TIMEOUT, "stop of %s" % fault.label)
        for name in REGISTERS + ("RUNS_STARTED",):
            await env.check_reg(name)
        check_accumulators(env, fault.label)
        self.untouched_after(fault.desc, fault.label)
        await env.clear_irq(model.IRQ_ERROR)
        await self.abort_and_settle(fault.label)
        self.episodes.append(("error", "not_loaded", fault.label, "NOT_LOADED"))
        env.log.info("%s: NOT_LOADED reported", fault.label)

    # -------------------------------------------------------------------------
    # Abort in mid-descriptor
    # -------------------------------------------------------------------------
    def target_descriptor(self, target):
        """The long descriptor that an abort or a reset is placed in."""
        world, rng = self.world, self.rng
        if target in ("run", "run_groups"):
            return world.run(rng.randrange(3000, 6000), groups=target == "run_groups")[0]
        if target == "build":
            return world.build()[0]
        if target == "spread":
            return world.spread(0, world.count)
        if target == "export":
            return world.export(0, world.count)
        if target == "import":
            return world.import_(*world.import_data(2000))
        if target == "store_groups":
            return world.store_groups()
        if target == "store":
            return world.store()
        if target == "load":
            return rng.choice([world.load_atoms(), world.load_table(rng.choice(SLOTS)), world.load_types()])
        raise ValueError(target)

    async def abort(self, target):
        """An abort while the target descriptor is under way, then a check of the drained state."""
        env, world, rng = self.env, self.world, self.rng
        prefix = world.clean(rng.randrange(0, 4))[0]
        label = "abort in mid-%s" % target
        writes = len(env.write_log)
        hold = None
        desc = self.target_descriptor(target)
        # a spread holds back only loads, builds and fences, so a FENCE keeps the store behind it
        behind = world.store()
        wait = [image.fence(False)] if target == "spread" else []
        descs = prefix + [desc] + wait + [behind, world.store_groups(), image.fence(True)]
        at = len(prefix)
        await self.flush(prefix, [])
        self.cover.ring(prefix)
        await self.clear_counters()
        held = env.model.built is not None
        model_ = env.model
        old = (model_.atom_count, model_.atoms_loaded, list(model_.slot_loaded), model_.types_loaded)
        if target == "spread":
            env.grid.ready_random(0.5)
            env.grid.expect_spread(world.system.frac, world.system.charges, desc.first, desc.count,
                                   model_.regs["SPREAD_GRID"])
        if target == "store_groups":
            channel = env.ram.write_if.w_channel
            hold = channel._pause_generator
            channel.clear_pause_generator()
            channel.pause = True
        mark = env.cycle
        await env.submit(descs[at:], model_stop=0)
        await self.wait_under_way(target, desc, mark)
        if target == "spread":
            env.grid.ready_low()
            await env.grid.wait_presented(4000)
            await ClockCycles(env.dut.clk, rng.randrange(1, 60))
            self.cover.hit("abort_spread_held")
        issued = await env.reg("CNT_ISSUE")
        expected = None
        if target in ("store", "export", "store_groups"):
            sums = model_.group_sums if model_.group_known else None
            expected = expected_bytes(env, {"store_groups": "groups"}.get(target, target), desc, sums)
        await env.abort()
        if rng.random() < 0.5:
            # a second abort and a doorbell while the first drains are ignored and kept
            status = await env.reg("STATUS")
            if status & model.STATUS_ABORT_BUSY:
                await env.raw_write("CTRL", 1)
                if (await env.reg("STATUS")) & model.STATUS_ABORT_BUSY:
                    self.cover.hit("abort_in_abort")
        if target == "spread":
            await ClockCycles(env.dut.clk, 100)
            assert (await env.reg("STATUS")) & model.STATUS_ABORT_BUSY, "abort ended with a grid beat waiting"
            env.grid.ready_random(0.5)
        if hold is not None:
            await ClockCycles(env.dut.clk, rng.randrange(1, 200))
            env.ram.write_if.w_channel.pause = False
            env.ram.write_if.w_channel.set_pause_generator(hold)
        await wait_status(env, lambda s: not s & model.STATUS_ABORT_BUSY, ABORT_TIMEOUT, label)
        env.grid.settle_abort()

        # what the abort may leave open, read from the block within its legal values
        started = await env.reg("RUNS_STARTED")
        low = model_.runs_started
        high = low + (1 if target in ("run", "run_groups") else 0)
        assert low <= started <= high, "%s: RUNS_STARTED %d, expected %d to %d" % (label, started, low, high)
        model_.runs_started = started
        if target == "build":
            self.cover.hit("abort_build")
            model_.built = None
        elif held:
            self.cover.hit("abort_held")
        if target in ("export", "import"):
            self.cover.hit("abort_export_import")
        if target in ("run_groups", "store_groups"):
            self.cover.hit("abort_groups")
        if target == "load":
            await self.settle_load(desc, old, label)
        if env.ring is not None:
            env.ring.restart()
        for name in REGISTERS:
            await env.check_reg(name)
        forces, overflow = env.read_accumulators()
        assert not forces.any() and not overflow.any(), "%s: accumulators not zero after the abort" % label
        if target != "load":
            assert world.untouched(behind.address, scenario.store_size(world.count)), (
                "%s: the STORE_FORCES behind the cut descriptor wrote memory" % label)
        if expected is not None:
            compared = check_written(env, expected, env.write_log[writes:], label)
            env.log.info("%s: %d bytes written before the abort compared", label, compared)
        self.issue = [self.issue[0] + issued, self.issue[1] + run_pairs(descs[at:at + 1], env)]
        await check_counters(env, self.issue[0], self.issue[1], self.since, label)
        await env.clear_irq(env.model.irq_status)
        env.log.info("%s: abort after %d cycles, %d pairs issued", label, env.cycle - mark, issued)
        self.episodes.append(("abort", target))

        # the clean phase must show zero group sums and a clean store of the cleared accumulators
        zeros = await env.store_groups(clear=False)
        assert not any(zeros), "%s: group sums not zero after the abort" % label

    async def wait_under_way(self, target, desc, since):
        """Wait until the ports show the target at work, then a random number of cycles more."""
        env, rng = self.env, self.rng
        timeout = STOP_TIMEOUT
        start = env.cycle
        if target in ("run", "run_groups"):
            while await env.reg("CNT_ISSUE") < rng.randrange(1, desc.npairs // 2):
                assert env.cycle - start < timeout, "the run did not issue"
                await ClockCycles(env.dut.clk, 16)
            return
        if target == "spread":
            await env.grid.wait_beats(len(env.grid.transfers) + rng.randrange(1, 4 * desc.count // 2), timeout)
            return
        name = {"build": "build", "export": "export", "import": "import", "store_groups": "groups",
                "store": "store", "load": None}[target]
        if name is None:
            await ClockCycles(env.dut.clk, rng.randrange(20, 400))
            return
        while self.watch.window(name, since) is None:
            assert env.cycle - start < timeout, "%s did not reach the ports" % target
            await ClockCycles(env.dut.clk, 4)
        if target != "store_groups":
            await ClockCycles(env.dut.clk, rng.randrange(0, 80))

    async def settle_load(self, desc, old, label):
        """After an abort in mid-load: the load completed, was cut and marked not loaded, or never started."""
        env, m = self.env, self.env.model
        loaded = await env.reg("LOADED")
        atom_count = await env.reg("ATOM_COUNT")
        if desc.opcode == image.OP_LOAD_ATOMS:
            assert atom_count in (old[0], desc.count), "%s: ATOM_COUNT %d" % (label, atom_count)
            m.atom_count = atom_count
            m.atoms_loaded = bool(loaded & 1)
            if m.atoms_loaded:
                assert atom_count == desc.count or old[1], "%s: atoms loaded with ATOM_COUNT %d" % (label, atom_count)
        elif desc.opcode == image.OP_LOAD_TABLE:
            m.slot_loaded[desc.arg] = bool(loaded >> (8 + desc.arg) & 1)
        else:
            m.types_loaded = bool(loaded & 2)
            if m.types_loaded:
                m.ntypes = (loaded >> 16) & 0x7F

    # -------------------------------------------------------------------------
    # Abort at a random cycle of a random ring
    # -------------------------------------------------------------------------
    async def abort_anywhere(self, length):
        """An abort at a random cycle of a random ring; what completed is read back within its bounds."""
        env, world, rng = self.env, self.world, self.rng
        await self.clear_counters()
        descs, _ = world.clean(length, builds=False)
        descs += [world.store(), image.fence(True)]
        m = env.model
        before = dict(completed=m.completed, since=m.since_fence, runs=m.runs_started, built=m.built is not None)
        for desc in descs:
            if desc.opcode == spread.OP_SPREAD_CHARGES:
                env.grid.expect_spread(world.system.frac, world.system.charges, desc.first, desc.count,
                                       m.regs["SPREAD_GRID"])
        await env.submit(descs, model_stop=0)
        cycles = rng.randrange(10, 6000)
        await ClockCycles(env.dut.clk, cycles)
        await env.abort()
        if rng.random() < 0.5:
            status = await env.reg("STATUS")
            if status & model.STATUS_ABORT_BUSY:
                await env.raw_write("CTRL", 1)
                if (await env.reg("STATUS")) & model.STATUS_ABORT_BUSY:
                    self.cover.hit("abort_in_abort")
        await wait_status(env, lambda s: not s & model.STATUS_ABORT_BUSY, ABORT_TIMEOUT, "abort at random")
        env.grid.settle_abort()

        # bounds of what the cut ring may have done
        runs = sum(1 for d in descs if d.opcode == image.OP_RUN_PAIRS)
        started = await env.reg("RUNS_STARTED")
        assert before["runs"] <= started <= before["runs"] + runs, "RUNS_STARTED %d after %d runs handed" % (
            started, runs)
        m.runs_started = started
        completed = await env.reg("COMPLETED")
        fences = sum(1 for d in descs if d.opcode == image.OP_FENCE)
        assert before["completed"] <= completed <= before["completed"] + before["since"] + len(descs), (
            "COMPLETED %d, was %d" % (completed, before["completed"]))
        m.completed = completed
        if completed != before["completed"] and any(d.opcode == image.OP_FENCE and d.irq for d in descs):
            m.irq_status |= await env.reg("IRQ_STATUS") & model.IRQ_FENCE
        loaded = await env.reg("LOADED")
        for slot in SLOTS:
            m.slot_loaded[slot] = bool(loaded >> (8 + slot) & 1)
        m.flags = await env.reg("FLAGS")
        for name in REGISTERS:
            await env.check_reg(name)
        forces, overflow = env.read_accumulators()
        assert not forces.any() and not overflow.any(), "accumulators not zero after an abort at random"
        await env.clear_irq(m.irq_status)
        env.log.info("abort %d cycles into a ring of %d descriptors: COMPLETED %d, RUNS_STARTED %d", cycles,
                     len(descs), completed, started)
        self.episodes.append(("abort", "random"))

        # the FENCE count carried over is read back at the first FENCE
        m.since_fence = 0
        await self.hand_over([image.fence(True)])
        await wait_status(env, idle, 4000, "fence after an abort")
        carried = await env.reg("COMPLETED") - m.completed
        assert 0 <= carried <= len(descs) + before["since"], "the first FENCE after an abort adds %d" % carried
        m.completed += carried
        await env.check_reg("COMPLETED")
        await env.clear_irq(m.irq_status)

    # -------------------------------------------------------------------------
    # Reset in mid-traffic
    # -------------------------------------------------------------------------
    async def reset(self, target):
        """A reset while the target is under way, an access in the first cycle after it, then the reloads."""
        env, world, rng = self.env, self.world, self.rng
        await self.clear_counters()
        label = "reset in mid-%s" % target
        prefix = world.clean(rng.randrange(0, 3))[0]
        await self.flush(prefix, [])
        desc = self.target_descriptor(target)
        descs = [desc, world.store(), image.fence(True)]
        if target == "spread":
            env.grid.ready_random(0.5)
            env.grid.expect_spread(world.system.frac, world.system.charges, desc.first, desc.count,
                                   env.model.regs["SPREAD_GRID"])
        mark = env.cycle
        await env.submit(descs, model_stop=0)
        await self.wait_under_way(target, desc, mark)
        if target == "spread":
            self.cover.hit("reset_spread_held")
        if target == "build":
            self.cover.hit("reset_build")

        access = rng.choice(("read_id", "read_status", "write_irq_enable", "write_ring_base"))
        base = env.ring.base

        async def first_access():
            if access == "read_id":
                return await env.axil.read(model.OFFSET["ID"], 4)
            if access == "read_status":
                return await env.axil.read(model.OFFSET["STATUS"], 4)
            if access == "write_irq_enable":
                return await env.axil.write(model.OFFSET["IRQ_ENABLE"], (7).to_bytes(4, "little"))
            return await env.axil.write(model.OFFSET["RING_BASE_LO"], (base & 0xFFFFFFFF).to_bytes(4, "little"))

        task, handshake = await env.reset(cycles=rng.randrange(2, 20), first_access=first_access)
        resp = await task
        if access.startswith("read"):
            assert handshake["ar"], "%s: first-cycle read not accepted in that cycle" % label
            value = int.from_bytes(resp.data, "little")
            assert resp.resp == AxiResp.OKAY
            if access == "read_id":
                assert value == 0x564D4401, "%s: ID 0x%x in the first cycle" % (label, value)
            else:
                assert value & model.STATUS_SWEEP and not value & ~(model.STATUS_SWEEP | model.STATUS_BUSY), (
                    "%s: STATUS 0x%x in the first cycle" % (label, value))
        else:
            assert handshake["aw"] and handshake["w"], "%s: first-cycle write not accepted in that cycle" % label
            assert resp.resp == AxiResp.OKAY
            if access == "write_irq_enable":
                env.model.write(model.OFFSET["IRQ_ENABLE"], 7)
            else:
                env.model.write(model.OFFSET["RING_BASE_LO"], base & 0xFFFFFFFF)

        # a ring and doorbell written during the sweep, honoured when it ends
        await env.write_reg("IRQ_ENABLE", model.IRQ_FENCE | model.IRQ_ERROR | model.IRQ_ABORT)
        await env.setup_ring(size=rng.choice((16, 32, 64)), base=base if access == "write_ring_base" else None)
        sweeping = (await env.reg("STATUS")) & model.STATUS_SWEEP
        await env.submit([image.fence(False), image.fence(True)])
        if sweeping and (await env.reg("STATUS")) & model.STATUS_SWEEP:
            self.cover.hit("tail_in_sweep")
        await env.wait_fence(4000)
        for offset, (name, access_type, _, _) in model.REGISTERS.items():
            if name in model.COUNTERS:
                if name != "CNT_BUSY":
                    assert await env.reg(name) == 0, "%s: %s not zero after reset" % (label, name)
                continue
            await env.check_reg(name)
        await world.registers()
        self.episodes.append(("reset", target, access))
        env.log.info("%s: first access %s", label, access)
        self.state["exports"] = len(env.model.exports)


def env_timeout(env, pairs, loads, others, builds):
    return env.step_timeout(pairs, 600 * loads + 300 * others) + 60000 * builds
