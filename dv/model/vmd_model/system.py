# =============================================================================
# system.py : synthetic water box and half neighbor lists
# =============================================================================

import math
from dataclasses import dataclass, field, replace

import numpy as np

from . import numeric, reference, tables

# -----------------------------------------------------------------------------
# Force field
# -----------------------------------------------------------------------------
# TIP3P water and united-atom alkane sites (sigma nm, epsilon kJ/mol, charge e)
TYPE_OW  = 0
TYPE_HW  = 1
TYPE_CH3 = 2
TYPE_CH2 = 3

TYPE_PARAMS = (
    ("OW",  0.315061, 0.636386),
    ("HW",  0.0,      0.0),
    ("CH3", 0.375,    0.814817),
    ("CH2", 0.395,    0.382465),
)

WATER_OH        = 0.09572
WATER_HOH       = 104.52
WATER_CHARGE_O  = -0.834
WATER_CHARGE_H  = 0.417
CHAIN_BOND      = 0.154
CHAIN_ANGLE     = 114.0
CHAIN_CHARGES   = (0.12, -0.12, -0.12, 0.12)
ATOM_DENSITY    = 100.0      # atoms per nm^3
HEAVY_CONTACT   = 0.26       # nm, closest approach of two LJ sites when placing
MIN_CONTACT     = 0.16       # nm, closest approach of any other two atoms

POSITION_SCALE = 2.0 ** 32

# Box vectors of the triclinic shapes per unit length d, in lower-triangular form
SHAPES = {
    "ortho": None,
    "dodecahedron": ((1.0, 0.0, 0.0),
                     (0.0, 1.0, 0.0),
                     (0.5, 0.5, math.sqrt(2.0) / 2.0)),
    "octahedron": ((1.0, 0.0, 0.0),
                   (1.0 / 3.0, 2.0 * math.sqrt(2.0) / 3.0, 0.0),
                   (-1.0 / 3.0, math.sqrt(2.0) / 3.0, math.sqrt(6.0) / 3.0)),
}


def lj_coefficients(type_a, type_b):
    """C6 and C12 (kJ/mol nm^6, nm^12) with Lorentz-Berthelot mixing."""
    _, sigma_a, eps_a = TYPE_PARAMS[type_a]
    _, sigma_b, eps_b = TYPE_PARAMS[type_b]
    eps = math.sqrt(eps_a * eps_b)
    sigma = 0.5 * (sigma_a + sigma_b)
    if eps == 0.0:
        return 0.0, 0.0
    return 4.0 * eps * sigma ** 6, 4.0 * eps * sigma ** 12


def charge_to_int(charge):
    return int(round(charge / tables.CHARGE_UNIT))


