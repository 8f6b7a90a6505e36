# =============================================================================
# numeric.py : bit-exact pair arithmetic on Python integers
# =============================================================================

from dataclasses import dataclass

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
POS_BITS        = 32
DIST_LIMIT      = 1 << 28
R2_MAX          = (1 << 32) - 1
SEG_COUNT       = 256
OCTAVES         = 8
SEGS_PER_OCTAVE = 32
HORNER_T_BITS   = 16
HORNER_BITS     = 32
COEF_BITS       = 28
SHIFT_BITS      = 6
SCALAR_BITS     = 40
FORCE_BITS      = 48
ENERGY_BITS     = 64
FORCE_SHIFT     = 20
VIRIAL_SHIFT    = 12
FORCE_MAX       = (1 << 47) - 1
VIRIAL_MAX      = (1 << 63) - 1
CUTOFF2_MIN     = (1 << 13) + 1

VIRIAL_AXES = ((0, 0), (1, 1), (2, 2), (0, 1), (0, 2), (1, 2))

LANE_DISPERSION    = 0
LANE_REPULSION     = 1
LANE_ELECTROSTATIC = 2

CLASS_NORMAL   = 0
CLASS_EXCLUDED = 1
CLASS_SCALED14 = 2
CLASS_HEADER   = 3

GROUPS      = 4
GROUP_PAIRS = 10
GROUP_SUMS  = 2 * GROUP_PAIRS


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------
def sat(value, bits):
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return high if value > high else low if value < low else value


def wrap(value, bits):
    half = 1 << (bits - 1)
    return ((value + half) & ((1 << bits) - 1)) - half


def to_signed(value, bits):
    return wrap(value & ((1 << bits) - 1), bits)


def bitlength(value):
    return value.bit_length()


# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
def fraction_delta(pos_i, pos_j):
    """Magnitude m (0 to 2^31) and sign g of pos_i - pos_j modulo 2^32."""
    diff = (pos_i - pos_j) & ((1 << POS_BITS) - 1)
    sign = diff >> (POS_BITS - 1)
    magnitude = (1 << POS_BITS) - diff if sign else diff
    return magnitude, sign


def box_term(magnitude, sign, register):
    """T(k, R) in 2^-25 nm, rounded on the magnitude before the sign is applied."""
    term = (magnitude * abs(register)) >> (POS_BITS - 1)
    return -term if sign ^ (register < 0) else term


def pair_vector(pos_i, pos_j, box, tilt=(0, 0, 0)):
    """(x2, y1, z0) of steps 1 to 3 (2^-25 nm) and the diagonal signs g."""
    ax, by, cz = box
    bx, cx, cy = tilt
    mx, gx = fraction_delta(pos_i[0], pos_j[0])
    my, gy = fraction_delta(pos_i[1], pos_j[1])
    mz, gz = fraction_delta(pos_i[2], pos_j[2])

    # fraction times box matrix
    z0 = box_term(mz, gz, cz)
    y0 = box_term(my, gy, by) + box_term(mz, gz, cy)
    x0 = box_term(mx, gx, ax) + box_term(my, gy, bx) + box_term(mz, gz, cx)

    # shift along b
    if y0 > by:
        y1, x1 = y0 - 2 * by, x0 - 2 * bx
    elif y0 < -by:
        y1, x1 = y0 + 2 * by, x0 + 2 * bx
    else:
        y1, x1 = y0, x0

    # shift along a
    if x1 > ax:
        x2 = x1 - 2 * ax
    elif x1 < -ax:
        x2 = x1 + 2 * ax
    else:
        x2 = x1
    return (x2, y1, z0), (gx, gy, gz)


def geometry(pos_i, pos_j, box, tilt=(0, 0, 0)):
    """Per-axis distances (2^-24 nm), signs and r^2 (2^-24 nm^2) of a pair.

    box holds BOX_X/Y/Z (ax, by, cz) and tilt the signed (bx, cx, cy).
    """
    vector, diagonal_signs = pair_vector(pos_i, pos_j, box, tilt)
    dist = tuple(abs(v) >> 1 for v in vector)

    # A zero component keeps the sign of its diagonal term, as in release 1.0.
    # No result depends on the sign of a zero distance.
    signs = tuple((1 if v < 0 else 0) if v else g for v, g in zip(vector, diagonal_signs))
    if any(d >= DIST_LIMIT for d in dist):
        r2 = R2_MAX
    else:
        r2 = min(sum((d * d) >> 24 for d in dist), R2_MAX)
    return dist, signs, r2


# -----------------------------------------------------------------------------
# Segment index and Horner variable
# -----------------------------------------------------------------------------
def table_top(cutoff2):
    return bitlength(cutoff2 - 1)


def table_base(cutoff2):
    return table_top(cutoff2) - OCTAVES


def table_floor(cutoff2, floor2):
    """A floor at or above the cutoff clamps every pair into the top segment."""
    return max(min(floor2, (1 << table_top(cutoff2)) - 1), 1 << table_base(cutoff2))


