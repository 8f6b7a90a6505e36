# =============================================================================
# test_force_pipe.py : force pipeline against a pair arithmetic reference
# =============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from vmd_model.defs import read_defs
from vmd_model import numeric


# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
PIPE_LAT = read_defs()["PIPE_LAT"]
GROUP_LAT = read_defs()["GROUP_LAT"]
ITOT_DEPTH = 4

ATOM_W = 14
META_CLASS_LSB = 14
META_IS_I = 16
META_LIST_END = 17
META_LTAG = 18
META_RTAG = 19
META_BUBBLE = 20

CON_FX_LSB = 14
FORCE_W = 48
CON_FLAGS_LSB = 158

RUN_BOX_LSB = (0, 32, 64)
RUN_CUTOFF2_LSB = 96
RUN_FLOOR_LSB = 128
RUN_CMAP_LSB = 160
RUN_ENERGY_BIT = 184
RUN_VIRIAL_BIT = 185
RUN_TOP_LSB = 186
RUN_NTYPES_LSB = 192
RUN_BOX_BX_LSB = 199
RUN_BOX_CX_LSB = 231
RUN_BOX_CY_LSB = 263
RUN_TILT_LSB = (RUN_BOX_BX_LSB, RUN_BOX_CX_LSB, RUN_BOX_CY_LSB)
RUN_GROUPS_BIT = 295
RUN_SET_W = 296

CMAP_RESET = 0x5F3015
VIRIAL_AXES = ((0, 0), (1, 1), (2, 2), (0, 1), (0, 2), (1, 2))
LANE_SLOTS = ((0, 4), (1, 5), (2, 3, 6, 7))

M32 = (1 << 32) - 1
M48 = (1 << 48) - 1
M64 = (1 << 64) - 1

REC_GROUP_LSB = 102
GROUP_PAIR_ORDER = ((0, 0), (0, 1), (0, 2), (0, 3), (1, 1), (1, 2), (1, 3), (2, 2), (2, 3),
                    (3, 3))