# -----------------------------------------------------------------------------
# System
# -----------------------------------------------------------------------------
@dataclass
class System:
    box_reg: tuple                  # BOX_X/Y/Z register values, 2^-24 nm
    frac: np.ndarray                # (N, 3) uint32 box fractions
    types: np.ndarray               # (N,) int
    charges: np.ndarray             # (N,) int, 2^-12 e
    ntypes: int
    c6_unit: float
    c12_unit: float
    c6: np.ndarray                  # (ntypes, ntypes) int
    c12: np.ndarray
    molecules: list = field(default_factory=list)
    excluded: set = field(default_factory=set)
    scaled14: set = field(default_factory=set)
    tilt_reg: tuple = (0, 0, 0)     # BOX_BX/CX/CY register values, signed
    shape: str = "ortho"
    groups: np.ndarray = None       # (N,) int, 0 to 3; None puts every atom in group 0

    @property
    def count(self):
        return len(self.types)

    @property
    def orthorhombic(self):
        return not any(self.tilt_reg)

    @property
    def box_nm(self):
        """Diagonal ax, by and cz."""
        return np.array(self.box_reg, dtype=np.float64) * tables.LENGTH_UNIT

    @property
    def box_matrix_nm(self):
        """Rows a, b and c."""
        return reference.box_matrix(self.box_reg, self.tilt_reg) * tables.LENGTH_UNIT

    def tilt_register_words(self):
        """BOX_BX, BOX_CX and BOX_CY as unsigned 32-bit register words."""
        return tuple(v & 0xFFFFFFFF for v in self.tilt_reg)

    def within_limits(self, cutoff_nm, cutoff2=None):
        return within_limits(self.box_reg, self.tilt_reg, cutoff_nm, cutoff2)

    def positions_nm(self):
        if self.orthorhombic:
            return self.frac.astype(np.float64) / POSITION_SCALE * self.box_nm
        return (self.frac.astype(np.float64) / POSITION_SCALE) @ self.box_matrix_nm

    def charges_e(self):
        return self.charges.astype(np.float64) * tables.CHARGE_UNIT

    def group_array(self):
        if self.groups is None:
            return np.zeros(self.count, dtype=np.int64)
        return np.asarray(self.groups, dtype=np.int64)

    def c6_nm(self):
        return self.c6.astype(np.float64) * self.c6_unit

    def c12_nm(self):
        return self.c12.astype(np.float64) * self.c12_unit

    def type_entries(self):
        """(C6, C12) integers in the packed (min, max) order of the type table."""
        entries = []
        for high in range(self.ntypes):
            for low in range(high + 1):
                entries.append((int(self.c6[low, high]), int(self.c12[low, high])))
        return entries

    def atoms(self):
        """Atom tuples (x, y, z, type, charge) as plain integers."""
        return [
            (int(x), int(y), int(z), int(t), int(q))
            for (x, y, z), t, q in zip(self.frac.tolist(), self.types.tolist(), self.charges.tolist())
        ]

    def pair_class(self, a, b):
        key = (min(a, b), max(a, b))
        if key in self.scaled14:
            return numeric.CLASS_SCALED14
        if key in self.excluded:
            return numeric.CLASS_EXCLUDED
        return numeric.CLASS_NORMAL


def within_limits(box_reg, tilt_reg, cutoff_nm, cutoff2=None):
    """Skew limits of the geometry and a cutoff below half the shortest diagonal.

    With the CUTOFF2 value given, a pair half a diagonal apart must also fall
    outside the cutoff after its distance is truncated to 2^-24 nm.
    """
    ax, by, _ = box_reg
    bx, cx, cy = tilt_reg
    skew = 2 * abs(bx) <= ax and 2 * abs(cx) <= ax and 2 * abs(cy) <= by
    inside = 2.0 * cutoff_nm < min(box_reg) * tables.LENGTH_UNIT
    if cutoff2 is not None:
        inside = inside and all(cutoff2 <= ((length >> 1) ** 2 >> 24) for length in box_reg)
    return skew and inside


def quantize_types(ntypes=len(TYPE_PARAMS)):
    c6 = np.zeros((ntypes, ntypes))
    c12 = np.zeros((ntypes, ntypes))
    for a in range(ntypes):
        for b in range(ntypes):
            c6[a, b], c12[a, b] = lj_coefficients(a, b)
    c6_unit = tables.choose_unit(np.max(np.abs(c6)))
    c12_unit = tables.choose_unit(np.max(np.abs(c12)))
    c6_int = np.rint(c6 / c6_unit).astype(np.int64)
    c12_int = np.rint(c12 / c12_unit).astype(np.int64)
    return c6_unit, c12_unit, c6_int, c12_int


# -----------------------------------------------------------------------------
# Molecule shapes
# -----------------------------------------------------------------------------
def water_shape():
    half = math.radians(WATER_HOH) / 2.0
    return np.array([
        [0.0, 0.0, 0.0],
        [WATER_OH * math.sin(half), WATER_OH * math.cos(half), 0.0],
        [-WATER_OH * math.sin(half), WATER_OH * math.cos(half), 0.0],
    ])


def chain_shape():
    half = math.radians(CHAIN_ANGLE) / 2.0
    points = np.array([[k * CHAIN_BOND * math.sin(half), (k % 2) * CHAIN_BOND * math.cos(half), 0.0]
                       for k in range(4)])
    return points - points.mean(axis=0)


def random_rotation(rng):
    q = rng.normal(size=4)
    q /= np.linalg.norm(q)
    w, x, y, z = q
    return np.array([
        [1 - 2 * (y * y + z * z), 2 * (x * y - z * w), 2 * (x * z + y * w)],
        [2 * (x * y + z * w), 1 - 2 * (x * x + z * z), 2 * (y * z - x * w)],
        [2 * (x * z - y * w), 2 * (y * z + x * w), 1 - 2 * (x * x + y * y)],
    ])


