# =============================================================================
# model.py : transaction-level model of the block
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import build as builder, halo, image, numeric, spread

# -----------------------------------------------------------------------------
# Builds and registers
# -----------------------------------------------------------------------------
BUILDS = {
    "small": dict(pipes=4, banks=8, capacity=4096),
    "large": dict(pipes=16, banks=32, capacity=16384),
}

RW, RO, W1C, W1P = "RW", "RO", "W1C", "W1P"

# offset: (name, access, reset, bits the register holds; the others read zero)
REGISTERS = {
    0x000: ("ID", RO, 0x564D4401, 0xFFFFFFFF),
    0x004: ("BUILD", RO, None, 0xFFFFFFFF),
    0x008: ("CTRL", W1P, 0, 0x00000001),
    0x00C: ("STATUS", RO, None, 0x0000003F),
    0x010: ("RING_BASE_LO", RW, 0, 0xFFFFFFC0),
    0x014: ("RING_BASE_HI", RW, 0, 0xFFFFFFFF),
    0x018: ("RING_SIZE", RW, 0, 0x0001FFFF),
    0x01C: ("RING_HEAD", RO, 0, 0x0000FFFF),
    0x020: ("RING_TAIL", RW, 0, 0x0000FFFF),
    0x024: ("COMPLETED", RO, 0, 0xFFFFFFFF),
    0x028: ("IRQ_STATUS", W1C, 0, 0x00000007),
    0x02C: ("IRQ_ENABLE", RW, 0, 0x00000007),
    0x030: ("ERR_CAUSE", RO, 0, 0x0000000F),
    0x034: ("ERR_ADDR_LO", RO, 0, 0xFFFFFFFF),
    0x038: ("ERR_ADDR_HI", RO, 0, 0xFFFFFFFF),
    0x03C: ("RUNS_STARTED", RO, 0, 0xFFFFFFFF),
    0x040: ("BOX_X", RW, 0, 0xFFFFFFFF),
    0x044: ("BOX_Y", RW, 0, 0xFFFFFFFF),
    0x048: ("BOX_Z", RW, 0, 0xFFFFFFFF),
    0x04C: ("CUTOFF2", RW, 0x00A3D70A, 0xFFFFFFFF),
    0x050: ("FLOOR2", RW, 0, 0xFFFFFFFF),
    0x054: ("CLASS_MAP", RW, 0x005F3015, 0x00FFFFFF),
    0x058: ("FLAGS", W1C, 0, 0x00000003),
    0x05C: ("LOADED", RO, 0, 0x007FFF07),
    0x060: ("ATOM_COUNT", RO, 0, 0x00007FFF),
    0x080: ("CNT_CTRL", W1P, 0, 0x00000001),
    0x084: ("CNT_BUSY", RO, 0, 0xFFFFFFFF),
    0x088: ("CNT_RUN", RO, 0, 0xFFFFFFFF),
    0x08C: ("CNT_ISSUE", RO, 0, 0xFFFFFFFF),
    0x090: ("CNT_STALL_BANK", RO, 0, 0xFFFFFFFF),
    0x094: ("CNT_STALL_EMPTY", RO, 0, 0xFFFFFFFF),
    0x098: ("CNT_STALL_CREDIT", RO, 0, 0xFFFFFFFF),
    0x09C: ("CNT_GAP_MAX", RO, 0, 0xFFFFFFFF),
    0x0A0: ("ENERGY_LO", RO, 0, 0xFFFFFFFF),
    0x0A4: ("ENERGY_HI", RO, 0, 0xFFFFFFFF),
    0x0B0: ("BOX_BX", RW, 0, 0xFFFFFFFF),
    0x0B4: ("BOX_CX", RW, 0, 0xFFFFFFFF),
    0x0B8: ("BOX_CY", RW, 0, 0xFFFFFFFF),
    0x0C0: ("GRID_SIZE", RW, 0x00010101, builder.GRID_SIZE_MASK),
    0x0C4: ("GRID_CTRL", RW, 0x00000001, builder.GRID_CTRL_MASK),
    0x0C8: ("HOME_LO", RW, 0, builder.HOME_MASK),
    0x0CC: ("HOME_HI", RW, 0, builder.HOME_MASK),
    0x0D0: ("LIST_CUTOFF2", RW, 0x00A3D70A, 0xFFFFFFFF),
    0x0D4: ("LIST_NLISTS", RO, 0, 0xFFFFFFFF),
    0x0D8: ("LIST_NPAIRS", RO, 0, 0xFFFFFFFF),
    0x0E0: ("SPREAD_GRID", RW, spread.GRID_RESET, spread.GRID_MASK),
    0x0E4: ("SPREAD_STALL", RO, 0, 0xFFFFFFFF),
}
OFFSET = {name: offset for offset, (name, _, _, _) in REGISTERS.items()}
COUNTERS = ("CNT_BUSY", "CNT_RUN", "CNT_ISSUE", "CNT_STALL_BANK", "CNT_STALL_EMPTY", "CNT_STALL_CREDIT",
            "CNT_GAP_MAX", "SPREAD_STALL")

IRQ_FENCE = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_ABORT = 1 << 2

FLAG_CLAMP      = 1 << 0
FLAG_SATURATION = 1 << 1

STATUS_BUSY       = 1 << 0
STATUS_ABORT_BUSY = 1 << 1
STATUS_STOPPED    = 1 << 2
STATUS_SWEEP      = 1 << 3
STATUS_RUNS_SHIFT = 4

CAUSE_NONE        = 0
CAUSE_BAD_OPCODE  = 1
CAUSE_RESERVED    = 2
CAUSE_MISALIGNED  = 3
CAUSE_RANGE       = 4
CAUSE_NOT_LOADED  = 5
CAUSE_INDEX       = 6
CAUSE_LIST_FORMAT = 7
CAUSE_LIST_COUNT  = 8
CAUSE_AXI_READ    = 9
CAUSE_AXI_WRITE   = 10
CAUSE_LIST_FULL   = 11