def segment(r2, cutoff2, floor2):
    """Segment n, Horner variable t and clamp flag of a pair inside the cutoff."""
    base = table_base(cutoff2)
    floor = table_floor(cutoff2, floor2)
    clamp = r2 < floor
    q = floor if clamp else r2
    p = bitlength(q) - 1
    n = SEGS_PER_OCTAVE * (p - base) + ((q >> (p - 5)) % SEGS_PER_OCTAVE)
    w = p - 5
    rem = q % (1 << w)
    t = rem >> (w - HORNER_T_BITS) if w >= HORNER_T_BITS else rem << (HORNER_T_BITS - w)
    return n, t, clamp


def segment_start(n, cutoff2):
    """Smallest q of segment n and the log2 of its width, in 2^-24 nm^2."""
    octave, step = divmod(n, SEGS_PER_OCTAVE)
    p = table_base(cutoff2) + octave
    return (1 << p) + step * (1 << (p - 5)), p - 5


# -----------------------------------------------------------------------------
# Cubics
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Cubic:
    c0: int
    c1: int
    c2: int
    c3: int
    shift: int

    def pack(self):
        word = 0
        for index, coef in enumerate((self.c0, self.c1, self.c2, self.c3)):
            if not -(1 << (COEF_BITS - 1)) <= coef < (1 << (COEF_BITS - 1)):
                raise ValueError("coefficient %d does not fit %d bits" % (coef, COEF_BITS))
            word |= (coef & ((1 << COEF_BITS) - 1)) << (COEF_BITS * index)
        if not 0 <= self.shift < (1 << SHIFT_BITS):
            raise ValueError("shift %d out of range" % self.shift)
        return word | (self.shift << (4 * COEF_BITS))

    @classmethod
    def unpack(cls, word):
        coefs = [to_signed(word >> (COEF_BITS * k), COEF_BITS) for k in range(4)]
        shift = (word >> (4 * COEF_BITS)) & ((1 << SHIFT_BITS) - 1)
        return cls(coefs[0], coefs[1], coefs[2], coefs[3], shift)


ZERO_CUBIC = Cubic(0, 0, 0, 0, 0)


def horner(cubic, t):
    h = cubic.c3
    for coef in (cubic.c2, cubic.c1, cubic.c0):
        h = wrap(coef + ((h * t) >> HORNER_T_BITS), HORNER_BITS)
    return h


@dataclass(frozen=True)
class Segment:
    force: Cubic
    energy: Cubic

    def pack(self):
        return self.force.pack() | (self.energy.pack() << 128)

    @classmethod
    def unpack(cls, word):
        mask = (1 << 128) - 1
        return cls(Cubic.unpack(word & mask), Cubic.unpack((word >> 128) & mask))


# -----------------------------------------------------------------------------
# Class map and coefficients
# -----------------------------------------------------------------------------
DISPERSION_SLOTS    = (0, 4)
REPULSION_SLOTS     = (1, 5)
ELECTROSTATIC_SLOTS = (2, 3, 6, 7)


def lane_slots(class_map, pair_class):
    """Slot read by each lane for a pair class, None for a lane that is off."""
    byte = (class_map >> (8 * pair_class)) & 0xFF
    dispersion = DISPERSION_SLOTS[(byte >> 1) & 1] if byte & 0x01 else None
    repulsion = REPULSION_SLOTS[(byte >> 3) & 1] if byte & 0x04 else None
    electrostatic = ELECTROSTATIC_SLOTS[(byte >> 5) & 3] if byte & 0x10 else None
    return dispersion, repulsion, electrostatic


def slots_in_use(class_map):
    used = set()
    for pair_class in (CLASS_NORMAL, CLASS_EXCLUDED, CLASS_SCALED14):
        used.update(s for s in lane_slots(class_map, pair_class) if s is not None)
    return used


# -----------------------------------------------------------------------------
# Group pairs
# -----------------------------------------------------------------------------
GROUP_PAIR_ORDER = tuple((low, high) for low in range(GROUPS) for high in range(low, GROUPS))


def group_pair(group_a, group_b):
    """Number p of the unordered group pair (min, max)."""
    return GROUP_PAIR_ORDER.index((min(group_a, group_b), max(group_a, group_b)))


def type_index(type_a, type_b):
    low, high = min(type_a, type_b), max(type_a, type_b)
    return high * (high + 1) // 2 + low


def pair_coefficients(type_entries, ntypes, type_i, type_j):
    """C6 and C12 of a type pair from the packed type table."""
    if max(type_i, type_j) >= ntypes:
        return 0, 0
    return type_entries[type_index(type_i, type_j)]


def charge_product(charge_i, charge_j):
    return charge_i * charge_j


# -----------------------------------------------------------------------------
# Lane products
# -----------------------------------------------------------------------------
def saturates(value, bits):
    return sat(value, bits) != value


def lane_force(h, k, shift):
    """sat_40 of the lane product and whether the limit acted."""
    product = (h * k) >> shift
    return sat(product, SCALAR_BITS), saturates(product, SCALAR_BITS)