def _clearance(points, kinds, placed, placed_kinds, box, matrix=None):
    """Smallest ratio of distance to the required contact over placed atoms.

    Without a box matrix the box is orthorhombic with the lengths in box.
    """
    if len(placed) == 0:
        return np.inf
    centre = points.mean(axis=0)
    delta = placed - centre
    if matrix is None:
        delta -= box * np.rint(delta / box)
    else:
        # every image is at least |sigma_k| plane spacings away, which rules out most atoms
        inverse = np.linalg.inv(matrix)
        sigma = delta @ inverse
        sigma -= np.rint(sigma)
        spacing = 1.0 / np.linalg.norm(inverse, axis=0)
        close = np.max(np.abs(sigma) * spacing, axis=1) < 0.7
        delta = reference.nearest_image(sigma[close], matrix)
        placed_kinds = placed_kinds[close]
    near = np.einsum("ij,ij->i", delta, delta) < 0.7 * 0.7
    near_delta = delta[near]
    near_heavy = placed_kinds[near] != TYPE_HW
    best = np.inf
    for point, kind in zip(points - centre, kinds):
        offset = near_delta - point
        if len(offset) == 0:
            continue
        contact = np.where(near_heavy & (kind != TYPE_HW), HEAVY_CONTACT, MIN_CONTACT)
        best = min(best, float(np.min(np.sqrt(np.einsum("ij,ij->i", offset, offset)) / contact)))
    return best