CAUSE_NAMES = {
    0: "NONE", 1: "BAD_OPCODE", 2: "RESERVED", 3: "MISALIGNED", 4: "RANGE", 5: "NOT_LOADED",
    6: "INDEX", 7: "LIST_FORMAT", 8: "LIST_COUNT", 9: "AXI_READ", 10: "AXI_WRITE", 11: "LIST_FULL",
}

TYPES_MAX = 64
SLOTS = 8
LIST_WORDS_MAX = (1 << 29) - 32
IMPORT_COUNT_MAX = 65536


def build_register(build):
    cfg = BUILDS[build]
    return cfg["pipes"] | (cfg["banks"] << 8) | ((cfg["capacity"] // 256) << 16)


def effective_ring_size(value):
    value &= ~1
    return min(max(value, 2), 65536)


# -----------------------------------------------------------------------------
# Vectorised pair arithmetic
# -----------------------------------------------------------------------------
# Mirrors numeric.evaluate_pair on int64 arrays. The formats bound every
# product and sum below 2^63.
MASK32 = (1 << 32) - 1


def _bitlength(values):
    return np.frexp(values.astype(np.float64))[1].astype(np.int64)


def _wrap32(values):
    return ((values + (1 << 31)) & MASK32) - (1 << 31)


def _sat(values, bits):
    return np.clip(values, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def _horner(coef, t):
    h = coef[:, 3]
    for k in (2, 1, 0):
        h = _wrap32(coef[:, k] + ((h * t) >> 16))
    return h


def _term(magnitude, sign, register):
    term = (magnitude * abs(register)) >> 31
    return np.where((sign ^ int(register < 0)) == 1, -term, term)


def batch_geometry(frac_i, frac_j, box, tilt=(0, 0, 0)):
    """Distances (2^-24 nm) and signs of section 7.2 for (n, 3) fraction arrays.

    m x |R| stays below 2^63 and every sum and shift below 2^36, so int64 holds
    every step for any register values.
    """
    ax, by, cz = (int(v) for v in box)
    bx, cx, cy = (int(v) for v in tilt)
    diff = (np.asarray(frac_i, dtype=np.int64) - np.asarray(frac_j, dtype=np.int64)) & MASK32
    sign = diff >> 31
    magnitude = np.where(sign == 1, (1 << 32) - diff, diff)
    mx, my, mz = magnitude[:, 0], magnitude[:, 1], magnitude[:, 2]
    gx, gy, gz = sign[:, 0], sign[:, 1], sign[:, 2]

    # fraction times box matrix
    z0 = _term(mz, gz, cz)
    y0 = _term(my, gy, by) + _term(mz, gz, cy)
    x0 = _term(mx, gx, ax) + _term(my, gy, bx) + _term(mz, gz, cx)

    # shift along b, then along a
    b_shift = np.where(y0 > by, -1, np.where(y0 < -by, 1, 0))
    y1 = y0 + b_shift * (2 * by)
    x1 = x0 + b_shift * (2 * bx)
    a_shift = np.where(x1 > ax, -1, np.where(x1 < -ax, 1, 0))
    x2 = x1 + a_shift * (2 * ax)

    # a zero component keeps the sign of its diagonal term, as numeric.geometry
    vector = np.stack([x2, y1, z0], axis=1)
    signs = np.where(vector == 0, sign, (vector < 0).astype(np.int64))
    return np.abs(vector) >> 1, signs


@dataclass
class PairBatch:
    inside: np.ndarray      # (n,) bool
    force: np.ndarray       # (n, 3) int64, force on i
    saturated: np.ndarray   # (n, 3) bool
    energy: np.ndarray      # (n,) int64, zero without the energy flag
    virial: np.ndarray      # (n, 6) int64, zero without the virial flag
    clamp: np.ndarray       # (n,) bool
    lennard_jones: np.ndarray = None    # (n,) int64, dispersion plus repulsion energy, whatever the flags
    coulomb: np.ndarray = None          # (n,) int64, electrostatic energy, whatever the flags
    pair_energy: np.ndarray = None      # (n,) int64, the energy of section 7.4, whatever the flags


def evaluate_batch(frac_i, frac_j, type_i, type_j, charge_i, charge_j, classes, run, table_words, c6, c12):
    """Section 7 for many pairs at once.

    table_words is an (8, 256, 2, 5) int64 array of (c0, c1, c2, c3, shift)
    for the force and energy cubic of every segment; c6 and c12 are 64 x 64
    matrices that already hold zero past the run's ntypes.
    """
    count = len(classes)

    # geometry
    dist, signs = batch_geometry(frac_i, frac_j, run.box, run.tilt)
    far = np.any(dist >= numeric.DIST_LIMIT, axis=1)
    near_dist = np.where(far[:, None], 0, dist)
    r2 = np.minimum(np.sum((near_dist * near_dist) >> 24, axis=1), numeric.R2_MAX)
    r2 = np.where(far, numeric.R2_MAX, r2)
    inside = r2 < run.cutoff2

    force = np.zeros((count, 3), dtype=np.int64)
    saturated = np.zeros((count, 3), dtype=bool)
    energy = np.zeros(count, dtype=np.int64)
    virial = np.zeros((count, 6), dtype=np.int64)
    clamp = np.zeros(count, dtype=bool)
    lennard_jones = np.zeros(count, dtype=np.int64)
    coulomb = np.zeros(count, dtype=np.int64)
    all_energy = np.zeros(count, dtype=np.int64)
    rows = np.flatnonzero(inside)
    if len(rows) == 0:
        return PairBatch(inside, force, saturated, energy, virial, clamp, lennard_jones, coulomb, all_energy)

    # segment index and Horner variable
    base = numeric.table_base(run.cutoff2)
    floor = numeric.table_floor(run.cutoff2, run.floor2)
    r2_in = r2[rows]
    clamp_in = r2_in < floor
    q = np.where(clamp_in, floor, r2_in)
    p = _bitlength(q) - 1
    seg = 32 * (p - base) + ((q >> (p - 5)) & 31)
    w = p - 5
    rem = q & ((np.int64(1) << w) - 1)
    t = np.where(w >= 16, rem >> np.maximum(w - 16, 0), rem << np.maximum(16 - w, 0))

    # lanes
    cls = classes[rows]
    ti, tj = type_i[rows], type_j[rows]
    coefs = (c6[ti, tj], c12[ti, tj], charge_i[rows] * charge_j[rows])
    scalar_sum = np.zeros(len(rows), dtype=np.int64)
    sat_in = np.zeros(len(rows), dtype=bool)
    energy_parts = []
    for lane in range(3):
        slot_of_class = np.array([
            -1 if numeric.lane_slots(run.class_map, c)[lane] is None else numeric.lane_slots(run.class_map, c)[lane]
            for c in range(4)
        ])
        slot = slot_of_class[cls]
        on = slot >= 0
        words = table_words[np.maximum(slot, 0), seg]
        hf = _horner(words[:, 0, :], t)
        he = _horner(words[:, 1, :], t)
        k = np.where(on, coefs[lane], 0)
        product = (hf * k) >> words[:, 0, 4]
        limited = _sat(product, numeric.SCALAR_BITS)
        sat_in |= limited != product
        scalar_sum += limited
        energy_parts.append(np.where(on, (he * k) >> words[:, 1, 4], 0))
    scalar = _sat(scalar_sum, numeric.SCALAR_BITS)
    sat_in |= scalar != scalar_sum

    # |h| < 2^29 and |K| <= 2^31, so three lanes stay below 2^62 and sat_64 never acts
    pair_energy = energy_parts[0] + energy_parts[1] + energy_parts[2]

    # force vector
    d_in = dist[rows]
    s_in = signs[rows]
    mag = np.abs(scalar)
    f = (mag >> 20)[:, None] * d_in + (((mag & ((1 << 20) - 1))[:, None] * d_in) >> 20)
    neg = (scalar < 0).astype(np.int64)[:, None] ^ s_in
    force[rows] = np.where(neg == 1, -f, f)
    saturated[rows] = sat_in[:, None]
    clamp[rows] = clamp_in

    # virial
    if run.virial:
        for index, (a, b) in enumerate(numeric.VIRIAL_AXES):
            v = d_in[:, a] * (f[:, b] >> 12) + ((d_in[:, a] * (f[:, b] & 0xFFF)) >> 12)
            virial[rows, index] = np.where((s_in[:, a] ^ neg[:, b]) == 1, -v, v)
    if run.energy:
        energy[rows] = pair_energy
    all_energy[rows] = pair_energy
    lennard_jones[rows] = energy_parts[numeric.LANE_DISPERSION] + energy_parts[numeric.LANE_REPULSION]
    coulomb[rows] = energy_parts[numeric.LANE_ELECTROSTATIC]
    return PairBatch(inside, force, saturated, energy, virial, clamp, lennard_jones, coulomb, all_energy)


def wrapped_sum64(values):
    """Sum of int64 values modulo 2^64 as a signed Python integer."""
    values = np.asarray(values, dtype=np.int64)
    high = int(np.sum(values >> 32))
    low = int(np.sum(values & MASK32))
    return numeric.wrap((high << 32) + low, 64)


GROUP_PAIR_INDEX = np.array([[numeric.group_pair(a, b) for b in range(numeric.GROUPS)]
                             for a in range(numeric.GROUPS)], dtype=np.int64)


def batch_group_sums(batch, group_i, group_j):
    """The twenty addends of a batch in slot order, Lennard-Jones then Coulomb for each group pair."""
    pair = GROUP_PAIR_INDEX[np.asarray(group_i, dtype=np.int64), np.asarray(group_j, dtype=np.int64)]
    sums = []
    for p in range(numeric.GROUP_PAIRS):
        rows = pair == p
        sums.append(wrapped_sum64(batch.lennard_jones[rows]))
        sums.append(wrapped_sum64(batch.coulomb[rows]))
    return sums


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
@dataclass
class StoreResult:
    descriptor_address: int
    address: int
    atom_count: int
    forces: np.ndarray           # (count, 3) int64, sign-extended 48-bit values
    overflow: np.ndarray         # (count, 3) bool
    overflow_known: np.ndarray   # (count, 3) bool, False where the bit depends on order
    energy: int
    virial: tuple
    clear: bool
    run_mark: int = 0            # runs executed before the store
    energy_start: int = 0        # runs executed before the energy total was last cleared

    @property
    def trailer_address(self):
        return image.store_layout(self.address, self.atom_count)[1]

    def expected_bytes(self):
        """(address, data, byte mask) runs the block must write."""
        out = []
        for a in range(self.atom_count):
            out.append((self.address + 32 * a, image.record_bytes(self.forces[a].tolist(), self.overflow[a]),
                        None))
        out.append((self.trailer_address, image.trailer_bytes(self.energy, self.virial), None))
        return out


@dataclass
class ExportResult:
    descriptor_address: int
    address: int
    first: int
    count: int
    forces: np.ndarray           # (count, 3) int64, sign-extended 48-bit values
    overflow: np.ndarray         # (count, 3) bool
    overflow_known: np.ndarray   # (count, 3) bool
    clear: bool


@dataclass
class ImportRecord:
    descriptor_address: int
    count: int
    adds: list                   # (atom, (fx, fy, fz), flags) of every record added
    cause: int


@dataclass
class RunRecord:
    descriptor_address: int
    registers: numeric.RunRegisters
    nlists: int
    npairs: int
    inside: int
    clamp: bool
    saturation: bool
    pair_energy: int = 0         # energy of every pair, whatever the energy flag, modulo 2^64
    group_sums: tuple = ()       # what the run added to the twenty sums, with groups set


@dataclass
class GroupStoreResult:
    descriptor_address: int
    address: int
    sums: tuple                  # twenty signed sums in slot order
    clear: bool
    cause: int
    run_start: int               # runs executed before the sums were last cleared
    run_end: int                 # runs executed before the store
    energy_added: int            # pair energy of the runs with groups since the clear, modulo 2^64
    known: bool = True           # False after a run with groups that stopped part way

    def expected_bytes(self):
        return image.group_bytes(self.sums)


@dataclass
class BuildRecord:
    descriptor_address: int
    address: int
    capacity: int
    grid: object                 # build.Grid, None when RANGE stopped it
    result: object               # build.BuildResult, None when RANGE stopped it
    cause: int


@dataclass
class BuiltList:
    """A completed BUILD_LIST, as RUN_PAIRS with built runs it."""
    address: int
    count: int
    npairs: int


@dataclass
class SpreadRecord:
    address: int                 # of the descriptor
    first: int
    count: int
    grid: int                    # SPREAD_GRID as sampled
    beats: list                  # spread.Beat, in the order sent


@dataclass
class ErrorRecord:
    cause: int
    address: int
    index: int


# -----------------------------------------------------------------------------
# Accumulators
# -----------------------------------------------------------------------------
class AccumulatorArray:
    """Exact sums since the last clear, with what the overflow bits may be.

    The stored value is the exact sum modulo 2^48 in any order. The overflow
    bit is certain when the exact sum leaves the 48-bit range (some addition
    must have wrapped), or when neither the positive nor the negative
    contributions alone can leave it (no partial sum can wrap), and otherwise
    depends on the order in which the hardware added.
    """

    LIMIT_HIGH = (1 << 47) - 1
    LIMIT_LOW = -(1 << 47)

    def __init__(self, capacity):
        self.capacity = capacity
        self.clear_all()

    def clear_all(self):
        self.total = np.zeros((self.capacity, 3), dtype=object)
        self.positive = np.zeros((self.capacity, 3), dtype=object)
        self.negative = np.zeros((self.capacity, 3), dtype=object)
        self.saturated = np.zeros((self.capacity, 3), dtype=bool)

    def clear(self, count, first=0):
        rows = slice(first, first + count)
        self.total[rows] = 0
        self.positive[rows] = 0
        self.negative[rows] = 0
        self.saturated[rows] = False

    def add(self, atoms, force, saturated):
        """Add force rows (int64) to atoms, repeated atoms allowed."""
        atoms = np.asarray(atoms, dtype=np.int64)
        if len(atoms) == 0:
            return
        bound = int(np.max(np.abs(force))) * int(np.max(np.bincount(atoms)))
        if bound < (1 << 62):
            total = np.zeros((self.capacity, 3), dtype=np.int64)
            positive = np.zeros((self.capacity, 3), dtype=np.int64)
            negative = np.zeros((self.capacity, 3), dtype=np.int64)
            np.add.at(total, atoms, force)
            np.add.at(positive, atoms, np.maximum(force, 0))
            np.add.at(negative, atoms, np.minimum(force, 0))
        else:
            total = np.zeros((self.capacity, 3), dtype=object)
            positive = np.zeros((self.capacity, 3), dtype=object)
            negative = np.zeros((self.capacity, 3), dtype=object)
            force_obj = force.astype(object)
            np.add.at(total, atoms, force_obj)
            np.add.at(positive, atoms, np.maximum(force_obj, 0))
            np.add.at(negative, atoms, np.minimum(force_obj, 0))
        self.total += total.astype(object)
        self.positive += positive.astype(object)
        self.negative += negative.astype(object)
        flags = np.zeros((self.capacity, 3), dtype=bool)
        np.logical_or.at(flags, atoms, saturated)
        self.saturated |= flags

    def read(self, count, first=0):
        rows = slice(first, first + count)
        total = self.total[rows]
        wrapped = np.array([[numeric.wrap(int(v), numeric.FORCE_BITS) for v in row] for row in total],
                           dtype=np.int64).reshape(count, 3)
        escaped = np.array([[not self.LIMIT_LOW <= int(v) <= self.LIMIT_HIGH for v in row] for row in total],
                           dtype=bool).reshape(count, 3)
        contained = np.array(
            [[int(p) <= self.LIMIT_HIGH and int(n) >= self.LIMIT_LOW for p, n in zip(prow, nrow)]
             for prow, nrow in zip(self.positive[rows], self.negative[rows])],
            dtype=bool).reshape(count, 3)
        saturated = self.saturated[rows]
        overflow = escaped | saturated
        known = escaped | saturated | contained
        return wrapped, overflow, known


# -----------------------------------------------------------------------------
# Block model
# -----------------------------------------------------------------------------
class VmdModel:
    """Firmware-visible behaviour of the block at descriptor granularity.

    Descriptors are executed when RING_TAIL is written, in ring order, with
    the registers as they are at that moment. A test that changes run
    registers between doorbells must wait until the block has started the
    earlier runs, as the specification requires of firmware.
    """

    def __init__(self, memory, build="small"):
        self.memory = memory
        self.build = build
        cfg = BUILDS[build]
        self.pipes = cfg["pipes"]
        self.banks = cfg["banks"]
        self.capacity = cfg["capacity"]
        self.read_errors = []
        self.write_errors = []
        self.accumulators = AccumulatorArray(self.capacity)
        self.reset()

    # -------------------------------------------------------------------------
    # Reset and abort
    # -------------------------------------------------------------------------
    def reset(self):
        self.regs = {name: (reset or 0) for _, (name, access, reset, _) in REGISTERS.items()
                     if access == RW}
        self.ring_head = 0
        self.completed = 0
        self.since_fence = 0
        self.irq_status = 0
        self.err_cause = 0
        self.err_addr = 0
        self.stopped = False
        self.runs_started = 0
        self.flags = 0
        self.energy_total = 0
        self.virial_total = [0] * 6
        self.energy_register = 0
        self.energy_register_known = True
        self.atoms_loaded = False
        self.atom_count = 0
        self.types_loaded = False
        self.ntypes = 0
        self.slot_loaded = [False] * SLOTS
        self.atom_frac = np.zeros((self.capacity, 3), dtype=np.int64)
        self.atom_type = np.zeros(self.capacity, dtype=np.int64)
        self.atom_charge = np.zeros(self.capacity, dtype=np.int64)
        self.atom_group = np.zeros(self.capacity, dtype=np.int64)
        self.table_words = np.zeros((SLOTS, numeric.SEG_COUNT, 2, 5), dtype=np.int64)
        self.type_entries = []
        self.accumulators.clear_all()
        self.stores = []
        self.exports = []
        self.imports = []
        self.runs = []
        self.errors = []
        self.builds = []
        self.spreads = []
        self.built = None
        self.list_nlists = 0
        self.list_npairs = 0
        self.group_stores = []
        self.clear_groups()
        self.energy_start = 0

    def clear_groups(self):
        self.group_sums = [0] * numeric.GROUP_SUMS
        self.group_known = True
        self.group_start = len(self.runs)

    def abort(self, runs_cut=0):
        """CTRL.ABORT. runs_cut counts runs the block started and the abort cut short."""
        self.ring_head = 0
        self.regs["RING_TAIL"] = 0
        self.runs_started += runs_cut
        self.accumulators.clear_all()
        self.energy_total = 0
        self.virial_total = [0] * 6
        self.energy_register = 0
        self.energy_register_known = True
        self.energy_start = len(self.runs)
        self.clear_groups()
        self.err_cause = 0
        self.err_addr = 0
        self.stopped = False
        self.irq_status |= IRQ_ABORT

    # -------------------------------------------------------------------------
    # Register interface
    # -------------------------------------------------------------------------
    @property
    def ring_base(self):
        return ((self.regs["RING_BASE_HI"] << 32) | self.regs["RING_BASE_LO"]) & ~0x3F

    @property
    def ring_size(self):
        return effective_ring_size(self.regs["RING_SIZE"])

    @property
    def irq(self):
        return bool(self.irq_status & self.regs["IRQ_ENABLE"] & 0x7)

    def loaded_register(self):
        value = int(self.atoms_loaded) | (int(self.types_loaded) << 1)
        for slot in range(SLOTS):
            value |= int(self.slot_loaded[slot]) << (8 + slot)
        value |= int(self.built is not None) << 2
        return value | ((self.ntypes if self.types_loaded else 0) << 16)

    def write(self, offset, value, strobe=0xF):
        """Register write; returns the response, 'OKAY' or 'SLVERR'."""
        if offset not in REGISTERS:
            return "SLVERR"
        name, access, _, _ = REGISTERS[offset]
        byte_mask = sum(0xFF << (8 * k) for k in range(4) if strobe & (1 << k))
        value &= byte_mask
        if access == RW:
            old = self.regs[name]
            self.regs[name] = ((old & ~byte_mask) | value) & REGISTERS[offset][3]
            if name == "RING_TAIL":
                self.doorbell()
        elif access == W1C:
            if name == "IRQ_STATUS":
                self.irq_status &= ~value
            elif name == "FLAGS":
                self.flags &= ~value
        elif access == W1P:
            if name == "CTRL" and value & 1:
                self.abort()
        return "OKAY"

    def read(self, offset):
        """(value, mask of bits the model can predict at idle, response)."""
        if offset not in REGISTERS:
            return 0, MASK32, "SLVERR"
        name, access, _, _ = REGISTERS[offset]
        mask = MASK32
        if access == RW:
            return self.regs[name], mask, "OKAY"
        if access == W1P:
            return 0, mask, "OKAY"
        known = {
            "ID": 0x564D4401,
            "BUILD": build_register(self.build),
            "STATUS": self.status_idle(),
            "RING_HEAD": self.ring_head,
            "COMPLETED": self.completed & MASK32,
            "IRQ_STATUS": self.irq_status,
            "ERR_CAUSE": self.err_cause,
            "ERR_ADDR_LO": self.err_addr & MASK32,
            "ERR_ADDR_HI": self.err_addr >> 32,
            "RUNS_STARTED": self.runs_started & MASK32,
            "FLAGS": self.flags,
            "LOADED": self.loaded_register(),
            "ATOM_COUNT": self.atom_count,
            "ENERGY_LO": self.energy_register & MASK32,
            "ENERGY_HI": (self.energy_register >> 32) & MASK32,
            "LIST_NLISTS": self.list_nlists,
            "LIST_NPAIRS": self.list_npairs,
        }
        if name in known:
            if name.startswith("ENERGY") and not self.energy_register_known:
                mask = 0
            return known[name] & mask, mask, "OKAY"
        return 0, 0, "OKAY"

    def status_idle(self):
        """STATUS once the block has settled: a stopped ring keeps its descriptors handed over."""
        if not self.stopped:
            return 0
        return STATUS_STOPPED | (STATUS_BUSY if self.ring_head != self.regs["RING_TAIL"] else 0)

    # -------------------------------------------------------------------------
    # Ring
    # -------------------------------------------------------------------------
    def doorbell(self, stop_before=None):
        """Take descriptors up to RING_TAIL, or up to index stop_before."""
        if self.stopped:
            return
        tail = self.regs["RING_TAIL"]
        while self.ring_head != tail and self.ring_head != stop_before:
            address = self.ring_base + 32 * self.ring_head
            cause = self.execute(address)
            if cause:
                self.err_cause = cause
                self.err_addr = address
                self.stopped = True
                self.irq_status |= IRQ_ERROR
                self.errors.append(ErrorRecord(cause, address, self.ring_head))
                return
            self.ring_head = (self.ring_head + 1) % self.ring_size

    def hand_over(self, tail, stop_before=None):
        """RING_TAIL write without the register path, for tests that cut the ring."""
        self.regs["RING_TAIL"] = tail
        self.doorbell(stop_before)

    def _read_fails(self, address, nbytes):
        if nbytes <= 0:
            return False
        start = address & ~0x3F
        end = address + nbytes
        return any(lo < end and start < hi for lo, hi in self.read_errors)

    def _write_fails(self, address, nbytes):
        end = address + nbytes
        return any(lo < end and address < hi for lo, hi in self.write_errors)

    # -------------------------------------------------------------------------
    # Descriptors
    # -------------------------------------------------------------------------
    def check(self, desc):
        """Decode checks of a descriptor, in cause-code order."""
        op = desc.opcode
        if op == builder.OP_BUILD_LIST:
            return self.check_build(desc)
        if op not in image.USED_BITS:
            return CAUSE_BAD_OPCODE
        built = op == image.OP_RUN_PAIRS and desc.flag(builder.BUILT_BIT)
        used = image.USED_BITS[op] | ((1 << builder.BUILT_BIT) if built else 0)
        if desc.word & ~used:
            return CAUSE_RESERVED
        if built and (desc.count or desc.address or desc.npairs):
            return CAUSE_RESERVED
        if op in image.HAS_ADDRESS and desc.address & 0x3F:
            return CAUSE_MISALIGNED
        if op == image.OP_LOAD_ATOMS and not 1 <= desc.count <= self.capacity:
            return CAUSE_RANGE
        if op == image.OP_LOAD_TABLE and desc.arg >= SLOTS:
            return CAUSE_RANGE
        if op == image.OP_LOAD_TYPES and not 1 <= desc.arg <= TYPES_MAX:
            return CAUSE_RANGE
        if op == image.OP_IMPORT_FORCES and desc.index & 0x3F:
            return CAUSE_MISALIGNED
        if op == image.OP_RUN_PAIRS and 2 * desc.count + desc.npairs > LIST_WORDS_MAX:
            return CAUSE_RANGE
        if op == image.OP_EXPORT_FORCES and desc.count == 0:
            return CAUSE_RANGE
        if op == image.OP_IMPORT_FORCES and not 1 <= desc.count <= IMPORT_COUNT_MAX:
            return CAUSE_RANGE
        if op == image.OP_RUN_PAIRS:
            needed = numeric.slots_in_use(self.regs["CLASS_MAP"])
            if not (self.atoms_loaded and self.types_loaded and all(self.slot_loaded[s] for s in needed)):
                return CAUSE_NOT_LOADED
            if built and self.built is None:
                return CAUSE_NOT_LOADED
        if op == image.OP_STORE_FORCES and not self.atoms_loaded:
            return CAUSE_NOT_LOADED

        # head checks, against ATOM_COUNT as the earlier descriptors left it
        if op == image.OP_EXPORT_FORCES:
            if desc.first >= self.atom_count or desc.count > self.atom_count - desc.first:
                return CAUSE_RANGE
            if not self.atoms_loaded:
                return CAUSE_NOT_LOADED
        if op == image.OP_IMPORT_FORCES and not self.atoms_loaded:
            return CAUSE_NOT_LOADED
        if op == image.OP_SPREAD_CHARGES:
            if (desc.count == 0 or desc.first >= self.atom_count or desc.count > self.atom_count - desc.first
                    or not spread.grid_in_range(self.regs["SPREAD_GRID"])):
                return CAUSE_RANGE
            if not self.atoms_loaded:
                return CAUSE_NOT_LOADED
        return CAUSE_NONE

    def check_build(self, desc):
        """Decode checks of BUILD_LIST; the grid is checked when it is taken."""
        capacity, list_address, cell_address, excl_address, excl = builder.descriptor_fields(desc)
        if desc.word & ~builder.USED_BITS or (not excl and excl_address):
            return CAUSE_RESERVED
        if (list_address | cell_address | (excl_address if excl else 0)) & 0x3F:
            return CAUSE_MISALIGNED
        return CAUSE_NONE

    def execute(self, address):
        if self._read_fails(address, image.DESC_BYTES):
            return CAUSE_AXI_READ
        desc = image.Descriptor.from_bytes(self.memory.read(address, image.DESC_BYTES))
        cause = self.check(desc)
        if cause:
            return cause
        op = desc.opcode
        if op == image.OP_LOAD_ATOMS:
            cause = self.load_atoms(desc)
        elif op == image.OP_LOAD_TABLE:
            cause = self.load_table(desc)
        elif op == image.OP_LOAD_TYPES:
            cause = self.load_types(desc)
        elif op == image.OP_RUN_PAIRS:
            cause = self.run_pairs(desc, address)
        elif op == image.OP_STORE_FORCES:
            cause = self.store_forces(desc, address)
        elif op == image.OP_EXPORT_FORCES:
            cause = self.export_forces(desc, address)
        elif op == image.OP_IMPORT_FORCES:
            cause = self.import_forces(desc, address)
        elif op == builder.OP_BUILD_LIST:
            cause = self.build_list(desc, address)
        elif op == image.OP_SPREAD_CHARGES:
            cause = self.spread_charges(desc, address)
        elif op == image.OP_STORE_GROUPS:
            cause = self.store_groups(desc, address)
        elif op == image.OP_FENCE:
            self.completed = (self.completed + self.since_fence + 1) & MASK32
            self.since_fence = 0
            if desc.irq:
                self.irq_status |= IRQ_FENCE
            return CAUSE_NONE
        if not cause:
            self.since_fence += 1
        return cause

    def load_atoms(self, desc):
        nbytes = desc.count * image.ATOM_BYTES
        self.atom_count = desc.count
        if self._read_fails(desc.address, nbytes):
            self.atoms_loaded = False
            return CAUSE_AXI_READ
        frac, types, charges = image.parse_atoms(self.memory.read(desc.address, nbytes), desc.count)
        self.atom_frac[:desc.count] = frac
        self.atom_type[:desc.count] = types
        self.atom_charge[:desc.count] = charges
        self.atom_group[:desc.count] = image.parse_groups(self.memory.read(desc.address, nbytes), desc.count)
        self.atoms_loaded = True
        return CAUSE_NONE

    def load_table(self, desc):
        slot = desc.arg
        if self._read_fails(desc.address, image.TABLE_BYTES):
            self.slot_loaded[slot] = False
            return CAUSE_AXI_READ
        segments = image.parse_table(self.memory.read(desc.address, image.TABLE_BYTES))
        for n, seg in enumerate(segments):
            for part, cubic in enumerate((seg.force, seg.energy)):
                self.table_words[slot, n, part] = (cubic.c0, cubic.c1, cubic.c2, cubic.c3, cubic.shift)
        self.slot_loaded[slot] = True
        return CAUSE_NONE

    def load_types(self, desc):
        ntypes = desc.arg
        nbytes = image.type_entry_count(ntypes) * image.TYPE_ENTRY_BYTES
        if self._read_fails(desc.address, nbytes):
            self.types_loaded = False
            return CAUSE_AXI_READ
        self.type_entries = image.parse_types(self.memory.read(desc.address, nbytes), ntypes)
        self.ntypes = ntypes
        self.types_loaded = True
        return CAUSE_NONE

    def run_registers(self, desc):
        return numeric.RunRegisters(
            box=(self.regs["BOX_X"], self.regs["BOX_Y"], self.regs["BOX_Z"]),
            tilt=tuple(numeric.to_signed(self.regs[name], 32) for name in ("BOX_BX", "BOX_CX", "BOX_CY")),
            cutoff2=self.regs["CUTOFF2"],
            floor2=self.regs["FLOOR2"],
            class_map=self.regs["CLASS_MAP"],
            energy=desc.energy,
            virial=desc.virial,
            ntypes=self.ntypes,
            groups=desc.groups,
        )

    def type_matrices(self, ntypes):
        c6 = np.zeros((TYPES_MAX, TYPES_MAX), dtype=np.int64)
        c12 = np.zeros((TYPES_MAX, TYPES_MAX), dtype=np.int64)
        for high in range(ntypes):
            for low in range(high + 1):
                e6, e12 = self.type_entries[numeric.type_index(low, high)]
                c6[low, high] = c6[high, low] = e6
                c12[low, high] = c12[high, low] = e12
        return c6, c12

    def parse_list(self, desc):
        """(i, j, class) arrays of a list, or the cause that stops the ring."""
        nwords = 2 * desc.count + desc.npairs
        nbytes = 2 * nwords
        if self._read_fails(desc.address, nbytes):
            return None, CAUSE_AXI_READ
        words = np.frombuffer(self.memory.read(desc.address, nbytes), dtype="<u2").astype(np.int64)
        pairs_i = []
        pairs_j = []
        pairs_class = []
        position = 0
        consumed = 0
        for _ in range(desc.count):
            if position + 2 > nwords:
                return None, CAUSE_LIST_COUNT
            head, length = int(words[position]), int(words[position + 1])
            if head >> 14 != numeric.CLASS_HEADER:
                return None, CAUSE_LIST_FORMAT
            i = head & 0x3FFF
            if i >= self.atom_count:
                return None, CAUSE_INDEX
            if consumed + length > desc.npairs:
                return None, CAUSE_LIST_COUNT
            entries = words[position + 2:position + 2 + length]
            classes = entries >> 14
            j = entries & 0x3FFF
            if np.any(classes == numeric.CLASS_HEADER):
                return None, CAUSE_LIST_FORMAT
            if np.any(j >= self.atom_count):
                return None, CAUSE_INDEX
            pairs_i.append(np.full(length, i, dtype=np.int64))
            pairs_j.append(j)
            pairs_class.append(classes)
            position += 2 + length
            consumed += length
        if consumed != desc.npairs:
            return None, CAUSE_LIST_COUNT
        if not pairs_i:
            empty = np.zeros(0, dtype=np.int64)
            return (empty, empty, empty), CAUSE_NONE
        return (np.concatenate(pairs_i), np.concatenate(pairs_j), np.concatenate(pairs_class)), CAUSE_NONE

    def run_pairs(self, desc, address):
        run = self.run_registers(desc)
        self.runs_started += 1
        if desc.flag(builder.BUILT_BIT):
            desc = self.built
        parsed, cause = self.parse_list(desc)
        if cause:
            # pairs issued before the stop add to the sums, which the model does not follow
            if run.groups:
                self.group_known = False
            return cause
        pair_i, pair_j, classes = parsed
        batch = self.evaluate(pair_i, pair_j, classes, run)
        self.accumulators.add(np.concatenate([pair_i, pair_j]),
                              np.concatenate([batch.force, -batch.force]),
                              np.concatenate([batch.saturated, batch.saturated]))
        self.energy_total = numeric.wrap(self.energy_total + wrapped_sum64(batch.energy), 64)
        for k in range(6):
            self.virial_total[k] = numeric.wrap(self.virial_total[k] + wrapped_sum64(batch.virial[:, k]), 64)
        clamp = bool(np.any(batch.clamp))
        saturation = bool(np.any(batch.saturated))
        self.flags |= (FLAG_CLAMP if clamp else 0) | (FLAG_SATURATION if saturation else 0)
        if run.energy:
            # The energy registers follow the totals only when a store collects them
            self.energy_register_known = False
        pair_energy = wrapped_sum64(batch.pair_energy)
        added = ()
        if run.groups:
            added = tuple(batch_group_sums(batch, self.atom_group[pair_i], self.atom_group[pair_j]))
            self.group_sums = [numeric.wrap(total + value, 64) for total, value in zip(self.group_sums, added)]
        self.runs.append(RunRecord(address, run, desc.count, desc.npairs, int(np.count_nonzero(batch.inside)),
                                   clamp, saturation, pair_energy, added))
        return CAUSE_NONE

    def evaluate(self, pair_i, pair_j, classes, run):
        c6, c12 = self.type_matrices(run.ntypes)
        return evaluate_batch(
            self.atom_frac[pair_i], self.atom_frac[pair_j],
            self.atom_type[pair_i], self.atom_type[pair_j],
            self.atom_charge[pair_i], self.atom_charge[pair_j],
            classes, run, self.table_words, c6, c12,
        )

    def store_forces(self, desc, address):
        count = self.atom_count
        trailer = image.store_layout(desc.address, count)[1]
        if self._write_fails(desc.address, trailer + image.TRAILER_BYTES - desc.address):
            return CAUSE_AXI_WRITE
        forces, overflow, known = self.accumulators.read(count)
        self.stores.append(StoreResult(address, desc.address, count, forces, overflow, known,
                                       self.energy_total, tuple(self.virial_total), desc.clear,
                                       run_mark=len(self.runs), energy_start=self.energy_start))
        self.write_records(desc.address, forces, overflow)
        self.memory.write(trailer, image.trailer_bytes(self.energy_total, self.virial_total))
        self.energy_register = self.energy_total
        self.energy_register_known = True
        if desc.clear:
            self.accumulators.clear(count)
            self.energy_total = 0
            self.virial_total = [0] * 6
            self.energy_register = 0
            self.energy_start = len(self.runs)
        return CAUSE_NONE

    def store_groups(self, desc, address):
        """STORE_GROUPS: every sum is read, so a clear cut by a write error still zeroes all twenty."""
        cause = CAUSE_AXI_WRITE if self._write_fails(desc.address, image.GROUP_BYTES) else CAUSE_NONE
        added = 0
        for run in self.runs[self.group_start:]:
            if run.registers.groups:
                added = numeric.wrap(added + run.pair_energy, 64)
        self.group_stores.append(GroupStoreResult(address, desc.address, tuple(self.group_sums), desc.clear, cause,
                                                  self.group_start, len(self.runs), added, self.group_known))
        if not cause:
            self.memory.write(desc.address, image.group_bytes(self.group_sums))
        if desc.clear:
            self.clear_groups()
        return cause

    def write_records(self, address, forces, overflow):
        """Records into the model's memory; an overflow bit the order decides is written as predicted."""
        data = b"".join(image.record_bytes(f.tolist(), o) for f, o in zip(forces, overflow))
        self.memory.write(address, data)

    def export_forces(self, desc, address):
        if self._write_fails(desc.address, image.export_bytes(desc.count)):
            return CAUSE_AXI_WRITE
        forces, overflow, known = self.accumulators.read(desc.count, desc.first)
        self.exports.append(ExportResult(address, desc.address, desc.first, desc.count, forces, overflow, known,
                                         desc.clear))
        self.write_records(desc.address, forces, overflow)
        if desc.clear:
            self.accumulators.clear(desc.count, desc.first)
        return CAUSE_NONE

    def import_forces(self, desc, address):
        count = desc.count
        index_beats = -(-count // image.INDEX_WORDS_PER_BEAT)
        record_beats = -(-count // image.RECORDS_PER_BEAT)
        index_errors = frozenset(b for b in range(index_beats)
                                 if self._read_fails(desc.index + image.BEAT_BYTES * b, image.BEAT_BYTES))
        record_errors = frozenset(m for m in range(record_beats)
                                  if self._read_fails(desc.address + image.BEAT_BYTES * m, image.BEAT_BYTES))
        words = np.frombuffer(self.memory.read(desc.index, image.INDEX_WORD_BYTES * count), dtype="<u2")
        records = image.parse_record_values(self.memory.read(desc.address, image.RECORD_BYTES * count), count)
        adds, cause = halo.import_walk(words.tolist(), records, self.atom_count, index_errors, record_errors)
        self.imports.append(ImportRecord(address, count, adds, cause or CAUSE_NONE))
        if adds:
            atoms = np.array([atom for atom, _, _ in adds], dtype=np.int64)
            force = np.array([[numeric.to_signed(v, numeric.FORCE_BITS) for v in values] for _, values, _ in adds],
                             dtype=np.int64)
            flags = np.array([[bool(flag >> axis & 1) for axis in range(3)] for _, _, flag in adds], dtype=bool)
            self.accumulators.add(atoms, force, flags)
        return cause or CAUSE_NONE

    # -------------------------------------------------------------------------
    # Charge spreading
    # -------------------------------------------------------------------------
    def spread_charges(self, desc, address):
        """SPREAD_CHARGES once taken, with SPREAD_GRID as it is now.

        The record holds every beat of the packet. After an abort the block
        sends only a prefix of them, followed by spread.Beat.closing() when
        spread.open_after() holds for the number transferred.
        """
        grid = self.regs["SPREAD_GRID"]
        beats = spread.spread_beats(self.atom_frac, self.atom_charge, desc.first, desc.count, grid)
        self.spreads.append(SpreadRecord(address, desc.first, desc.count, grid, beats))
        return CAUSE_NONE

    # -------------------------------------------------------------------------
    # List build
    # -------------------------------------------------------------------------
    def build_list(self, desc, address):
        """BUILD_LIST once taken: grid and atoms are checked, in cause-code order, before the build
        starts, and a refused build keeps the list built before it."""
        capacity, list_address, cell_address, excl_address, excl = builder.descriptor_fields(desc)
        grid = builder.Grid.from_registers(self.regs["GRID_SIZE"], self.regs["GRID_CTRL"], self.regs["HOME_LO"],
                                           self.regs["HOME_HI"])
        refused = CAUSE_RANGE if not grid.range_ok() else CAUSE_NOT_LOADED if not self.atoms_loaded else None
        if refused:
            self.builds.append(BuildRecord(address, list_address, capacity, None, None, refused))
            return refused
        self.built = None
        box6 = tuple(self.regs[name] for name in ("BOX_X", "BOX_Y", "BOX_Z", "BOX_BX", "BOX_CX", "BOX_CY"))
        fc = builder.filter_setup(box6, self.regs["LIST_CUTOFF2"])

        # cell table and exclusion rows as read, with their failing beats
        ncells = grid.ncells
        cell_beats = image.beats(4 * ncells)
        cell_words = np.frombuffer(self.memory.read(cell_address, 4 * ncells), dtype="<u4")
        cell_errors = frozenset(b for b in range(cell_beats)
                                if self._read_fails(cell_address + image.BEAT_BYTES * b, image.BEAT_BYTES))
        excl_row = None
        row_errors = frozenset()
        if excl:
            def excl_row(atom):
                row = self.memory.read(excl_address + builder.EXCL_ROW_BYTES * atom, builder.EXCL_ROW_BYTES)
                return np.frombuffer(row, dtype="<u2").tolist()
            if self.read_errors:
                row_errors = frozenset(a for a in range(self.atom_count)
                                       if self._read_fails(excl_address + builder.EXCL_ROW_BYTES * a,
                                                           builder.EXCL_ROW_BYTES))

        def write_fails(beat):
            return self._write_fails(list_address + image.BEAT_BYTES * beat, image.BEAT_BYTES)

        result = builder.build_list(grid, cell_words, self.atom_frac[:self.atom_count], fc, capacity, excl_row,
                                    cell_errors, row_errors, write_fails)
        if len(result.words):
            self.memory.write(list_address, result.data())
        cause = result.cause or CAUSE_NONE
        self.builds.append(BuildRecord(address, list_address, capacity, grid, result, cause))
        if cause:
            return cause
        self.built = BuiltList(list_address, result.nlists, result.npairs)
        self.list_nlists = result.nlists
        self.list_npairs = result.npairs
        return CAUSE_NONE