def lane_energy(h, k, shift):
    return (h * k) >> shift


# -----------------------------------------------------------------------------
# Force and virial
# -----------------------------------------------------------------------------
def force_vector(scalar, dist, signs):
    """Force on i (2^-20 kJ/mol/nm), magnitudes and negation per axis."""
    magnitude = abs(scalar)
    scalar_negative = 1 if scalar < 0 else 0
    force = []
    mags = []
    negs = []
    for axis in range(3):
        f = (magnitude * dist[axis]) >> FORCE_SHIFT
        assert f <= FORCE_MAX
        neg = scalar_negative ^ signs[axis]
        force.append(-f if neg else f)
        mags.append(f)
        negs.append(neg)
    return tuple(force), tuple(mags), tuple(negs)


def virial(dist, signs, mags, negs):
    result = []
    for a, b in VIRIAL_AXES:
        v = (dist[a] * mags[b]) >> VIRIAL_SHIFT
        assert v <= VIRIAL_MAX
        result.append(-v if signs[a] ^ negs[b] else v)
    return tuple(result)


# -----------------------------------------------------------------------------
# Whole pair
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class RunRegisters:
    box: tuple
    cutoff2: int
    floor2: int
    class_map: int
    energy: bool
    virial: bool
    ntypes: int
    tilt: tuple = (0, 0, 0)         # BOX_BX, BOX_CX, BOX_CY as signed values
    groups: bool = False


@dataclass(frozen=True)
class PairResult:
    inside: bool
    force: tuple        # on i; j receives the negation
    overflow: tuple     # per axis, for both atoms; all three set by a saturated scalar
    energy: int
    virial: tuple
    clamp: bool
    saturation: bool
    scalar: int
    lennard_jones: int = 0      # dispersion plus repulsion lane energy, whatever the energy flag
    coulomb: int = 0            # electrostatic lane energy, whatever the energy flag


ZERO_VIRIAL = (0, 0, 0, 0, 0, 0)


def evaluate_pair(atom_i, atom_j, pair_class, run, tables, type_entries):
    """One pair of section 7: atoms are (x, y, z, type, charge) tuples.

    tables[slot] is a list of 256 Segment values, type_entries the packed
    (C6, C12) list. Energy and virial are zero when the run flag is clear.
    """
    dist, signs, r2 = geometry(atom_i[:3], atom_j[:3], run.box, run.tilt)
    if r2 >= run.cutoff2:
        return PairResult(False, (0, 0, 0), (False,) * 3, 0, ZERO_VIRIAL, False, False, 0)

    n, t, clamp = segment(r2, run.cutoff2, run.floor2)
    c6, c12 = pair_coefficients(type_entries, run.ntypes, atom_i[3], atom_j[3])
    coefs = (c6, c12, charge_product(atom_i[4], atom_j[4]))

    scalar_sum = 0
    lane_energies = [0, 0, 0]
    saturated = False
    for lane, slot in enumerate(lane_slots(run.class_map, pair_class)):
        if slot is None:
            continue
        seg = tables[slot][n]
        lane_scalar, lane_saturated = lane_force(horner(seg.force, t), coefs[lane], seg.force.shift)
        saturated = saturated or lane_saturated
        scalar_sum += lane_scalar
        lane_energies[lane] = lane_energy(horner(seg.energy, t), coefs[lane], seg.energy.shift)
    energy_sum = sum(lane_energies)
    saturated = saturated or saturates(scalar_sum, SCALAR_BITS)
    scalar = sat(scalar_sum, SCALAR_BITS)
    energy = sat(energy_sum, ENERGY_BITS)

    force, mags, negs = force_vector(scalar, dist, signs)
    vir = virial(dist, signs, mags, negs)
    return PairResult(
        True,
        force,
        (saturated,) * 3,
        energy if run.energy else 0,
        vir if run.virial else ZERO_VIRIAL,
        clamp,
        saturated,
        scalar,
        lane_energies[LANE_DISPERSION] + lane_energies[LANE_REPULSION],
        lane_energies[LANE_ELECTROSTATIC],
    )


# -----------------------------------------------------------------------------
# Accumulator
# -----------------------------------------------------------------------------
class Accumulator:
    """Three 48-bit components with sticky overflow, added in call order."""

    def __init__(self):
        self.value = [0, 0, 0]
        self.overflow = [False, False, False]

    def add(self, force, overflow=(False, False, False)):
        for axis in range(3):
            exact = self.value[axis] + force[axis]
            wrapped = wrap(exact, FORCE_BITS)
            self.value[axis] = wrapped
            self.overflow[axis] = self.overflow[axis] or wrapped != exact or bool(overflow[axis])

    def add_accumulator(self, other):
        self.add(other.value, other.overflow)

    def clear(self):
        self.value = [0, 0, 0]
        self.overflow = [False, False, False]


def wrap64(value):
    return wrap(value, ENERGY_BITS)