# -----------------------------------------------------------------------------
# Water box
# -----------------------------------------------------------------------------
def shape_registers(shape, volume_nm3):
    """BOX_X/Y/Z and BOX_BX/CX/CY of a box shape with the given volume.

    The diagonals of a skewed shape are rounded to even values, so that an
    off-diagonal of exactly half a diagonal stays exact, and every
    off-diagonal is limited to half its diagonal in integers.
    """
    if SHAPES[shape] is None:
        length = volume_nm3 ** (1.0 / 3.0)
        return (int(round(length / tables.LENGTH_UNIT)),) * 3, (0, 0, 0)
    vectors = np.array(SHAPES[shape])
    scale = (volume_nm3 / np.prod(np.diag(vectors))) ** (1.0 / 3.0) / tables.LENGTH_UNIT
    box_reg = tuple(2 * int(round(scale * vectors[k, k] / 2.0)) for k in range(3))
    ax, by, _ = box_reg
    tilt_reg = []
    for (row, col), limit in zip(((1, 0), (2, 0), (2, 1)), (ax // 2, ax // 2, by // 2)):
        value = int(round(scale * vectors[row, col]))
        tilt_reg.append(max(-limit, min(limit, value)))
    return box_reg, tuple(tilt_reg)


def water_box(atoms=4096, seed=1, chains=None, density=ATOM_DENSITY, shape="ortho"):
    """Rigid TIP3P waters and a few 4-site chains at water density.

    The chains (CH3-CH2-CH2-CH3) carry the 1-2 and 1-3 exclusions and one
    scaled 1-4 pair each. Their count is the smallest that makes the water
    atoms a multiple of three (4,096 atoms: 1,360 waters and 4 chains).
    shape is "ortho" (a cube), "dodecahedron" or "octahedron" (SHAPES).
    """
    if shape not in SHAPES:
        raise ValueError("unknown box shape %r" % shape)
    rng = np.random.default_rng(seed)
    if chains is None:
        chains = next(c for c in range(1, 4) if (atoms - 4 * c) % 3 == 0)
        if chains < 3:
            chains += 3
    if (atoms - 4 * chains) % 3 or atoms < 4 * chains:
        raise ValueError("atom count does not split into waters and chains")
    waters = (atoms - 4 * chains) // 3

    box_reg, tilt_reg = shape_registers(shape, atoms / density)
    box = np.array(box_reg, dtype=np.float64) * tables.LENGTH_UNIT
    matrix = None if shape == "ortho" else reference.box_matrix(box_reg, tilt_reg) * tables.LENGTH_UNIT

    sites_needed = waters + 2 * chains
    per_axis = math.ceil(sites_needed ** (1.0 / 3.0))
    while per_axis ** 3 < sites_needed:
        per_axis += 1
    spacing = box / per_axis
    grid = np.stack(np.meshgrid(*[np.arange(per_axis)] * 3, indexing="ij"), axis=-1).reshape(-1, 3)
    order = rng.permutation(len(grid))
    if matrix is None:
        sites = (grid[order] + 0.5) * spacing
    else:
        sites = ((grid[order] + 0.5) / per_axis) @ matrix

    positions = []
    types = []
    charges = []
    molecules = []
    excluded = set()
    scaled14 = set()
    placed = np.zeros((atoms, 3))
    placed_kinds = np.zeros(atoms, dtype=np.int64)
    placed_count = 0
    site = 0

    def place(shape, kinds, charge_list):
        nonlocal placed_count, site
        needed = 1.0
        for attempt in range(4000):
            if attempt % 200 == 199:
                site += 1
                needed *= 0.97
            centre = sites[site % len(sites)] + rng.uniform(-0.03, 0.03, size=3)
            points = centre + shape @ random_rotation(rng).T
            clearance = _clearance(points, kinds, placed[:placed_count], placed_kinds[:placed_count], box, matrix)
            if clearance >= needed:
                break
        else:
            raise RuntimeError("could not place a molecule")
        site += 1
        first = len(types)
        indices = list(range(first, first + len(kinds)))
        positions.extend(points)
        types.extend(kinds)
        charges.extend(charge_list)
        molecules.append(indices)
        placed[placed_count:placed_count + len(points)] = points
        placed_kinds[placed_count:placed_count + len(points)] = kinds
        placed_count += len(points)
        return indices

    for _ in range(chains):
        idx = place(chain_shape(), [TYPE_CH3, TYPE_CH2, TYPE_CH2, TYPE_CH3],
                    [charge_to_int(c) for c in CHAIN_CHARGES])
        site += 1
        for a in range(4):
            for b in range(a + 1, 4):
                if b - a <= 2:
                    excluded.add((idx[a], idx[b]))
                else:
                    scaled14.add((idx[a], idx[b]))

    q_o = charge_to_int(WATER_CHARGE_O)
    q_h = charge_to_int(WATER_CHARGE_H)
    for _ in range(waters):
        idx = place(water_shape(), [TYPE_OW, TYPE_HW, TYPE_HW], [q_o, q_h, q_h])
        excluded.update({(idx[0], idx[1]), (idx[0], idx[2]), (idx[1], idx[2])})

    fractions = np.array(positions) / box if matrix is None else np.array(positions) @ np.linalg.inv(matrix)
    frac = np.mod(np.floor(fractions * POSITION_SCALE), POSITION_SCALE).astype(np.uint64)
    c6_unit, c12_unit, c6, c12 = quantize_types()
    return System(
        box_reg=box_reg,
        frac=frac.astype(np.uint32),
        types=np.array(types, dtype=np.int64),
        charges=np.array(charges, dtype=np.int64),
        ntypes=len(TYPE_PARAMS),
        c6_unit=c6_unit,
        c12_unit=c12_unit,
        c6=c6,
        c12=c12,
        molecules=molecules,
        excluded=excluded,
        scaled14=scaled14,
        tilt_reg=tilt_reg,
        shape=shape,
    )


# -----------------------------------------------------------------------------
# Atom groups
# -----------------------------------------------------------------------------
def solute_groups(system, first=3, second=3):
    """The first molecules in group 1, the next ones in group 2 and the rest in group 0.

    The water box places its chains first, so group 1 holds chains with
    their exclusions and 1-4 pairs.
    """
    groups = np.zeros(system.count, dtype=np.int64)
    for molecule in system.molecules[:first]:
        groups[molecule] = 1
    for molecule in system.molecules[first:first + second]:
        groups[molecule] = 2
    return groups


def random_groups(system, rng):
    return rng.integers(0, 4, size=system.count).astype(np.int64)


def with_groups(system, groups):
    return replace(system, groups=np.asarray(groups, dtype=np.int64))


# -----------------------------------------------------------------------------
# Neighbor lists
# -----------------------------------------------------------------------------
@dataclass
class NeighborList:
    """i-lists as (i, j array, class array); i may repeat after a split."""

    lists: list

    @property
    def count(self):
        return len(self.lists)

    @property
    def npairs(self):
        return int(sum(len(j) for _, j, _ in self.lists))

    def flatten(self):
        if not self.lists:
            empty = np.zeros(0, dtype=np.int64)
            return empty, empty, empty
        i = np.concatenate([np.full(len(j), i, dtype=np.int64) for i, j, _ in self.lists])
        j = np.concatenate([np.asarray(j, dtype=np.int64) for _, j, _ in self.lists])
        c = np.concatenate([np.asarray(c, dtype=np.int64) for _, _, c in self.lists])
        return i, j, c

    def pair_key_set(self):
        i, j, c = self.flatten()
        return sorted(zip(np.minimum(i, j).tolist(), np.maximum(i, j).tolist(), c.tolist()))


def find_pairs(system, cutoff_nm):
    """Every unordered pair closer than cutoff_nm, by cell lists (i < j)."""
    if not system.orthorhombic:
        return find_pairs_skewed(system, cutoff_nm)
    pos = system.positions_nm()
    box = system.box_nm
    cells = np.maximum(1, np.floor(box / cutoff_nm).astype(int))
    cell_of = np.minimum((pos / box * cells).astype(int), cells - 1)
    flat = (cell_of[:, 0] * cells[1] + cell_of[:, 1]) * cells[2] + cell_of[:, 2]
    members = [np.flatnonzero(flat == c) for c in range(int(np.prod(cells)))]

    found_i = []
    found_j = []
    for cx in range(cells[0]):
        for cy in range(cells[1]):
            for cz in range(cells[2]):
                home = members[(cx * cells[1] + cy) * cells[2] + cz]
                if len(home) == 0:
                    continue
                neighbours = set()
                for dx in (-1, 0, 1):
                    for dy in (-1, 0, 1):
                        for dz in (-1, 0, 1):
                            nx = (cx + dx) % cells[0]
                            ny = (cy + dy) % cells[1]
                            nz = (cz + dz) % cells[2]
                            neighbours.add((nx * cells[1] + ny) * cells[2] + nz)
                other = np.concatenate([members[n] for n in sorted(neighbours)])
                delta = pos[home][:, None, :] - pos[other][None, :, :]
                delta -= box * np.rint(delta / box)
                r2 = np.sum(delta * delta, axis=-1)
                a, b = np.nonzero((r2 < cutoff_nm * cutoff_nm) & (home[:, None] < other[None, :]))
                found_i.append(home[a])
                found_j.append(other[b])
    i = np.concatenate(found_i)
    j = np.concatenate(found_j)
    order = np.lexsort((j, i))
    return i[order], j[order]


def find_pairs_skewed(system, cutoff_nm):
    """Pairs of a triclinic box whose nearest image is closer than cutoff_nm.

    Cells are slices of the fractions at least cutoff_nm thick across, so the
    nearest image of a pair inside the cutoff lies in a neighbouring cell.
    """
    matrix = system.box_matrix_nm
    width = 1.0 / np.linalg.norm(np.linalg.inv(matrix), axis=0)
    cells = np.maximum(1, np.floor(width / cutoff_nm).astype(int))
    frac = system.frac.astype(np.int64)
    cell_of = (frac * cells[None, :]) >> 32
    flat = (cell_of[:, 0] * cells[1] + cell_of[:, 1]) * cells[2] + cell_of[:, 2]
    order = np.argsort(flat, kind="stable")
    starts = np.searchsorted(flat[order], np.arange(int(np.prod(cells)) + 1))
    members = [order[starts[c]:starts[c + 1]] for c in range(int(np.prod(cells)))]

    found_i = []
    found_j = []
    for home_index, home in enumerate(members):
        if len(home) == 0:
            continue
        cx, rest = divmod(home_index, cells[1] * cells[2])
        cy, cz = divmod(rest, cells[2])
        neighbours = {(((cx + dx) % cells[0]) * cells[1] + (cy + dy) % cells[1]) * cells[2] + (cz + dz) % cells[2]
                      for dx in (-1, 0, 1) for dy in (-1, 0, 1) for dz in (-1, 0, 1)}
        other = np.concatenate([members[n] for n in sorted(neighbours)])
        a, b = np.nonzero(home[:, None] < other[None, :])
        pair_i, pair_j = home[a], other[b]

        # every image is at least |sigma_k| plane spacings away
        sigma = reference.fraction_difference(frac[pair_i], frac[pair_j])
        maybe = np.max(np.abs(sigma) * width, axis=1) < cutoff_nm
        pair_i, pair_j = pair_i[maybe], pair_j[maybe]
        rvec = reference.nearest_image(sigma[maybe], matrix)
        close = np.sum(rvec * rvec, axis=1) < cutoff_nm * cutoff_nm
        found_i.append(pair_i[close])
        found_j.append(pair_j[close])
    i = np.concatenate(found_i)
    j = np.concatenate(found_j)
    order = np.lexsort((j, i))
    return i[order], j[order]


def half_list(system, cutoff_nm=0.8, skin=0.0, include_excluded=True):
    """Half list grouped by the lower index, with the classes of the topology."""
    i, j = find_pairs(system, cutoff_nm + skin)
    classes = np.array([system.pair_class(a, b) for a, b in zip(i.tolist(), j.tolist())], dtype=np.int64)
    if include_excluded:
        # Exclusions are always listed, even if a bond were stretched past the list range
        listed = set(zip(i.tolist(), j.tolist()))
        extra = sorted((system.excluded | system.scaled14) - listed)
        if extra:
            i = np.concatenate([i, [a for a, _ in extra]])
            j = np.concatenate([j, [b for _, b in extra]])
            classes = np.concatenate([classes, [system.pair_class(a, b) for a, b in extra]])
    return group_pairs(i, j, classes)


def group_pairs(i, j, classes):
    order = np.lexsort((j, i))
    i, j, classes = i[order], j[order], classes[order]
    lists = []
    if len(i) == 0:
        return NeighborList(lists)
    bounds = np.flatnonzero(np.diff(i)) + 1
    for part in np.split(np.arange(len(i)), bounds):
        lists.append((int(i[part[0]]), j[part].copy(), classes[part].copy()))
    return NeighborList(lists)


# -----------------------------------------------------------------------------
# List variants
# -----------------------------------------------------------------------------
def swap_pairs(nlist, rng, fraction=0.5):
    """List a random fraction of the pairs as (j, i) and regroup."""
    i, j, c = nlist.flatten()
    flip = rng.random(len(i)) < fraction
    return group_pairs(np.where(flip, j, i), np.where(flip, i, j), c)


def shuffle_lists(nlist, rng):
    order = rng.permutation(len(nlist.lists))
    return NeighborList([nlist.lists[k] for k in order])


def shuffle_entries(nlist, rng):
    lists = []
    for i, j, c in nlist.lists:
        order = rng.permutation(len(j))
        lists.append((i, j[order], c[order]))
    return NeighborList(lists)


def split_lists(nlist, rng, max_length=16, single_fraction=0.1):
    """Cut every list into pieces with the same i; some pieces hold one entry."""
    lists = []
    for i, j, c in nlist.lists:
        start = 0
        while start < len(j):
            size = 1 if rng.random() < single_fraction else int(rng.integers(1, max_length + 1))
            lists.append((i, j[start:start + size], c[start:start + size]))
            start += size
    return NeighborList(lists)


def add_empty_lists(nlist, rng, count, atom_count):
    lists = list(nlist.lists)
    for _ in range(count):
        at = int(rng.integers(0, len(lists) + 1))
        lists.insert(at, (int(rng.integers(0, atom_count)), np.zeros(0, np.int64), np.zeros(0, np.int64)))
    return NeighborList(lists)


def mark_scaled(nlist, rng, count):
    """Turn random normal pairs into scaled 1-4 pairs for lane coverage."""
    lists = [(i, j.copy(), c.copy()) for i, j, c in nlist.lists]
    normal = [(k, e) for k, (_, _, c) in enumerate(lists) for e in np.flatnonzero(c == numeric.CLASS_NORMAL)]
    for pick in rng.choice(len(normal), size=min(count, len(normal)), replace=False):
        k, e = normal[pick]
        lists[k][2][e] = numeric.CLASS_SCALED14
    return NeighborList(lists)


def split_for_runs(nlist, parts):
    """Divide the i-lists into consecutive groups, one per RUN_PAIRS."""
    bounds = np.linspace(0, len(nlist.lists), parts + 1).astype(int)
    return [NeighborList(nlist.lists[a:b]) for a, b in zip(bounds[:-1], bounds[1:])]