GROUP_SUMS = 20


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def limit(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def in_range(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


# -----------------------------------------------------------------------------
# Pair arithmetic, interface specification section 7
# -----------------------------------------------------------------------------
class Run:
    """Run registers as firmware writes them, plus the derived T and F. The
    tilt holds BOX_BX, BOX_CX and BOX_CY as signed values."""

    def __init__(self, box, cutoff2, floor2, cmap, energy, virial, ntypes, tilt=(0, 0, 0),
                 groups=0):
        self.box = tuple(box)
        self.groups = groups
        self.tilt = tuple(tilt)
        self.cutoff2 = cutoff2
        self.floor2 = floor2
        self.cmap = cmap
        self.energy = energy
        self.virial = virial
        self.ntypes = ntypes
        self.top = (cutoff2 - 1).bit_length()
        self.floor = max(min(floor2, (1 << self.top) - 1), 1 << (self.top - 8))

    def word(self):
        value = 0
        for axis in range(3):
            value |= self.box[axis] << RUN_BOX_LSB[axis]
        value |= self.cutoff2 << RUN_CUTOFF2_LSB
        value |= self.floor << RUN_FLOOR_LSB
        value |= self.cmap << RUN_CMAP_LSB
        value |= self.energy << RUN_ENERGY_BIT
        value |= self.virial << RUN_VIRIAL_BIT
        value |= self.groups << RUN_GROUPS_BIT
        value |= self.top << RUN_TOP_LSB
        value |= self.ntypes << RUN_NTYPES_LSB
        for axis in range(3):
            value |= (self.tilt[axis] & M32) << RUN_TILT_LSB[axis]
        return value


class Atom:
    def __init__(self, x, y, z, kind, charge):
        self.pos = (x & M32, y & M32, z & M32)
        self.kind = kind
        self.charge = charge
        self.group = 0

    def record(self):
        return (self.pos[0] | self.pos[1] << 32 | self.pos[2] << 64 | self.kind << 96
                | self.group << REC_GROUP_LSB | (self.charge & 0xFFFF) << 112)


class Result:
    def __init__(self):
        self.force = [0, 0, 0]
        self.sat = [0, 0, 0]
        self.energy = 0
        self.virial = [0] * 6
        self.clamp = 0
        self.inside = False
        self.scalar = 0
        self.energy_limited = False
        self.lane_limit = False
        self.sum_limit = False


def cubic_eval(cubic, t):
    c = [signed(cubic >> (28 * k), 28) for k in range(4)]
    shift = (cubic >> 112) & 63
    h = c[3]
    for k in (2, 1, 0):
        h = signed(c[k] + ((h * t) >> 16), 32)
    return h, shift


class Reference:
    """Bit-exact pair results written from the arithmetic section."""

    def __init__(self, tables, types):
        self.tables = tables  # slot -> list of 256 segment words
        self.types = types  # index -> 64-bit entry

    def pair(self, atom_i, atom_j, pair_class, run):
        res = Result()
        if any(run.tilt):
            # A skewed box takes its pair vector from the project model
            dist, sign, r2 = numeric.geometry(atom_i.pos, atom_j.pos, run.box, run.tilt)
        else:
            dist = []
            sign = []
            for axis in range(3):
                u = (atom_i.pos[axis] - atom_j.pos[axis]) & M32
                s = u >> 31
                m = (1 << 32) - u if s else u
                dist.append((m * run.box[axis]) >> 32)
                sign.append(s)
            if any(d >= 1 << 28 for d in dist):
                r2 = M32
            else:
                r2 = min(sum((d * d) >> 24 for d in dist), M32)
        if r2 >= run.cutoff2:
            return res
        res.inside = True

        base = run.top - 8
        floor = run.floor
        q = r2
        if r2 < floor:
            res.clamp = 1
            q = floor
        p = q.bit_length() - 1
        seg = 32 * (p - base) + ((q >> (p - 5)) % 32)
        w = p - 5
        rem = q % (1 << w)
        t = rem >> (w - 16) if w >= 16 else rem << (16 - w)

        byte = (run.cmap >> (8 * pair_class)) & 0xFF if pair_class < 3 else 0
        lanes = (
            (byte & 1, LANE_SLOTS[0][(byte >> 1) & 1]),
            ((byte >> 2) & 1, LANE_SLOTS[1][(byte >> 3) & 1]),
            ((byte >> 4) & 1, LANE_SLOTS[2][(byte >> 5) & 3]),
        )
        low, high = sorted((atom_i.kind, atom_j.kind))
        entry = 0
        if high < run.ntypes:
            entry = self.types[high * (high + 1) // 2 + low]
        coefs = (signed(entry, 32), signed(entry >> 32, 32),
                 signed(atom_i.charge, 16) * signed(atom_j.charge, 16))

        # Any of the four sat_40 limits acting saturates the pair, which then
        # flags all three axes of both atoms.
        total = 0
        energy = 0
        for lane in range(3):
            on, slot = lanes[lane]
            if not on:
                continue
            segment = self.tables[slot][seg % 256]
            hf, ef = cubic_eval(segment & ((1 << 128) - 1), t)
            he, ee = cubic_eval(segment >> 128, t)
            sf_lane = (hf * coefs[lane]) >> ef
            if not in_range(sf_lane, 40):
                res.lane_limit = True
            total += limit(sf_lane, 40)
            energy += (he * coefs[lane]) >> ee
        scalar = limit(total, 40)
        res.sum_limit = scalar != total
        res.scalar = scalar
        res.energy = limit(energy, 64)
        res.energy_limited = res.energy != energy
        if res.lane_limit or res.sum_limit:
            res.sat = [1, 1, 1]

        mag = []
        neg = []
        for axis in range(3):
            f = (abs(scalar) * dist[axis]) >> 20
            assert f < 1 << 47, "force magnitude past 2^47"
            mag.append(f)
            neg.append(int(scalar < 0) ^ sign[axis])
            res.force[axis] = -f if neg[axis] else f
        for k, (a, b) in enumerate(VIRIAL_AXES):
            v = (dist[a] * mag[b]) >> 12
            res.virial[k] = -v if sign[a] ^ neg[b] else v
        return res


class ListSum:
    """Local i sum with the sticky overflow rule of section 7.6."""

    def __init__(self, atom):
        self.atom = atom
        self.force = [0, 0, 0]
        self.flags = [0, 0, 0]

    def add(self, res):
        for axis in range(3):
            exact = self.force[axis] + res.force[axis]
            if not in_range(exact, 48) or res.sat[axis]:
                self.flags[axis] = 1
            self.force[axis] = signed(exact, 48)

    def con(self):
        return contribution(self.atom, self.force, self.flags)


def contribution(atom, force, flags):
    value = atom
    for axis in range(3):
        value |= (force[axis] & M48) << (CON_FX_LSB + FORCE_W * axis)
        value |= flags[axis] << (CON_FLAGS_LSB + axis)
    return value


def describe_con(value):
    atom = value & ((1 << ATOM_W) - 1)
    force = [signed(value >> (CON_FX_LSB + FORCE_W * a), 48) for a in range(3)]
    flags = [(value >> (CON_FLAGS_LSB + a)) & 1 for a in range(3)]
    return f"atom {atom} force {force} flags {flags}"


# -----------------------------------------------------------------------------
# Tables and atoms
# -----------------------------------------------------------------------------
def random_cubic(rng, style):
    if style == "wide":
        coefs = [rng.getrandbits(28) for _ in range(4)]
        shift = rng.randrange(0, 12)
    elif style == "zero":
        coefs = [0, 0, 0, 0]
        shift = rng.randrange(64)
    else:
        bound = 1 << rng.randrange(8, 24)
        coefs = [rng.randrange(-bound, bound) & ((1 << 28) - 1) for _ in range(4)]
        shift = rng.randrange(0, 64) if rng.random() < 0.1 else rng.randrange(8, 40)
    value = shift << 112 | rng.getrandbits(10) << 118
    for k in range(4):
        value |= coefs[k] << (28 * k)
    return value


def random_tables(rng, style="mixed"):
    tables = {}
    for slot in range(8):
        if style == "mixed":
            slot_style = rng.choice(["narrow", "narrow", "narrow", "wide", "zero"])
        else:
            slot_style = style
        tables[slot] = [random_cubic(rng, slot_style) | random_cubic(rng, slot_style) << 128
                        for _ in range(256)]
    return tables


def force_cubic(c0, c1=0, shift=0):
    """A force cubic c0 + c1 t / 2^16 with the given shift."""
    return (c0 & ((1 << 28) - 1)) | (c1 & ((1 << 28) - 1)) << 28 | shift << 112


def with_force_cubics(segments, cubics):
    """Segment words with their force cubics replaced and energy cubics kept."""
    return [cubic | (word >> 128) << 128 for word, cubic in zip(segments, cubics)]


def random_types(rng, style="mixed"):
    types = {}
    for index in range(2080):
        choice = rng.random()
        if style == "wide" or (style == "mixed" and choice < 0.15):
            types[index] = rng.getrandbits(64)
        else:
            bound = 1 << (rng.randrange(4, 27) if choice < 0.4 else rng.randrange(8, 21))
            c6 = rng.randrange(-bound, bound) & M32
            c12 = rng.randrange(-bound, bound) & M32
            types[index] = c6 | c12 << 32
    return types


def random_cmap(rng):
    value = 0
    for pair_class in range(3):
        value |= rng.getrandbits(8) << (8 * pair_class)
    return value


def random_run(rng, cutoff_style="normal"):
    """Run registers with the cutoff below half the shortest box."""
    if cutoff_style == "huge":
        cutoff2 = M32
    else:
        top = rng.randrange(14, 33)
        cutoff2 = rng.randrange((1 << (top - 1)) + 1, min(1 << top, M32) + 1)
    radius = int((cutoff2 << 24) ** 0.5) + 1
    box = [rng.randrange(min(M32 - 1, 2 * radius + radius // 8), min(M32, 40 * radius))
           for _ in range(3)]
    top = (cutoff2 - 1).bit_length()
    choice = rng.random()
    if choice < 0.3:
        floor2 = 0
    elif choice < 0.8:
        floor2 = rng.randrange(1 << (top - 8), max((1 << (top - 8)) + 1, cutoff2 // 4))
    else:
        floor2 = rng.randrange(0, cutoff2)
    cmap = CMAP_RESET if rng.random() < 0.3 else random_cmap(rng)
    return Run(box, cutoff2, floor2, cmap, rng.getrandbits(1), rng.getrandbits(1),
               rng.randrange(1, 65))


class AtomPool:
    def __init__(self, rng):
        self.rng = rng
        self.atoms = {}
        self.next_index = 0

    def add(self, atom):
        index = self.next_index
        self.next_index = (self.next_index + 1) % (1 << ATOM_W)
        self.atoms[index] = atom
        return index

    def random_atom(self, kind=None, charge=None):
        rng = self.rng
        return Atom(rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32),
                    rng.randrange(64) if kind is None else kind,
                    rng.randrange(-(1 << 15), 1 << 15) if charge is None else charge)

    def near(self, center, run, reach=1.3, kind=None, charge=None):
        """An atom within about reach times the cutoff of center, most often of
        a type that the run has loaded."""
        rng = self.rng
        radius = (run.cutoff2 << 24) ** 0.5 * reach * rng.random()
        if kind is None and rng.random() < 0.9:
            kind = rng.randrange(run.ntypes)
        coords = []
        for axis in range(3):
            span = int(radius * (1 << 32) / run.box[axis]) + 1
            coords.append(center.pos[axis] + rng.randrange(-span, span + 1))
        atom = self.random_atom(kind, charge)
        atom.pos = tuple(c & M32 for c in coords)
        return atom


# -----------------------------------------------------------------------------
# Entry stream
# -----------------------------------------------------------------------------
class Entry:
    def __init__(self, kind, atom, list_id, pair_class=0):
        self.kind = kind  # "i", "j" or "bubble"
        self.atom = atom
        self.list_id = list_id
        self.pair_class = pair_class
        self.end = False
        self.ltag = 0
        self.rtag = 0
        self.result = None
        self.observed = None

    def meta(self):
        value = self.atom | self.pair_class << META_CLASS_LSB
        value |= (self.kind == "i") << META_IS_I
        value |= self.end << META_LIST_END
        value |= self.ltag << META_LTAG
        value |= self.rtag << META_RTAG
        value |= (self.kind == "bubble") << (META_BUBBLE)
        return value


class PairList:
    def __init__(self, list_id, i_atom, j_atoms, classes, rtag, bubble=False):
        self.list_id = list_id
        self.i_atom = i_atom
        self.rtag = rtag
        self.ltag = 0
        self.entries = [Entry("i", i_atom, list_id)]
        for atom, pair_class in zip(j_atoms, classes):
            self.entries.append(Entry("j", atom, list_id, pair_class))
        if bubble:
            self.entries.append(Entry("bubble", 0, list_id))


def issue_order(lists, rng, interleave=True):
    """Issue order of entries. Each list starts with its i entry, and a list
    overlaps at most the list dealt just before it, so the two open lists
    always have different list tags. The last entry issued of a list carries
    the list-end mark."""
    for k, plist in enumerate(lists):
        plist.ltag = k & 1
        for entry in plist.entries:
            entry.ltag = plist.ltag
            entry.rtag = plist.rtag
    order = []
    pending = deque(lists)
    active = []
    while pending or active:
        if pending and (not active or (interleave and len(active) == 1
                                       and active[0][0] == pending[0].list_id - 1)):
            plist = pending.popleft()
            active.append((plist.list_id, deque(plist.entries)))
            continue
        pick = active[1] if len(active) == 2 and rng.random() < 0.3 else active[0]
        order.append(pick[1].popleft())
        active = [item for item in active if item[1]]
    last = {}
    for entry in order:
        last[entry.list_id] = entry
    for entry in last.values():
        entry.end = entry.kind != "i"
    return order


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed, shared_check=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pool = AtomPool(self.rng)
        self.runs = [None, None]
        self.ref = None
        self.shared = SharedModel() if shared_check else None
        self.cycle = 0
        self.expect_j = deque()  # (cycle, con, clamp, sat)
        self.expect_itot = deque()
        self.open_sums = {}
        self.open_lists = 0
        self.energy = 0
        self.virial = [0] * 6
        self.group_sums = [0] * GROUP_SUMS
        self.group_pairs_added = Counter()
        self.ready_rate = 1.0
        self.set_noise = False
        self.last_entry = None
        self.errors = []
        self.checked_pairs = 0
        self.checked_itots = 0
        self.counts = {"clamp": 0, "inside": 0, "wrap": 0, "force": 0, "energy": 0,
                       "scalar_limit": 0, "energy_limit": 0, "saturated": 0,
                       "lane_limit_only": 0, "sum_limit_only": 0, "both_limits": 0,
                       "group_carry": 0}

    # ---------------------------------------------------------------- setup
    async def start(self):
        # Inputs settle before the first edge, so that no input changes in
        # the time step of a clock edge.
        self.drive_idle()
        self.dut.run_set0.value = 0
        self.dut.run_set1.value = 0
        self.dut.itot_ready.value = 0
        self.dut.rst_n.value = 0
        await Timer(1250, unit="ps")
        Clock(self.dut.clk, 2500, unit="ps").start(start_high=False)
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.idle(2)

    def drive_idle(self):
        dut = self.dut
        dut.issue_valid.value = 0
        dut.issue_meta.value = 0
        dut.atom_rec.value = 0
        dut.table_wr_valid.value = 0
        dut.table_wr_slot.value = 0
        dut.table_wr_seg.value = 0
        dut.table_wr_data.value = 0
        dut.type_wr_valid.value = 0
        dut.type_wr_index.value = 0
        dut.type_wr_data.value = 0
        dut.part_clear.value = 0
        dut.group_sel.value = 0
        dut.group_rd_clear.value = 0
        dut.group_clear.value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step(None)

    async def load_tables(self, tables, types):
        """Loads every kernel slot and type entry; the pipeline must be empty."""
        dut = self.dut
        self.ref = Reference(tables, types)
        for slot in range(8):
            for seg in range(256):
                dut.table_wr_valid.value = 1
                dut.table_wr_slot.value = slot
                dut.table_wr_seg.value = seg
                dut.table_wr_data.value = tables[slot][seg]
                await self.step(None, drive=False)
        dut.table_wr_valid.value = 0
        for index in range(2080):
            dut.type_wr_valid.value = 1
            dut.type_wr_index.value = index
            dut.type_wr_data.value = types[index]
            await self.step(None, drive=False)
        dut.type_wr_valid.value = 0
        if self.shared:
            self.shared.load(tables, types)

    def set_run(self, tag, run):
        self.runs[tag] = run
        if tag:
            self.dut.run_set1.value = run.word()
        else:
            self.dut.run_set0.value = run.word()

    # ---------------------------------------------------------------- model
    def model_entry(self, entry):
        """Expected outputs of one issued entry."""
        if entry.kind == "i":
            self.open_sums[entry.ltag] = ListSum(entry.atom)
            self.open_lists += 1
            return
        listsum = self.open_sums[entry.ltag]
        if entry.kind == "j":
            run = self.runs[entry.rtag]
            atom_i = self.pool.atoms[listsum.atom]
            atom_j = self.pool.atoms[entry.atom]
            res = self.ref.pair(atom_i, atom_j, entry.pair_class, run)
            if self.shared:
                self.shared.compare(self, atom_i, atom_j, entry, run, res)
            before = list(listsum.flags)
            listsum.add(res)
            if listsum.flags != before and not any(res.sat):
                self.counts["wrap"] += 1
            self.counts["clamp"] += res.clamp
            self.counts["inside"] += res.inside
            self.counts["force"] += any(res.force)
            self.counts["energy"] += res.energy != 0 and run.energy
            self.counts["scalar_limit"] += abs(res.scalar) >= (1 << 39) - 1
            self.counts["energy_limit"] += res.inside and res.energy_limited
            self.counts["saturated"] += any(res.sat)
            self.counts["lane_limit_only"] += res.lane_limit and not res.sum_limit
            self.counts["sum_limit_only"] += res.sum_limit and not res.lane_limit
            self.counts["both_limits"] += res.lane_limit and res.sum_limit
            con = contribution(entry.atom, [-f for f in res.force], res.sat)
            self.expect_j.append((self.cycle + PIPE_LAT, con, res.clamp, int(any(res.sat)), entry))
            entry.result = res
            if run.energy:
                self.energy = (self.energy + res.energy) & M64
            if run.virial:
                for k in range(6):
                    self.virial[k] = (self.virial[k] + res.virial[k]) & M64
            if run.groups:
                self.model_groups(atom_i, atom_j, entry.pair_class, run, res)
        if entry.end:
            self.expect_itot.append((self.cycle + PIPE_LAT, listsum.con()))
            del self.open_sums[entry.ltag]

    def model_groups(self, atom_i, atom_j, pair_class, run, res):
        """Adds a pair's Lennard-Jones and Coulomb energies, taken from the
        project model's lane energies, to the sums of its group pair."""
        shared = self.shared
        if shared is None or not shared.available:
            self.error("group sums need the project model's lane energies")
            return
        lanes = model_lane_energies(shared.numeric, shared.tables, shared.types, atom_i,
                                    atom_j, pair_class, run)
        lennard_jones = lanes[0] + lanes[1]
        coulomb = lanes[2]
        if (lennard_jones + coulomb) & M64 != res.energy & M64:
            self.error(f"group energies {lennard_jones} and {coulomb} do not add up to the "
                       f"pair energy {res.energy}")
        pair = GROUP_PAIR_ORDER.index(tuple(sorted((atom_i.group, atom_j.group))))
        for offset, value in enumerate((lennard_jones, coulomb)):
            low = (self.group_sums[2 * pair + offset] & M32) + (value & M32)
            self.counts["group_carry"] += low >> 32
        self.group_sums[2 * pair] = (self.group_sums[2 * pair] + lennard_jones) & M64
        self.group_sums[2 * pair + 1] = (self.group_sums[2 * pair + 1] + coulomb) & M64
        if lennard_jones or coulomb:
            self.group_pairs_added[pair] += 1

    # ---------------------------------------------------------------- cycle
    async def step(self, entry, drive=True):
        """One cycle: drive an entry (or nothing), then check the outputs that
        belong to this cycle."""
        dut = self.dut
        if drive:
            self.drive_run_sets()
            self.last_entry = entry
            if entry is None:
                dut.issue_valid.value = 0
                dut.issue_meta.value = self.rng.getrandbits(21)
                dut.atom_rec.value = self.rng.getrandbits(128)
            else:
                dut.issue_valid.value = 1
                dut.issue_meta.value = entry.meta()
                if entry.kind == "bubble":
                    dut.atom_rec.value = self.rng.getrandbits(128)
                else:
                    dut.atom_rec.value = self.pool.atoms[entry.atom].record()
                self.model_entry(entry)
        ready = int(self.rng.random() < self.ready_rate)
        dut.itot_ready.value = ready
        self.check_outputs(ready)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def drive_run_sets(self):
        """A pair reads its run set in the cycle after its input cycle only.
        With set_noise the other cycles see garbage in the set of each tag."""
        for tag in (0, 1):
            run = self.runs[tag]
            last = self.last_entry
            needed = last is not None and last.kind == "j" and last.rtag == tag
            word = run.word() if run is not None else 0
            if self.set_noise and not needed and self.rng.random() < 0.5:
                word = self.rng.getrandbits(RUN_SET_W)
            if tag:
                self.dut.run_set1.value = word
            else:
                self.dut.run_set0.value = word

    def check_outputs(self, ready):
        dut = self.dut
        j_valid = int(dut.j_valid.value)
        expect = self.expect_j[0] if self.expect_j and self.expect_j[0][0] == self.cycle else None
        if expect:
            self.expect_j.popleft()
        if j_valid and not expect:
            self.error(f"cycle {self.cycle}: unexpected j_valid, {describe_con(int(dut.j_con.value))}")
        elif expect and not j_valid:
            self.error(f"cycle {self.cycle}: missing j_valid for {describe_con(expect[1])}")
        elif expect:
            got = int(dut.j_con.value)
            expect[4].observed = got
            if got != expect[1]:
                self.error(f"cycle {self.cycle}: j_con {describe_con(got)}, "
                           f"expected {describe_con(expect[1])}")
            if int(dut.flag_clamp.value) != expect[2]:
                self.error(f"cycle {self.cycle}: flag_clamp {int(dut.flag_clamp.value)}, "
                           f"expected {expect[2]}")
            if int(dut.flag_sat.value) != expect[3]:
                self.error(f"cycle {self.cycle}: flag_sat {int(dut.flag_sat.value)}, "
                           f"expected {expect[3]}")
            self.checked_pairs += 1
        else:
            if int(dut.flag_clamp.value) or int(dut.flag_sat.value):
                self.error(f"cycle {self.cycle}: flag pulse without a pair")

        if int(dut.itot_valid.value) and ready:
            got = int(dut.itot_con.value)
            if not self.expect_itot or self.expect_itot[0][0] > self.cycle:
                self.error(f"cycle {self.cycle}: unexpected i total {describe_con(got)}")
            else:
                _, con = self.expect_itot.popleft()
                if got != con:
                    self.error(f"cycle {self.cycle}: i total {describe_con(got)}, "
                               f"expected {describe_con(con)}")
                self.checked_itots += 1
                self.open_lists -= 1

    async def reset(self, cycles):
        """Reset in mid-traffic. Outputs of the current cycle are still
        checked, then everything in flight is dropped."""
        dut = self.dut
        dut.rst_n.value = 0
        await self.step(None)
        self.expect_j.clear()
        self.expect_itot.clear()
        self.open_sums.clear()
        self.open_lists = 0
        self.energy = 0
        self.virial = [0] * 6
        self.group_sums = [0] * GROUP_SUMS
        for _ in range(cycles):
            self.check_quiet()
            await self.step(None)
        dut.rst_n.value = 1
        self.check_quiet()
        self.check_sums()

    def check_quiet(self):
        dut = self.dut
        if int(dut.j_valid.value) or int(dut.itot_valid.value) or int(dut.flag_clamp.value) \
                or int(dut.flag_sat.value):
            self.error(f"cycle {self.cycle}: output valid in reset")

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    # ---------------------------------------------------------------- traffic
    async def play(self, order, idle_rate=0.1):
        """Issues the entries in order with random idle cycles, holding back
        an i entry while four lists are open or waiting as i totals."""
        rng = self.rng
        k = 0
        while k < len(order):
            entry = order[k]
            if rng.random() < idle_rate:
                await self.step(None)
                continue
            if entry.kind == "i" and self.open_lists >= ITOT_DEPTH:
                await self.step(None)
                continue
            await self.step(entry)
            k += 1

    async def drain(self):
        """Runs until every expected output has been seen and the partial sums
        have settled."""
        saved = self.ready_rate
        self.ready_rate = max(saved, 0.5)
        limit_cycle = self.cycle + PIPE_LAT + 400
        while (self.expect_j or self.expect_itot) and self.cycle < limit_cycle:
            await self.step(None)
        await self.idle(4)
        self.ready_rate = saved
        assert not self.expect_j, f"{len(self.expect_j)} j contributions never arrived"
        assert not self.expect_itot, f"{len(self.expect_itot)} i totals never arrived"

    def check_sums(self):
        energy = int(self.dut.part_energy.value)
        if energy != self.energy:
            self.error(f"part_energy {signed(energy, 64)}, expected {signed(self.energy, 64)}")
        virial = int(self.dut.part_virial.value)
        for k in range(6):
            got = (virial >> (64 * k)) & M64
            if got != self.virial[k]:
                self.error(f"part_virial[{k}] {signed(got, 64)}, "
                           f"expected {signed(self.virial[k], 64)}")

    async def read_groups(self, clear=False, expect=None):
        """Reads the twenty group sums in order, with or without clear, and
        compares them with the expected sums, the model's by default. Each
        value arrives in the cycle after its group_sel."""
        dut = self.dut
        expect = list(self.group_sums if expect is None else expect)
        values = []
        for index in range(GROUP_SUMS):
            dut.group_sel.value = index
            dut.group_rd_clear.value = int(clear)
            await self.step(None)
            values.append(int(dut.group_value.value))
        dut.group_rd_clear.value = 0
        dut.group_sel.value = self.rng.randrange(32)
        for index, (got, want) in enumerate(zip(values, expect)):
            if got != want:
                kind = "Coulomb" if index & 1 else "Lennard-Jones"
                self.error(f"group sum {index} ({kind}, group pair "
                           f"{GROUP_PAIR_ORDER[index // 2]}) {signed(got, 64)}, "
                           f"expected {signed(want, 64)}")
        if clear:
            self.group_sums = [0] * GROUP_SUMS
        return values

    async def clear_groups(self):
        self.dut.group_clear.value = 1
        await self.step(None)
        self.dut.group_clear.value = 0
        self.group_sums = [0] * GROUP_SUMS

    async def clear_sums(self):
        self.dut.part_clear.value = 1
        await self.step(None)
        self.dut.part_clear.value = 0
        self.energy = 0
        self.virial = [0] * 6

    def finish(self):
        self.dut._log.info(
            f"pairs {self.checked_pairs}, i totals {self.checked_itots}, counts {self.counts}")
        if self.shared:
            self.shared.report(self.dut)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    def require_model(self):
        """Counts a pair that the project model did not evaluate, or evaluated
        differently, as a mismatch."""
        shared = self.shared
        if shared is None or not shared.available or not shared.compared:
            reason = shared.disagreements[0] if shared and shared.disagreements else "absent"
            self.error(f"the project model did not evaluate every pair: {reason}")
            return
        for text in shared.disagreements:
            self.error(f"project model disagrees: {text}")


# -----------------------------------------------------------------------------
# Shared project model
# -----------------------------------------------------------------------------
class SharedModel:
    """Cross-check against the project's reference model when it is present.
    Disagreements are logged and counted; the bench's own reference decides
    the pass."""

    def __init__(self):
        self.available = False
        self.compared = 0
        self.disagreements = []
        try:
            from vmd_model import numeric  # noqa: F401
            self.numeric = numeric
            self.available = True
        except ImportError:
            self.numeric = None

    def load(self, tables, types):
        if not self.available:
            return
        numeric = self.numeric
        self.tables = {slot: [numeric.Segment.unpack(word) for word in tables[slot]]
                       for slot in range(8)}
        self.types = [(signed(types[k], 32), signed(types[k] >> 32, 32)) for k in range(2080)]

    def compare(self, bench, atom_i, atom_j, entry, run, res):
        if not self.available:
            return
        try:
            other = shared_pair(self.numeric, self.tables, self.types, atom_i, atom_j,
                                entry.pair_class, run)
        except Exception as exc:  # the model's interface is not ours to fix
            self.disagreements.append(f"shared model raised {exc!r}")
            self.available = False
            return
        self.compared += 1
        mine = (tuple(res.force), tuple(res.sat), res.energy if run.energy else 0,
                tuple(res.virial) if run.virial else (0,) * 6, res.clamp)
        if other != mine:
            self.disagreements.append(
                f"i {atom_i.pos} type {atom_i.kind} charge {atom_i.charge}, "
                f"j {atom_j.pos} type {atom_j.kind} charge {atom_j.charge}, class "
                f"{entry.pair_class}, run box {run.box} tilt {run.tilt} cutoff2 {run.cutoff2} "
                f"floor2 {run.floor2} cmap {run.cmap:#x} ntypes {run.ntypes}: bench {mine}, "
                f"shared {other}")

    def report(self, dut):
        if not self.available and not self.disagreements:
            dut._log.info("shared model not present, no cross-check")
            return
        dut._log.info(f"shared model compared {self.compared} pairs, "
                      f"{len(self.disagreements)} disagreements")
        for text in self.disagreements[:10]:
            dut._log.warning(f"shared model disagrees: {text}")


def model_lane_energies(numeric, tables, types, atom_i, atom_j, pair_class, run):
    """Dispersion, repulsion and electrostatic lane energies of a pair from the
    project model's steps, zero outside the cutoff and for a lane turned off."""
    _, _, r2 = numeric.geometry(atom_i.pos, atom_j.pos, run.box, run.tilt)
    if r2 >= run.cutoff2:
        return [0, 0, 0]
    n, t, _ = numeric.segment(r2, run.cutoff2, run.floor2)
    c6, c12 = numeric.pair_coefficients(types, run.ntypes, atom_i.kind, atom_j.kind)
    coefs = (c6, c12, numeric.charge_product(signed(atom_i.charge, 16),
                                             signed(atom_j.charge, 16)))
    lanes = [0, 0, 0]
    for lane, slot in enumerate(numeric.lane_slots(run.cmap, pair_class)):
        if slot is None:
            continue
        cubic = tables[slot][n].energy
        lanes[lane] = numeric.lane_energy(numeric.horner(cubic, t), coefs[lane], cubic.shift)
    return lanes


def shared_pair(numeric, tables, types, atom_i, atom_j, pair_class, run):
    regs = numeric.RunRegisters(box=run.box, cutoff2=run.cutoff2, floor2=run.floor2,
                                class_map=run.cmap, energy=bool(run.energy),
                                virial=bool(run.virial), ntypes=run.ntypes, tilt=run.tilt)
    pos_i = (*atom_i.pos, atom_i.kind, signed(atom_i.charge, 16))
    pos_j = (*atom_j.pos, atom_j.kind, signed(atom_j.charge, 16))
    other = numeric.evaluate_pair(pos_i, pos_j, pair_class, regs, tables, types)
    return (tuple(other.force), tuple(int(bool(o)) for o in other.overflow), other.energy,
            tuple(other.virial), int(bool(other.clamp)))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def random_lists(bench, count, run_tags, max_pairs=12, bubble_rate=0.15, reach=1.3):
    lists = []
    for list_id in range(count):
        rtag = run_tags[list_id * len(run_tags) // count]
        run = bench.runs[rtag]
        i_atom = bench.pool.random_atom(kind=bench.rng.randrange(run.ntypes))
        i_index = bench.pool.add(i_atom)
        pairs = bench.rng.randrange(0, max_pairs + 1)
        j_indices = []
        for _ in range(pairs):
            if bench.rng.random() < 0.05:
                j_indices.append(i_index)
            else:
                j_indices.append(bench.pool.add(bench.pool.near(i_atom, run, reach)))
        classes = [bench.rng.randrange(3) for _ in j_indices]
        bubble = pairs == 0 or bench.rng.random() < bubble_rate
        lists.append(PairList(list_id, i_index, j_indices, classes, rtag, bubble))
    return lists


@cocotb.test()
async def test_random_traffic(dut):
    """Random tables, both run sets, interleaved lists, bubbles and backpressure."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.load_tables(random_tables(bench.rng), random_types(bench.rng))
    for phase in range(4):
        bench.set_run(0, random_run(bench.rng))
        bench.set_run(1, random_run(bench.rng))
        bench.ready_rate = [1.0, 0.3, 0.7, 0.05][phase]
        bench.set_noise = phase > 0
        lists = random_lists(bench, 60, [0, 1, 0, 1])
        await bench.play(issue_order(lists, bench.rng), idle_rate=[0.0, 0.2, 0.05, 0.3][phase])
        await bench.drain()
        bench.check_sums()
        await bench.clear_sums()
        await bench.idle(2)
        bench.check_sums()
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets in mid-traffic, each followed by an i entry in the first cycle."""
    bench = Bench(dut, 23)
    await bench.start()
    await bench.load_tables(random_tables(bench.rng), random_types(bench.rng))
    bench.set_run(0, random_run(bench.rng))
    bench.set_run(1, random_run(bench.rng))
    bench.ready_rate = 0.6
    for round_index in range(4):
        lists = random_lists(bench, 30, [0, 1])
        order = issue_order(lists, bench.rng)
        cut = bench.rng.randrange(len(order) // 3, len(order))
        await bench.play(order[:cut], idle_rate=0.1)
        await bench.idle(bench.rng.randrange(0, PIPE_LAT + 4))
        await bench.reset(bench.rng.randrange(1, 6))
    lists = random_lists(bench, 30, [0, 1])
    await bench.play(issue_order(lists, bench.rng), idle_rate=0.0)
    await bench.drain()
    bench.check_sums()
    bench.finish()


def isqrt_ceil(value):
    root = int(value ** 0.5)
    while root * root < value:
        root += 1
    while root > 0 and (root - 1) * (root - 1) >= value:
        root -= 1
    return root


def atom_at_r2(pool, center, target, axis=0):
    """An atom whose r2 from center is target, along one axis of a box of
    2^32 - 1, where d = m - 1. None when no distance gives that r2."""
    d = isqrt_ceil(target << 24)
    if (d * d) >> 24 != target:
        return None
    atom = pool.random_atom(kind=center.kind)
    pos = list(center.pos)
    pos[axis] = (pos[axis] + (d + 1 if d else 0)) & M32
    atom.pos = tuple(pos)
    return atom


@cocotb.test()
async def test_geometry_corners(dut):
    """Periodic boundary, the cutoff and floor edges, octave edges, r2 = 0,
    near-coincident atoms and distances past 2^28."""
    bench = Bench(dut, 31)
    await bench.start()
    await bench.load_tables(random_tables(bench.rng, "narrow"), random_types(bench.rng, "narrow"))
    rng = bench.rng
    pool = bench.pool
    box = (M32, M32, M32)
    for cutoff2 in (0x2001, 0x2000 + rng.randrange(2, 0x2000), 0xA3D70A, 0x30000000, M32 - 1):
        top = (cutoff2 - 1).bit_length()
        floor2 = rng.randrange(1 << (top - 8), cutoff2 // 2)
        targets = {0, 1, cutoff2 - 1, cutoff2, cutoff2 + 1, floor2 - 1, floor2, floor2 + 1,
                   (1 << (top - 8)) - 1, 1 << (top - 8)}
        for p in range(top - 8, top):
            targets.update({(1 << p) - 1, 1 << p, (1 << p) + 1})
            for k in range(1, 32):
                targets.add((1 << p) + (k << p) // 32)
        for tag in (0, 1):
            bench.set_run(tag, Run(box, cutoff2 + tag, floor2 if tag else 0, CMAP_RESET, 1, 1,
                                   64))
        lists = []
        for tag in (0, 1):
            run = bench.runs[tag]
            center = pool.random_atom(kind=rng.randrange(64))
            center_index = pool.add(center)
            j_atoms = [center_index]
            for target in sorted(t for t in targets if 0 <= t < M32):
                atom = atom_at_r2(pool, center, target, rng.randrange(3))
                if atom is not None:
                    j_atoms.append(pool.add(atom))
            # Periodic boundary on every axis, and one step apart
            edge = pool.random_atom(kind=1)
            edge.pos = (M32 - rng.randrange(1 << 12), rng.randrange(1 << 12), M32)
            edge_index = pool.add(edge)
            for offset in ((5, -7, 3), (1, 0, 0), (0, 0, -1), (1 << 13, -(1 << 12), 9)):
                atom = pool.random_atom(kind=2)
                atom.pos = tuple((edge.pos[a] + offset[a]) & M32 for a in range(3))
                lists.append(PairList(len(lists), edge_index, [pool.add(atom)], [0], tag))
            # Half a box and beyond 2^28
            for pos in ((1 << 31, 0, 0), (1 << 30, 1 << 30, 0), (0x9000_0000, 0, 5)):
                atom = pool.random_atom(kind=3)
                atom.pos = tuple((center.pos[a] + pos[a]) & M32 for a in range(3))
                j_atoms.append(pool.add(atom))
            for start in range(0, len(j_atoms), 16):
                chunk = j_atoms[start:start + 16]
                lists.append(PairList(len(lists), center_index, chunk,
                                      [rng.randrange(3) for _ in chunk], tag))
        await bench.play(issue_order(lists, rng), idle_rate=0.05)
        await bench.drain()
        bench.check_sums()
        await bench.clear_sums()
    assert bench.counts["clamp"] > 0
    bench.finish()


@cocotb.test()
async def test_pair_negation(dut):
    """A pair listed as (j, i) gives the negated force and the same energy and
    virial."""
    bench = Bench(dut, 37)
    await bench.start()
    await bench.load_tables(random_tables(bench.rng), random_types(bench.rng))
    rng = bench.rng
    run = random_run(rng)
    run.energy = 1
    run.virial = 1
    bench.set_run(0, run)
    bench.set_run(1, run)
    pairs = []
    for _ in range(150):
        a = bench.pool.random_atom(kind=rng.randrange(run.ntypes))
        b = bench.pool.near(a, run, 1.0)
        pairs.append((bench.pool.add(a), bench.pool.add(b), rng.randrange(3)))
    sums = []
    entries = []
    for flip in (False, True):
        lists = []
        for a, b, pair_class in pairs:
            i_atom, j_atom = (b, a) if flip else (a, b)
            lists.append(PairList(len(lists), i_atom, [j_atom], [pair_class], len(lists) & 1))
        await bench.play(issue_order(lists, rng), idle_rate=0.1)
        await bench.drain()
        bench.check_sums()
        sums.append((int(dut.part_energy.value), int(dut.part_virial.value)))
        entries.append([plist.entries[1] for plist in lists])
        await bench.clear_sums()
    for first, second in zip(*entries):
        force_a = [signed(first.observed >> (CON_FX_LSB + FORCE_W * a), 48) for a in range(3)]
        force_b = [signed(second.observed >> (CON_FX_LSB + FORCE_W * a), 48) for a in range(3)]
        if force_a != [-f for f in force_b]:
            bench.error(f"(i, j) gives {force_a} on j, (j, i) gives {force_b}")
    if sums[0] != sums[1]:
        bench.error(f"energy and virial differ between listings: {sums[0]} and {sums[1]}")
    assert bench.counts["force"] > 50
    bench.finish()


@cocotb.test()
async def test_alternating_lists(dut):
    """Back-to-back lists on one pipeline alternating oxygen and hydrogen i
    atoms, with and without overlap."""
    bench = Bench(dut, 41)
    await bench.start()
    rng = bench.rng
    types = random_types(rng, "narrow")
    await bench.load_tables(random_tables(rng, "narrow"), types)
    run = random_run(rng)
    run.ntypes = 2
    run.energy = 1
    run.virial = 1
    run.cmap = CMAP_RESET
    bench.set_run(0, run)
    bench.set_run(1, run)
    kinds = ((0, -3416), (1, 1708))
    for interleave in (False, True):
        lists = []
        for k in range(120):
            kind, charge = kinds[k & 1]
            i_atom = bench.pool.random_atom(kind=kind, charge=charge)
            i_index = bench.pool.add(i_atom)
            j_indices = []
            for _ in range(rng.randrange(1, 4)):
                jk, jq = kinds[rng.randrange(2)]
                j_indices.append(bench.pool.add(bench.pool.near(i_atom, run, 0.9, jk, jq)))
            lists.append(PairList(k, i_index, j_indices, [0] * len(j_indices), 0))
        await bench.play(issue_order(lists, rng, interleave), idle_rate=0.0)
        await bench.drain()
        bench.check_sums()
    assert bench.counts["force"] > 100
    bench.finish()


@cocotb.test()
async def test_limits_and_wrap(dut):
    """Saturated lane and pair scalars, saturated energy and local sums that
    wrap past 48 bits."""
    bench = Bench(dut, 43)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "wide"), random_types(rng, "wide"))
    for phase in range(3):
        for tag in (0, 1):
            run = random_run(rng, "huge")
            run.energy = 1
            run.virial = 1
            run.cmap = 0x757575 if phase else random_cmap(rng)
            bench.set_run(tag, run)
        lists = random_lists(bench, 40, [0, 1], max_pairs=10, bubble_rate=0.1, reach=1.0)
        await bench.play(issue_order(lists, rng), idle_rate=0.05)
        await bench.drain()
        bench.check_sums()

    # Scalars just inside -2^39 on dispersion alone, so that forces near 2^47
    # wrap the local sums with no limit acting
    tables = random_tables(rng, "wide")
    tables[0] = with_force_cubics(tables[0], [force_cubic(-(1 << 27))] * 256)
    types = {k: (1 << 12) - rng.randrange(1 << 10) | rng.getrandbits(32) << 32
             for k in range(2080)}
    await bench.load_tables(tables, types)
    for tag in (0, 1):
        run = random_run(rng, "huge")
        run.energy = 1
        run.virial = 1
        run.cmap = 0x010101
        bench.set_run(tag, run)
    saturated = bench.counts["saturated"]
    lists = random_lists(bench, 40, [0, 1], max_pairs=10, bubble_rate=0.1, reach=1.0)
    await bench.play(issue_order(lists, rng), idle_rate=0.05)
    await bench.drain()
    bench.check_sums()
    counts = bench.counts
    bench.finish()
    assert counts["saturated"] == saturated, "a limit acted on dispersion alone"
    assert counts["wrap"] > 0, "no local sum wrapped"
    assert counts["scalar_limit"] > 0, "no scalar reached its limit"


@cocotb.test()
async def test_class_map(dut):
    """Every class-map byte on every class, lanes on and off."""
    bench = Bench(dut, 47)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    base = random_run(rng)
    values = list(range(256))
    rng.shuffle(values)
    for start in range(0, 256, 6):
        chunk = values[start:start + 6] + [rng.randrange(256) for _ in range(6)]
        for tag in (0, 1):
            cmap = chunk[3 * tag] | chunk[3 * tag + 1] << 8 | chunk[3 * tag + 2] << 16
            bench.set_run(tag, Run(base.box, base.cutoff2, base.floor2, cmap, 1, 1,
                                   base.ntypes))
        lists = random_lists(bench, 6, [0, 1], max_pairs=8, bubble_rate=0.0, reach=0.9)
        await bench.play(issue_order(lists, rng), idle_rate=0.0)
        await bench.drain()
        bench.check_sums()
    bench.finish()


@cocotb.test()
async def test_sum_edges(dut):
    """Local sums that reach -2^47 and 2^47 exactly, with the carry between
    the slices pending, then step inside or outside the range."""
    bench = Bench(dut, 53)
    await bench.start()
    rng = bench.rng
    # Dispersion alone with a constant cubic of -2^27 and C6 = 2^12 gives
    # s = -2^39 with no limit acting, so each force is d x 2^19 exactly.
    tables = random_tables(rng, "narrow")
    tables[0] = [(1 << 27) for _ in range(256)]
    types = {k: 1 << 12 | rng.getrandbits(32) << 32 for k in range(2080)}
    await bench.load_tables(tables, types)
    run = Run((M32, M32, M32), M32, 0, 0x010101, 1, 1, 64)
    bench.set_run(0, run)
    bench.set_run(1, run)
    big = (1 << 28) - 1
    sequences = [
        [-(big - (1 << 13)), -((1 << 13) + 1), 1],
        [-(big - (1 << 13)), -((1 << 13) + 1), -1],
        [-(big - (1 << 13)), -((1 << 13) + 1), 1, -1, -1, 3],
        [big, big],
        [big - (1 << 13), 1 << 13, 1],
        [big - (1 << 13), 1 << 13, 1, -1, -2],
        [-big, -1, -1, 1],
        [-big, -1, 1, -1],
        [-(1 << 27), -(1 << 27), -(1 << 20), 1 << 20],
    ]
    lists = []
    for steps in sequences:
        center = bench.pool.random_atom(kind=rng.randrange(64))
        center_index = bench.pool.add(center)
        j_indices = []
        axis = rng.randrange(3)
        for d in steps:
            pos = list(center.pos)
            # s < 0, so the force on i is negative for a positive difference
            offset = abs(d) + 1
            pos[axis] = (pos[axis] + (-offset if d < 0 else offset)) & M32
            atom = bench.pool.random_atom()
            atom.pos = tuple(pos)
            j_indices.append(bench.pool.add(atom))
        lists.append(PairList(len(lists), center_index, j_indices, [0] * len(j_indices), 0))
    for interleave in (False, True):
        await bench.play(issue_order(lists, rng, interleave), idle_rate=0.0)
        await bench.drain()
        bench.check_sums()
    assert bench.counts["wrap"] >= 6
    assert bench.counts["saturated"] == 0, "a limit acted, so the sums are not at their edges"
    bench.finish()


def coincident_atom(pool, center, reach_log2, kind, charge):
    """An atom at most 2^reach_log2 from center along each axis, or on it."""
    rng = pool.rng
    atom = pool.random_atom(kind=kind, charge=charge)
    if reach_log2 < 0:
        atom.pos = center.pos
    else:
        atom.pos = tuple((p + rng.randrange(-(1 << reach_log2), (1 << reach_log2) + 1)) & M32
                         for p in center.pos)
    return atom


@cocotb.test()
async def test_scalar_saturation(dut):
    """Near-coincident pairs at and past each of the four scalar limits, with
    their j flags, i-total flags and flag_sat."""
    bench = Bench(dut, 59)
    await bench.start()
    rng = bench.rng

    # Constant force cubics with a zero shift: dispersion -2^27 (slot 0),
    # repulsion 2^27 - 1 (slot 1), electrostatic 2^27 - 1 (slot 2) and 1
    # (slot 6). Each lane is then its coefficient times a known factor.
    big = (1 << 27) - 1
    tables = random_tables(rng, "narrow")
    for slot, c0 in ((0, -(1 << 27)), (1, big), (2, big), (6, 1)):
        tables[slot] = with_force_cubics(tables[slot], [force_cubic(c0)] * 256)

    # Class 0 turns on slots 0, 1 and 6, class 1 slots 0, 1 and 2, class 2
    # slot 1 alone.
    cmap = 0x55 | 0x15 << 8 | 0x04 << 16

    # Cases: C6, C12, qi, qj and class. Lane sums as noted.
    cases = [
        (0, 4096, 5, 7, 2),  # repulsion 2^39 - 4096
        (0, 4097, 5, 7, 2),  # repulsion limited, sum in range
        (4096, 4097, 0, 9, 0),  # repulsion limited, sum -1
        (4096, 0, 0, 3, 0),  # dispersion exactly -2^39
        (4097, 1, 1, 1, 0),  # dispersion limited, sum in range
        (4096, 0, 1, -1, 0),  # sum -2^39 - 1
        (0, 4096, 63, 65, 0),  # sum exactly 2^39 - 1
        (0, 4096, 64, 64, 0),  # sum 2^39
        (0, 4096, 64, 64, 1),  # two lanes of 2^39 - 4096
        (0, 0x7FFF_FFFF, 1024, 1024, 1),  # both lanes limited, sum limited
        (0x7FFF_FFFF, -(1 << 31), 0, 0, 0),  # both lanes limited, negative
        (-1, 4096, 0, 0, 0),  # sum 2^39 - 4096 + 2^27
        (0, -4096, 0, 0, 2),  # repulsion -2^39 + 4096
    ]
    types = random_types(rng, "narrow")
    for k, (c6, c12, _, _, _) in enumerate(cases):
        kind = k + 2
        types[kind * (kind + 1) // 2] = (c6 & M32) | (c12 & M32) << 32
    # Type 1 against type 0 gives small plain pairs around each case.
    types[1] = 3 | 2 << 32
    await bench.load_tables(tables, types)

    run = Run((M32, M32, M32), 0xA3D70A, 0, cmap, 1, 1, 64)
    bench.set_run(0, run)
    bench.set_run(1, run)

    lists = []
    for repeat in range(3):
        for k, (_, _, qi, qj, pair_class) in enumerate(cases):
            center = bench.pool.random_atom(kind=0, charge=qi)
            center_index = bench.pool.add(center)
            j_atoms = [bench.pool.add(coincident_atom(bench.pool, center, repeat * 6 - 1,
                                                      k + 2, qj))]
            j_classes = [pair_class]
            for _ in range(rng.randrange(0, 3)):
                plain = coincident_atom(bench.pool, center, rng.randrange(8, 16), 1, 0)
                j_atoms.append(bench.pool.add(plain))
                j_classes.append(2)
            order = list(range(len(j_atoms)))
            rng.shuffle(order)
            lists.append(PairList(len(lists), center_index, [j_atoms[o] for o in order],
                                  [j_classes[o] for o in order], len(lists) & 1,
                                  rng.random() < 0.2))
    for interleave in (False, True):
        bench.ready_rate = 0.5 if interleave else 1.0
        await bench.play(issue_order(lists, rng, interleave), idle_rate=0.1)
        await bench.drain()
        bench.check_sums()
    counts = bench.counts
    bench.finish()
    assert counts["lane_limit_only"] > 0, "no pair with a lane limit alone"
    assert counts["sum_limit_only"] > 0, "no pair with the sum limit alone"
    assert counts["both_limits"] > 0, "no pair with lane and sum limits"
    assert counts["inside"] > counts["saturated"] > 0


@cocotb.test()
async def test_coincident_repulsion(dut):
    """Random near-coincident atoms on a steep repulsion table with large C12
    and random charges, so that some pairs saturate and others do not."""
    bench = Bench(dut, 61)
    await bench.start()
    rng = bench.rng

    # Repulsion falls from 2^27 - 1 at the table floor by half every 16
    # segments, with linear steps inside a segment.
    def repulsion(n):
        return int(((1 << 27) - 1) / 2 ** (n / 16))

    steep = [force_cubic(repulsion(n), repulsion(n + 1) - repulsion(n)) for n in range(256)]
    tables = random_tables(rng, "narrow")
    for slot in (1, 5):
        tables[slot] = with_force_cubics(tables[slot], steep)
    types = random_types(rng, "narrow")
    for index in range(2080):
        c12 = rng.randrange(1 << 6, 1 << rng.randrange(7, 24))
        types[index] = (types[index] & M32) | c12 << 32
    await bench.load_tables(tables, types)

    for phase in range(2):
        for tag in (0, 1):
            run = Run((M32, M32, M32), 0xA3D70A if tag else 0x30000000, 0,
                      0x15 | 0x3C << 8 | random_cmap(rng) & 0xFF0000, 1, 1, 64)
            bench.set_run(tag, run)
        bench.ready_rate = (1.0, 0.3)[phase]
        lists = []
        for list_id in range(40):
            center = bench.pool.random_atom(kind=rng.randrange(64))
            center_index = bench.pool.add(center)
            j_atoms = []
            for _ in range(rng.randrange(1, 8)):
                atom = coincident_atom(bench.pool, center, rng.randrange(-1, 26),
                                       rng.randrange(64), None)
                j_atoms.append(bench.pool.add(atom))
            lists.append(PairList(list_id, center_index, j_atoms,
                                  [rng.randrange(3) for _ in j_atoms], list_id & 1))
        await bench.play(issue_order(lists, rng), idle_rate=0.05)
        await bench.drain()
        bench.check_sums()
        await bench.clear_sums()
    counts = bench.counts
    bench.finish()
    assert counts["saturated"] > 20, "too few saturated pairs"
    assert counts["inside"] - counts["saturated"] > 20, "too few plain pairs"
    assert counts["lane_limit_only"] > 0 and counts["both_limits"] > 0


# -----------------------------------------------------------------------------
# Skewed boxes
# -----------------------------------------------------------------------------
HALF = 1 << 31
TILT_SIGNS = [(bx, cx, cy) for bx in (1, -1) for cx in (1, -1) for cy in (1, -1)]
SHIFT_NAMES = {(1, 0): "minus b", (-1, 0): "plus b", (0, 1): "minus a", (0, -1): "plus a"}


def cutoff_radius(run):
    """Cutoff radius in 2^-24 nm, rounded up."""
    return isqrt_ceil(run.cutoff2 << 24)


def skew_limits(box):
    return (box[0] // 2, box[0] // 2, box[1] // 2)


def skewed_run(rng, tight=False, signs=None, edge_rate=0.3, parity=None):
    """Run registers of a skewed box inside the skew limits, with the cutoff
    below half the shortest diagonal. A tight box is nearly cubic with the
    cutoff just inside that limit, so that many pairs inside the cutoff need
    a shift. Off-diagonals sit at their limit with edge_rate."""
    base = random_run(rng)
    radius = cutoff_radius(base)
    if tight:
        shortest = 2 * radius * rng.uniform(1.002, 1.02)
        box = [min(M32, int(shortest * rng.uniform(1.0, 1.02))) for _ in range(3)]
    else:
        box = [rng.randrange(2 * radius + 2, max(2 * radius + 3, min(M32, 8 * radius)))
               for _ in range(3)]
    if parity == "odd":
        box = [value | 1 for value in box]
    elif parity == "even":
        box = [value & ~1 for value in box]

    tilt = []
    for axis, bound in enumerate(skew_limits(box)):
        value = bound if rng.random() < edge_rate else rng.randint(0, bound)
        if parity == "odd" and not value & 1:
            value = value - 1 if value == bound else value + 1
        sign = signs[axis] if signs else rng.choice((1, -1))
        tilt.append(sign * value)
    return Run(box, base.cutoff2, base.floor2, base.cmap, 1, 1, base.ntypes, tilt)


def random_direction(rng):
    while True:
        vector = [rng.gauss(0.0, 1.0) for _ in range(3)]
        norm = sum(c * c for c in vector) ** 0.5
        if norm > 1e-9:
            return [c / norm for c in vector]


def sigma_offset(sigmas):
    """Fraction differences modulo 2^32 of fractions of the box vectors."""
    return tuple(int(round(s * (1 << 32))) & M32 for s in sigmas)


def fraction_offset(run, vector):
    """Fraction differences of a Cartesian pair vector in 2^-24 nm."""
    ax, by, cz = run.box
    bx, cx, cy = run.tilt
    x, y, z = vector
    sz = z / cz
    sy = (y - sz * cy) / by
    sx = (x - sy * bx - sz * cx) / ax
    return sigma_offset((sx, sy, sz))


def skewed_offset(rng, run, reach=1.3):
    """Fraction differences of a pair up to reach times the cutoff apart in
    space, or near half a box on some axes, or anywhere."""
    choice = rng.random()
    if choice < 0.75:
        radius = cutoff_radius(run) * reach * rng.random() ** (1 / 3)
        return fraction_offset(run, [radius * c for c in random_direction(rng)])
    if choice < 0.88:
        near = fraction_offset(run, [cutoff_radius(run) * c for c in random_direction(rng)])
        return tuple((HALF + rng.randrange(-(1 << 24), 1 << 24)) & M32 if rng.random() < 0.5
                     else near[axis] for axis in range(3))
    return tuple(rng.getrandbits(32) for _ in range(3))


def loaded_kind(rng, run):
    return rng.randrange(run.ntypes) if rng.random() < 0.9 else rng.randrange(64)


def face_atom(pool, run):
    """An atom within two cutoffs of a face on most axes, so that its
    neighbours lie across the skewed faces."""
    rng = pool.rng
    reach = cutoff_radius(run) << 33
    pos = []
    for axis in range(3):
        span = min(HALF, reach // run.box[axis] + 1)
        pos.append(rng.randrange(-span, span) & M32 if rng.random() < 0.7 else rng.getrandbits(32))
    atom = pool.random_atom(kind=loaded_kind(rng, run))
    atom.pos = tuple(pos)
    return atom


def offset_atom(pool, center, offset, kind):
    """The atom j for which pos_i - pos_j is offset."""
    atom = pool.random_atom(kind=kind)
    atom.pos = tuple((center.pos[axis] - offset[axis]) & M32 for axis in range(3))
    return atom


def model_r2(run, pos_i, pos_j):
    return numeric.geometry(pos_i, pos_j, run.box, run.tilt)[2]


def model_shifts(run, pos_i, pos_j):
    """Shifts the model takes for a pair, read from its step 2 terms: +1 where
    the box vector is subtracted and -1 where it is added, for b and then a.
    Also returns x0 and x1, in 2^-25 nm."""
    ax, by, cz = run.box
    bx, cx, cy = run.tilt
    (mx, gx), (my, gy), (mz, gz) = (numeric.fraction_delta(pos_i[k], pos_j[k]) for k in range(3))
    z0 = numeric.box_term(mz, gz, cz)
    y0 = numeric.box_term(my, gy, by) + numeric.box_term(mz, gz, cy)
    x0 = (numeric.box_term(mx, gx, ax) + numeric.box_term(my, gy, bx)
          + numeric.box_term(mz, gz, cx))
    b_shift = 1 if y0 > by else -1 if y0 < -by else 0
    x1 = x0 - 2 * b_shift * bx
    a_shift = 1 if x1 > ax else -1 if x1 < -ax else 0
    vector, _ = numeric.pair_vector(pos_i, pos_j, run.box, run.tilt)
    expected = (x1 - 2 * a_shift * ax, y0 - 2 * b_shift * by, z0)
    assert vector == expected, f"model vector {vector}, its terms give {expected}"
    return b_shift, a_shift, x0, x1


def shift_offset(rng, run, b_shift, a_shift, tries=3000):
    """Fraction differences of a pair inside the cutoff that needs the given
    shifts, or None. The fractions are drawn where the comparisons of the
    shift step hold, and the model confirms each."""
    ax, by, _ = run.box
    bx, cx, cy = run.tilt
    for _ in range(tries):
        sz = rng.uniform(-0.5, 0.5)
        if b_shift:
            if sz * cy * b_shift <= 0:
                continue
            sy = b_shift * rng.uniform(0.5 - b_shift * sz * cy / by, 0.5)
        else:
            sy = rng.uniform(-0.5, 0.5)
        rest = ((sy - b_shift) * bx + sz * cx) / ax
        if a_shift:
            if rest * a_shift <= 0:
                continue
            sx = a_shift * rng.uniform(0.5 - a_shift * rest, 0.5)
        else:
            sx = rng.uniform(-0.5, 0.5)
        offset = sigma_offset((sx, sy, sz))
        if model_r2(run, offset, (0, 0, 0)) >= run.cutoff2:
            continue
        if model_shifts(run, offset, (0, 0, 0))[:2] == (b_shift, a_shift):
            return offset
    return None


def plane_offset(rng, run, plane, tries=3000):
    """Fraction differences with u = 2^31 on the axes of plane and the pair
    inside the cutoff, or None."""
    for _ in range(tries):
        offset = tuple(HALF if axis in plane else rng.getrandbits(32) for axis in range(3))
        if model_r2(run, offset, (0, 0, 0)) < run.cutoff2:
            return offset
    return None


def bisect_first(low, high, predicate):
    """Smallest value in [low, high] where a monotone predicate holds, or
    None."""
    if not predicate(high):
        return None
    while low < high:
        middle = (low + high) // 2
        if predicate(middle):
            high = middle
        else:
            low = middle + 1
    return low


def cutoff_offset(rng, run, target, tries=400):
    """Fraction differences whose r2 is exactly target, or None. With u_y and
    u_z fixed, x1 grows with u_x, so r2 grows with u_x while no shift along
    a acts and x1 is not negative."""
    radius = cutoff_radius(run)
    for _ in range(tries):
        base = fraction_offset(run, [radius * rng.random() * c for c in random_direction(rng)])

        def x1(ux):
            return model_shifts(run, (ux, base[1], base[2]), (0, 0, 0))[3]

        def r2(ux):
            return model_r2(run, (ux, base[1], base[2]), (0, 0, 0))

        low = bisect_first(0, HALF - 1, lambda ux: x1(ux) >= 0)
        high = bisect_first(0, HALF - 1, lambda ux: x1(ux) > run.box[0])
        if low is None:
            continue
        high = HALF - 1 if high is None else high - 1
        if high < low:
            continue
        ux = bisect_first(low, high, lambda value: r2(value) >= target)
        if ux is not None and r2(ux) == target:
            return (ux, base[1], base[2])
    return None


def offset_pair(bench, run, offset, tag):
    """A pair (i, j, class, run tag) with i near a face and pos_i - pos_j =
    offset."""
    rng = bench.rng
    center = face_atom(bench.pool, run)
    i_index = bench.pool.add(center)
    j_index = bench.pool.add(offset_atom(bench.pool, center, offset, loaded_kind(rng, run)))
    return (i_index, j_index, rng.randrange(3), tag)


def skewed_lists(bench, count, run_tags, max_pairs=12, reach=1.3):
    lists = []
    rng = bench.rng
    for list_id in range(count):
        rtag = run_tags[list_id % len(run_tags)]
        run = bench.runs[rtag]
        center = face_atom(bench.pool, run)
        center_index = bench.pool.add(center)
        j_indices = []
        for _ in range(rng.randrange(1, max_pairs + 1)):
            atom = offset_atom(bench.pool, center, skewed_offset(rng, run, reach),
                               loaded_kind(rng, run))
            j_indices.append(bench.pool.add(atom))
        classes = [rng.randrange(3) for _ in j_indices]
        lists.append(PairList(list_id, center_index, j_indices, classes, rtag,
                              rng.random() < 0.1))
    return lists


def listed_pairs(bench, lists):
    """(run, pos_i, pos_j) of every j entry of the lists."""
    pairs = []
    for plist in lists:
        pos_i = bench.pool.atoms[plist.i_atom].pos
        for entry in plist.entries:
            if entry.kind == "j":
                pairs.append((bench.runs[plist.rtag], pos_i, bench.pool.atoms[entry.atom].pos))
    return pairs


def both_listings(bench, pairs):
    """(run, pos_i, pos_j) of every pair in both listing orders."""
    result = []
    for a, b, _, tag in pairs:
        pos_a = bench.pool.atoms[a].pos
        pos_b = bench.pool.atoms[b].pos
        result += [(bench.runs[tag], pos_a, pos_b), (bench.runs[tag], pos_b, pos_a)]
    return result


async def play_both_listings(bench, pairs, idle_rate=0.1):
    """Plays every pair as (i, j) and then as (j, i), each as a list of its
    own. The force on j must be exactly negated between the two, and the
    energy and virial sums equal."""
    rng = bench.rng
    sums = []
    entries = []
    for flip in (False, True):
        lists = []
        for a, b, pair_class, tag in pairs:
            i_atom, j_atom = (b, a) if flip else (a, b)
            lists.append(PairList(len(lists), i_atom, [j_atom], [pair_class], tag))
        await bench.play(issue_order(lists, rng), idle_rate=idle_rate)
        await bench.drain()
        bench.check_sums()
        sums.append((int(bench.dut.part_energy.value), int(bench.dut.part_virial.value)))
        entries.append([plist.entries[1] for plist in lists])
        await bench.clear_sums()
    for (a, b, _, _), first, second in zip(pairs, *entries):
        if first.observed is None or second.observed is None:
            continue
        force_a = [signed(first.observed >> (CON_FX_LSB + FORCE_W * k), 48) for k in range(3)]
        force_b = [signed(second.observed >> (CON_FX_LSB + FORCE_W * k), 48) for k in range(3)]
        if force_a != [-f for f in force_b]:
            bench.error(f"atoms {a} and {b}: (i, j) gives {force_a} on j, (j, i) gives "
                        f"{force_b} on j")
    if sums[0] != sums[1]:
        bench.error(f"energy and virial differ between listings: {sums[0]} and {sums[1]}")
    return entries


# -----------------------------------------------------------------------------
# Skewed box tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_skewed_boxes(dut):
    """Random skewed boxes of every sign pattern, pairs near and across the
    skewed faces, every result against the model."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng), random_types(rng))
    shifts = Counter()
    for phase, signs in enumerate(TILT_SIGNS):
        tight = phase % 2 == 1
        run = skewed_run(rng, tight=tight, signs=signs, edge_rate=0.6 if tight else 0.3)
        bench.set_run(0, run)
        bench.set_run(1, run)
        bench.ready_rate = (1.0, 0.5, 0.2)[phase % 3]
        lists = skewed_lists(bench, 40, [0, 1])
        for pair_run, pos_i, pos_j in listed_pairs(bench, lists):
            if model_r2(pair_run, pos_i, pos_j) < pair_run.cutoff2:
                shifts["inside"] += 1
                b_shift, a_shift, _, _ = model_shifts(pair_run, pos_i, pos_j)
                shifts["b"] += b_shift != 0
                shifts["a"] += a_shift != 0
        await bench.play(issue_order(lists, rng), idle_rate=0.05)
        await bench.drain()
        bench.check_sums()
        await bench.clear_sums()
    bench.require_model()
    counts = bench.counts
    dut._log.info(f"pairs inside the cutoff and shifts taken: {dict(shifts)}")
    bench.finish()
    assert counts["force"] > counts["inside"] // 2 > 300, "too few pairs with a force"
    assert shifts["b"] + shifts["a"] > 0, "no pair inside the cutoff needed a shift"


@cocotb.test()
async def test_skewed_listings(dut):
    """Every pair of skewed boxes listed as (i, j) and as (j, i): forces
    exactly negated, energy and virial equal."""
    bench = Bench(dut, 73)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    for phase in range(4):
        run = skewed_run(rng, tight=phase >= 2, signs=TILT_SIGNS[2 * phase + 1])
        bench.set_run(0, run)
        bench.set_run(1, run)
        pairs = [offset_pair(bench, run, skewed_offset(rng, run, 1.0), k & 1) for k in range(60)]
        await play_both_listings(bench, pairs)
    bench.require_model()
    counts = bench.counts
    bench.finish()
    assert counts["force"] > counts["inside"] // 2 > 100, "too few pairs with a force"


@cocotb.test()
async def test_half_box_plane(dut):
    """Pairs with u = 2^31 on one or more axes inside the cutoff, with odd
    register values, in both listing orders."""
    bench = Bench(dut, 79)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    planes = Counter()

    # Design review case: ax is 3 nm plus one unit and sy = 0.2
    review = Run((50331649, 50331648, 50331648), 0x2000000, 0, CMAP_RESET, 1, 1, 64,
                 tilt=(25165824, 0, 0))
    bench.set_run(0, review)
    bench.set_run(1, review)
    step = sigma_offset((0.2,))[0]
    pairs = []
    for k in range(12):
        sz = rng.randrange(-(1 << 20), 1 << 20) if k >= 4 else 0
        offset = (HALF, step if k & 1 else -step & M32, sz & M32)
        pairs.append(offset_pair(bench, review, offset, k & 1))
    for run, pos_i, pos_j in both_listings(bench, pairs):
        dist, _, r2 = numeric.geometry(pos_i, pos_j, run.box, run.tilt)
        assert r2 < run.cutoff2, "design review pair outside the cutoff"
        planes["review"] += dist[0] == 20132660
    await play_both_listings(bench, pairs)
    assert planes["review"] == 2 * len(pairs), "design review pairs do not give x = 20,132,660"

    # Random odd boxes, the first eight with the off-diagonals at their limits
    # so that every sign pattern that puts both planes inside the cutoff is
    # tried. The plane of z never lies inside the cutoff, so its pairs are
    # drawn anywhere.
    for phase in range(12):
        run = skewed_run(rng, tight=True, signs=TILT_SIGNS[phase % 8],
                         edge_rate=1.0 if phase < 8 else 0.3, parity="odd")
        bench.set_run(0, run)
        bench.set_run(1, run)
        pairs = []
        for plane in ((0,), (1,), (0, 1)):
            for _ in range(4):
                offset = plane_offset(rng, run, plane)
                if offset is None:
                    break
                planes[plane] += 2
                pairs.append(offset_pair(bench, run, offset, len(pairs) & 1))
        for plane in ((2,), (0, 2), (1, 2), (0, 1, 2)):
            offset = tuple(HALF if axis in plane else rng.getrandbits(32) for axis in range(3))
            pairs.append(offset_pair(bench, run, offset, len(pairs) & 1))
        for pair_run, pos_i, pos_j in both_listings(bench, pairs):
            planes["inside"] += model_r2(pair_run, pos_i, pos_j) < pair_run.cutoff2
        await play_both_listings(bench, pairs)
    bench.require_model()
    dut._log.info(f"pairs on the half-box plane: {dict(planes)}")
    counts = bench.counts
    bench.finish()
    assert planes[(0,)] >= 16 and planes[(1,)] >= 16, "too few pairs on the planes of x and y"
    assert planes[(0, 1)] > 0, "no pair on both planes inside the cutoff"
    assert counts["force"] >= planes["inside"] // 2, "too few plane pairs with a force"


@cocotb.test()
async def test_shift_directions(dut):
    """Pairs inside the cutoff that need the b shift, the a shift or both, in
    both directions and both listing orders."""
    bench = Bench(dut, 83)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    seen = Counter()
    sign_patterns = ((-1, -1, -1), (1, -1, 1), (1, 1, -1), (1, 1, 1), (-1, 1, 1), (1, -1, -1))
    for signs in sign_patterns:
        run = skewed_run(rng, tight=True, signs=signs, edge_rate=1.0)
        bench.set_run(0, run)
        bench.set_run(1, run)
        pairs = []
        for b_shift in (-1, 0, 1):
            for a_shift in (-1, 0, 1):
                if not (b_shift or a_shift):
                    continue
                for _ in range(3):
                    offset = shift_offset(rng, run, b_shift, a_shift)
                    if offset is None:
                        break
                    pairs.append(offset_pair(bench, run, offset, len(pairs) & 1))
        for pair_run, pos_i, pos_j in both_listings(bench, pairs):
            assert model_r2(pair_run, pos_i, pos_j) < pair_run.cutoff2
            b_shift, a_shift, _, _ = model_shifts(pair_run, pos_i, pos_j)
            if b_shift:
                seen[SHIFT_NAMES[(b_shift, 0)]] += 1
            if a_shift:
                seen[SHIFT_NAMES[(0, a_shift)]] += 1
            if b_shift and a_shift:
                seen["both"] += 1
        await play_both_listings(bench, pairs)
    bench.require_model()
    dut._log.info(f"shifts taken by pairs inside the cutoff: {dict(seen)}")
    counts = bench.counts
    bench.finish()
    for name in list(SHIFT_NAMES.values()) + ["both"]:
        assert seen[name] >= 6, f"only {seen[name]} pairs with {name}"
    assert counts["force"] > counts["inside"] // 2, "too few shifted pairs with a force"


@cocotb.test()
async def test_skew_limits_and_cutoff(dut):
    """Off-diagonals at the skew limits in every sign pattern, and pairs at
    exactly the cutoff and one unit inside it in skewed boxes."""
    bench = Bench(dut, 89)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    edges = Counter()
    for phase, signs in enumerate(TILT_SIGNS):
        run = skewed_run(rng, tight=phase % 2 == 0, signs=signs, edge_rate=1.0, parity="even")
        ax, by, _ = run.box
        assert [2 * abs(value) for value in run.tilt] == [ax, ax, by]
        bench.set_run(0, run)
        bench.set_run(1, run)
        pairs = [offset_pair(bench, run, skewed_offset(rng, run), k & 1) for k in range(16)]
        for want in SHIFT_NAMES:
            offset = shift_offset(rng, run, *want)
            if offset is not None:
                pairs.append(offset_pair(bench, run, offset, len(pairs) & 1))
        targets = []
        for target in (run.cutoff2, run.cutoff2 - 1):
            for _ in range(3):
                offset = cutoff_offset(rng, run, target)
                if offset is not None:
                    targets.append((len(pairs), target))
                    pairs.append(offset_pair(bench, run, offset, len(pairs) & 1))
        entries = await play_both_listings(bench, pairs)
        for index, target in targets:
            name = "at" if target == run.cutoff2 else "below"
            for listing in (0, 1):
                pos_i = bench.pool.atoms[pairs[index][listing]].pos
                pos_j = bench.pool.atoms[pairs[index][1 - listing]].pos
                assert model_r2(run, pos_i, pos_j) == target
                result = entries[listing][index].result
                edges[name] += 1
                edges[name + " inside"] += result.inside
                edges[name + " force"] += any(result.force)
    bench.require_model()
    dut._log.info(f"pairs at the cutoff: {dict(edges)}")
    bench.finish()
    assert edges["at"] >= 16 and edges["at inside"] == 0, "too few pairs at the cutoff"
    assert edges["below"] >= 16 and edges["below inside"] == edges["below"], \
        "too few pairs one unit inside the cutoff"
    assert edges["below force"] >= edges["below"] // 2, "too few edge pairs with a force"


@cocotb.test()
async def test_largest_box(dut):
    """Box registers at 2^32 - 1 with off-diagonals at the skew limits and
    past them, sigma near +-1/2 on every axis, far and saturated r2."""
    bench = Bench(dut, 97)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    limit = M32 // 2
    tilts = [tuple(sign * limit for sign in signs) for signs in TILT_SIGNS]
    tilts += [(-HALF, -HALF, -HALF), (-HALF, limit, -HALF)]
    seen = Counter()
    for tilt in tilts:
        run = Run((M32, M32, M32), M32, rng.randrange(1 << 26), CMAP_RESET, 1, 1, 64, tilt)
        bench.set_run(0, run)
        bench.set_run(1, run)
        offsets = [(HALF - 1,) * 3, (HALF + 1,) * 3, (HALF,) * 3, (HALF - 2, HALF + 2, HALF)]
        for _ in range(12):
            reach = rng.choice((1 << 4, 1 << 12, 1 << 24, 1 << 28))
            offsets.append(tuple((HALF + rng.randrange(-reach, reach + 1)) & M32
                                 for _ in range(3)))
        for _ in range(10):
            offsets.append(skewed_offset(rng, run, 1.0))
        for _ in range(12):
            offsets.append(tuple(rng.choice((1, -1)) * rng.randrange(1 << 27, (1 << 28) + (1 << 26))
                                 & M32 for _ in range(3)))
        pairs = [offset_pair(bench, run, offset, k & 1) for k, offset in enumerate(offsets)]
        for pair_run, pos_i, pos_j in both_listings(bench, pairs):
            dist, _, r2 = numeric.geometry(pos_i, pos_j, pair_run.box, pair_run.tilt)
            _, _, x0, x1 = model_shifts(pair_run, pos_i, pos_j)
            seen["wide"] += max(abs(x0), abs(x1)) >= 1 << 32
            seen["widest"] = max(seen["widest"], abs(x0).bit_length(), abs(x1).bit_length())
            if max(dist) >= 1 << 28:
                seen["far"] += 1
            elif r2 == M32:
                seen["saturated"] += 1
            else:
                seen["inside"] += 1
        await play_both_listings(bench, pairs)
    bench.require_model()
    dut._log.info(f"largest box pairs: {dict(seen)}")
    counts = bench.counts
    bench.finish()
    assert seen["far"] >= 100 and seen["saturated"] > 0, "too few far or saturated pairs"
    assert seen["inside"] >= 100 and counts["force"] >= 100, "too few pairs inside the cutoff"
    assert seen["wide"] >= 50, "too few pairs whose x sums reach 2^32 half units"


@cocotb.test()
async def test_two_skewed_boxes(dut):
    """Two run sets with different skewed boxes on the two run tags, lists of
    the two interleaved, with noise on the set of the tag not read."""
    bench = Bench(dut, 101)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng), random_types(rng))
    differ = 0
    for phase in range(4):
        for tag in (0, 1):
            bench.set_run(tag, skewed_run(rng, tight=(phase + tag) % 2 == 0,
                                          signs=TILT_SIGNS[(2 * phase + 5 * tag) % 8]))
        bench.ready_rate = (1.0, 0.4, 0.7, 0.1)[phase]
        bench.set_noise = phase > 0
        lists = skewed_lists(bench, 60, [0, 1], max_pairs=10, reach=1.1)

        # The tag must matter: count pairs whose result differs under the other set
        for plist in lists:
            other = bench.runs[1 - plist.rtag]
            atom_i = bench.pool.atoms[plist.i_atom]
            for entry in plist.entries:
                if entry.kind != "j":
                    continue
                atom_j = bench.pool.atoms[entry.atom]
                own = bench.ref.pair(atom_i, atom_j, entry.pair_class, bench.runs[plist.rtag])
                swapped = bench.ref.pair(atom_i, atom_j, entry.pair_class, other)
                differ += (own.force, own.energy, own.virial) != \
                    (swapped.force, swapped.energy, swapped.virial)
        await bench.play(issue_order(lists, rng), idle_rate=(0.0, 0.1, 0.05, 0.2)[phase])
        await bench.drain()
        bench.check_sums()
        await bench.clear_sums()
    bench.require_model()
    counts = bench.counts
    bench.finish()
    assert differ > 200, f"only {differ} pairs depend on the run set"
    assert counts["force"] > counts["inside"] // 2 > 300, "too few pairs with a force"


# -----------------------------------------------------------------------------
# Group sums
# -----------------------------------------------------------------------------
def list_atoms(lists):
    atoms = []
    for plist in lists:
        atoms.append(plist.i_atom)
        atoms.extend(entry.atom for entry in plist.entries if entry.kind == "j")
    return atoms


def random_groups(bench, lists):
    for index in list_atoms(lists):
        bench.pool.atoms[index].group = bench.rng.randrange(4)


def group_runs(bench, groups, energy=None):
    for tag in (0, 1):
        run = random_run(bench.rng)
        run.groups = groups[tag]
        if energy is not None:
            run.energy = energy[tag]
        bench.set_run(tag, run)


@cocotb.test()
async def test_group_sums(dut):
    """Pairs with groups across all ten group pairs, with and without the
    energy flag, read without and with clear and read again."""
    bench = Bench(dut, 71)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    for phase in range(4):
        group_runs(bench, (1, 1), energy=[(1, 1), (0, 1), (1, 0), (0, 0)][phase])
        bench.ready_rate = [1.0, 0.4, 0.8, 0.2][phase]
        bench.set_noise = phase > 0
        lists = random_lists(bench, 40, [0, 1, 0, 1])
        random_groups(bench, lists)
        await bench.play(issue_order(lists, rng), idle_rate=[0.0, 0.2, 0.05, 0.3][phase])
        await bench.drain()
        bench.check_sums()
        await bench.read_groups()
        await bench.idle(rng.randrange(3))
        if phase & 1:
            await bench.read_groups(clear=True)
            await bench.read_groups()
    added = bench.group_pairs_added
    bench.finish()
    assert len(added) == 10, f"group pairs with energy: {sorted(added)}"


@cocotb.test()
async def test_group_sums_off(dut):
    """Runs without groups leave the sums at zero, whatever the group bits."""
    bench = Bench(dut, 73)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    for phase in range(2):
        group_runs(bench, (0, 0), energy=(1, 1))
        lists = random_lists(bench, 40, [0, 1])
        random_groups(bench, lists)
        await bench.play(issue_order(lists, rng), idle_rate=0.1 * phase)
        await bench.drain()
        bench.check_sums()
        await bench.read_groups()
    counts = bench.counts
    bench.finish()
    assert counts["energy"] > 50, "too few pairs with energy"
    assert not bench.group_pairs_added


@cocotb.test()
async def test_group_sums_mixed_runs(dut):
    """Overlapped runs with groups set on one run set only, both ways."""
    bench = Bench(dut, 79)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    for groups in ((1, 0), (0, 1), (1, 0)):
        group_runs(bench, groups)
        bench.ready_rate = 0.7
        lists = random_lists(bench, 48, [0, 1] * 6)
        random_groups(bench, lists)
        before = sum(bench.group_pairs_added.values())
        await bench.play(issue_order(lists, rng), idle_rate=0.1)
        await bench.drain()
        bench.check_sums()
        await bench.read_groups(clear=True)
        assert sum(bench.group_pairs_added.values()) > before, "no pair added to the sums"
    bench.finish()


@cocotb.test()
async def test_group_sums_same_pair(dut):
    """Back-to-back pairs of one group pair with large energies, so that the
    low slices carry, for each group pair in turn and then all in one list."""
    bench = Bench(dut, 83)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng, "wide"), random_types(rng, "wide"))
    group_runs(bench, (1, 1), energy=(1, 1))
    lists = random_lists(bench, 30, [0, 1], max_pairs=16, bubble_rate=0.0, reach=1.0)
    for plist in lists:
        pair = GROUP_PAIR_ORDER[plist.list_id % 10]
        bench.pool.atoms[plist.i_atom].group = pair[0]
        for entry in plist.entries[1:]:
            if entry.atom != plist.i_atom:
                bench.pool.atoms[entry.atom].group = pair[1]
    for interleave in (False, True):
        await bench.play(issue_order(lists, rng, interleave), idle_rate=0.0)
        await bench.drain()
        bench.check_sums()
        await bench.read_groups()
    added = bench.group_pairs_added
    counts = bench.counts
    bench.finish()
    assert len(added) == 10 and min(added.values()) >= 8, f"pairs per group pair {added}"
    assert counts["group_carry"] > 20, "too few carries between the slices"


@cocotb.test()
async def test_group_clear_and_reset(dut):
    """Clear-all between runs, a reset in mid-traffic with groups, and a read
    with clear before any pair."""
    bench = Bench(dut, 89)
    await bench.start()
    rng = bench.rng
    await bench.read_groups(clear=True)
    await bench.load_tables(random_tables(rng, "narrow"), random_types(rng, "narrow"))
    group_runs(bench, (1, 1))
    for round_index in range(3):
        lists = random_lists(bench, 30, [0, 1])
        random_groups(bench, lists)
        order = issue_order(lists, rng)
        if round_index == 1:
            # Reset while pairs are in the group path
            cut = rng.randrange(len(order) // 2, len(order))
            await bench.play(order[:cut], idle_rate=0.0)
            await bench.idle(rng.randrange(GROUP_LAT - 6, GROUP_LAT))
            await bench.reset(rng.randrange(1, 4))
            await bench.read_groups()
            continue
        await bench.play(order, idle_rate=0.1)
        await bench.drain()
        bench.check_sums()
        await bench.read_groups()
        await bench.clear_groups()
        await bench.read_groups()
    bench.finish()


@cocotb.test()
async def test_group_energy_unchanged(dut):
    """The same pairs without and with groups give the same contributions,
    i totals, energy and virial."""
    bench = Bench(dut, 97)
    await bench.start()
    rng = bench.rng
    await bench.load_tables(random_tables(rng), random_types(rng))
    runs = [random_run(rng), random_run(rng)]
    for run in runs:
        run.energy = 1
        run.virial = 1
    bench.set_run(0, runs[0])
    bench.set_run(1, runs[1])
    lists = random_lists(bench, 40, [0, 1])
    random_groups(bench, lists)
    order = issue_order(lists, rng)
    results = []
    for groups in (0, 1):
        for tag in (0, 1):
            runs[tag].groups = groups
            bench.set_run(tag, runs[tag])
        await bench.play(order, idle_rate=0.1)
        await bench.drain()
        bench.check_sums()
        observed = [entry.observed for entry in order if entry.kind == "j"]
        results.append((observed, int(dut.part_energy.value), int(dut.part_virial.value)))
        await bench.clear_sums()
    await bench.read_groups()
    bench.finish()
    assert results[0] == results[1], "contributions, energy or virial changed with groups"
