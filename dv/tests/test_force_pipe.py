# =============================================================================
# test_force_pipe.py : force pipeline against a pair arithmetic reference
# =============================================================================

import pathlib
import random
import re
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer


def read_defs():
    path = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "vmd_defs.vh"
    defs = {}
    for name, value in re.findall(r"localparam\s+(\w+)\s*=\s*(\d+)\s*;", path.read_text()):
        defs[name] = int(value)
    return defs


# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
PIPE_LAT = read_defs()["PIPE_LAT"]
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

CMAP_RESET = 0x5F3015
VIRIAL_AXES = ((0, 0), (1, 1), (2, 2), (0, 1), (0, 2), (1, 2))
LANE_SLOTS = ((0, 4), (1, 5), (2, 3, 6, 7))

M32 = (1 << 32) - 1
M48 = (1 << 48) - 1
M64 = (1 << 64) - 1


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
    """Run registers as firmware writes them, plus the derived T and F."""

    def __init__(self, box, cutoff2, floor2, cmap, energy, virial, ntypes):
        self.box = tuple(box)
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
        value |= self.top << RUN_TOP_LSB
        value |= self.ntypes << RUN_NTYPES_LSB
        return value


class Atom:
    def __init__(self, x, y, z, kind, charge):
        self.pos = (x & M32, y & M32, z & M32)
        self.kind = kind
        self.charge = charge

    def record(self):
        return (self.pos[0] | self.pos[1] << 32 | self.pos[2] << 64 | self.kind << 96
                | (self.charge & 0xFFFF) << 112)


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
        self.ready_rate = 1.0
        self.set_noise = False
        self.last_entry = None
        self.errors = []
        self.checked_pairs = 0
        self.checked_itots = 0
        self.counts = {"clamp": 0, "inside": 0, "wrap": 0, "force": 0, "energy": 0,
                       "scalar_limit": 0, "energy_limit": 0, "saturated": 0,
                       "lane_limit_only": 0, "sum_limit_only": 0, "both_limits": 0}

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
        if entry.end:
            self.expect_itot.append((self.cycle + PIPE_LAT, listsum.con()))
            del self.open_sums[entry.ltag]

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
                word = self.rng.getrandbits(199)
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
                f"{entry.pair_class}, run box {run.box} cutoff2 {run.cutoff2} floor2 "
                f"{run.floor2} cmap {run.cmap:#x} ntypes {run.ntypes}: bench {mine}, "
                f"shared {other}")

    def report(self, dut):
        if not self.available and not self.disagreements:
            dut._log.info("shared model not present, no cross-check")
            return
        dut._log.info(f"shared model compared {self.compared} pairs, "
                      f"{len(self.disagreements)} disagreements")
        for text in self.disagreements[:10]:
            dut._log.warning(f"shared model disagrees: {text}")


def shared_pair(numeric, tables, types, atom_i, atom_j, pair_class, run):
    regs = numeric.RunRegisters(box=run.box, cutoff2=run.cutoff2, floor2=run.floor2,
                                class_map=run.cmap, energy=bool(run.energy),
                                virial=bool(run.virial), ntypes=run.ntypes)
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
