# =============================================================================
# build.py : BUILD_LIST filter, walk, list packing and rate
# =============================================================================

from dataclasses import dataclass, replace

import numpy as np

from . import image

POS_BITS   = 32
POS_MASK   = (1 << POS_BITS) - 1
WORD_MAX   = (1 << 32) - 1

# -----------------------------------------------------------------------------
# Filter constants (FILT_* of the RTL include)
# -----------------------------------------------------------------------------
FILT_W          = 16
FILT_TERM_SHIFT = 3
FILT_DIST_SHIFT = 12
FILT_R2_SHIFT   = 2
FILT_CUT_BIAS   = 8
FILT_DIST_MAX   = (1 << FILT_W) - 1
FILT_HALF_SHIFT = 12
FILT_FULL_SHIFT = 13


# -----------------------------------------------------------------------------
# Filter setup
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class FilterConst:
    """Normalized box and threshold, fixed for one build.

    mag16 holds the 16-bit magnitudes of (ax, by, cz, bx, cx, cy) after the
    shared shift sh; sign holds 1 for a negative off-diagonal (0 for the
    diagonal). thr is the r2 threshold in filter units.
    """
    sh: int
    mag16: tuple
    sign: tuple
    thr: int

    @property
    def ax(self):
        return self.mag16[0]

    @property
    def by(self):
        return self.mag16[1]

    def signed16(self, index):
        return -self.mag16[index] if self.sign[index] else self.mag16[index]


def register_magnitude(value, signed):
    """|L| and its sign from a 32-bit register image."""
    value &= WORD_MAX
    if signed and value >> 31:
        return (1 << 32) - value, 1
    return value, 0


def leading_zeros32(value):
    return 32 - value.bit_length()


def filter_setup(box6, list_cutoff2):
    """FilterConst from (ax, by, cz, bx, cx, cy) register images and LIST_CUTOFF2."""
    mags = []
    signs = []
    for index, value in enumerate(box6):
        magnitude, sign = register_magnitude(value, signed=index >= 3)
        mags.append(magnitude)
        signs.append(sign)

    combined = 0
    for magnitude in mags:
        combined |= magnitude
    sh = 31 if combined < 2 else leading_zeros32(combined)
    mag16 = tuple(((magnitude << sh) & WORD_MAX) >> FILT_W for magnitude in mags)

    cutoff2 = list_cutoff2 & WORD_MAX
    exponent = 2 * sh - FILT_CUT_BIAS
    if exponent >= 0:
        thr = min(cutoff2 << exponent, WORD_MAX)
    else:
        thr = (cutoff2 + (1 << -exponent) - 1) >> -exponent
    return FilterConst(sh=sh, mag16=mag16, sign=tuple(signs), thr=thr)


# -----------------------------------------------------------------------------
# Filter per pair
# -----------------------------------------------------------------------------
def filter_vector(fc, pos_i, pos_j):
    """Components (x2, y1, z0) of steps 1 to 3 for one pair."""
    m16 = []
    neg = []
    for axis in range(3):
        diff = (pos_i[axis] - pos_j[axis]) & POS_MASK
        sign = diff >> 31
        magnitude = (1 << 32) - diff if sign else diff
        m16.append(magnitude >> FILT_W)
        neg.append(sign)

    def term(axis, index):
        value = (m16[axis] * fc.mag16[index]) >> FILT_TERM_SHIFT
        return -value if neg[axis] ^ fc.sign[index] else value

    z0 = term(2, 2)
    y0 = term(1, 1) + term(2, 5)
    x0 = term(0, 0) + term(1, 3) + term(2, 4)

    # shift along b, then along a
    half_b = fc.by << FILT_HALF_SHIFT
    full_b = fc.by << FILT_FULL_SHIFT
    full_bx = fc.signed16(3) << FILT_FULL_SHIFT
    if y0 > half_b:
        y1, x1 = y0 - full_b, x0 - full_bx
    elif y0 < -half_b:
        y1, x1 = y0 + full_b, x0 + full_bx
    else:
        y1, x1 = y0, x0

    half_a = fc.ax << FILT_HALF_SHIFT
    full_a = fc.ax << FILT_FULL_SHIFT
    if x1 > half_a:
        x2 = x1 - full_a
    elif x1 < -half_a:
        x2 = x1 + full_a
    else:
        x2 = x1
    return x2, y1, z0


def filter_distances(fc, pos_i, pos_j):
    """f_x, f_y, f_z of step 4 for one pair."""
    return tuple(min(abs(comp) >> FILT_DIST_SHIFT, FILT_DIST_MAX) for comp in filter_vector(fc, pos_i, pos_j))


def filter_r2(fc, pos_i, pos_j):
    """Filter r2 of one pair (the value compared against fc.thr)."""
    return sum((d * d) >> FILT_R2_SHIFT for d in filter_distances(fc, pos_i, pos_j))


def filter_pass(fc, pos_i, pos_j):
    """True when the filter lists the pair."""
    return filter_r2(fc, pos_i, pos_j) < fc.thr


def filter_r2_batch(fc, pos_i, pos_j):
    """filter_r2 over arrays of positions, shape (N, 3) or broadcastable."""
    pos_i = np.asarray(pos_i, dtype=np.int64)
    pos_j = np.asarray(pos_j, dtype=np.int64)
    diff = (pos_i - pos_j) & POS_MASK
    neg = diff >> 31
    m16 = np.where(neg == 1, (1 << 32) - diff, diff) >> FILT_W

    def term(axis, index):
        value = (m16[..., axis] * fc.mag16[index]) >> FILT_TERM_SHIFT
        return np.where((neg[..., axis] ^ fc.sign[index]) == 1, -value, value)

    z0 = term(2, 2)
    y0 = term(1, 1) + term(2, 5)
    x0 = term(0, 0) + term(1, 3) + term(2, 4)

    half_b = fc.by << FILT_HALF_SHIFT
    full_b = fc.by << FILT_FULL_SHIFT
    full_bx = fc.signed16(3) << FILT_FULL_SHIFT
    shift_b = np.where(y0 > half_b, -1, np.where(y0 < -half_b, 1, 0))
    y1 = y0 + shift_b * full_b
    x1 = x0 + shift_b * full_bx

    half_a = fc.ax << FILT_HALF_SHIFT
    full_a = fc.ax << FILT_FULL_SHIFT
    shift_a = np.where(x1 > half_a, -1, np.where(x1 < -half_a, 1, 0))
    x2 = x1 + shift_a * full_a

    r2 = np.zeros(np.shape(z0), dtype=np.int64)
    for comp in (x2, y1, z0):
        d = np.minimum(np.abs(comp) >> FILT_DIST_SHIFT, FILT_DIST_MAX)
        r2 = r2 + ((d * d) >> FILT_R2_SHIFT)
    return r2


def filter_pass_batch(fc, pos_i, pos_j):
    """filter_pass over arrays of positions (boolean array)."""
    return filter_r2_batch(fc, pos_i, pos_j) < fc.thr


# -----------------------------------------------------------------------------
# Filter accuracy
# -----------------------------------------------------------------------------
# Exact geometry rounds each of up to three terms down to 2^-25 nm and the
# distance down to 2^-24 nm, so it may read up to 2.5 units short per axis.
EXACT_SLACK = 2.5


def filter_unit(fc):
    """Size of one step of f_k in 2^-24 nm."""
    return 2.0 ** (15 - fc.sh)


def fraction_bounds(fc):
    """Largest |s'| per axis (x, y, z) of the image of a pair inside the limits.

    With the list cutoff below half of every diagonal and the skew limits of
    the box, |s_z| < 1/2, |s'_y| < 1/2 + |s_z| |cy| / by and
    |s'_x| < 1/2 + |s'_y| |bx| / ax + |s_z| |cx| / ax.
    """
    ax, by, _, bx, cx, cy = fc.mag16
    s_z = 0.5
    s_y = 0.5 + s_z * cy / max(by, 1)
    s_x = 0.5 + (s_y * bx + s_z * cx) / max(ax, 1)
    return s_x, s_y, s_z


def axis_errors(fc):
    """Bounds on |filter - exact| per component (x, y, z) in steps of f_k.

    Each product term T(k, L) of a component errs by less than
    2 |s'_k| + L16 / 2^15 + 2^-12 steps: the box truncated to L16 (below one
    unit of L16, times the shifted fraction s'_k, because the shifts subtract
    the same truncated box), the fraction truncated to 16 bits (below 2^-16
    of L16 per unit fraction) and the final shift by FILT_TERM_SHIFT. The
    exact geometry's own rounding is added on top.
    """
    s_x, s_y, s_z = fraction_bounds(fc)
    ax, by, cz, bx, cx, cy = fc.mag16
    slack = EXACT_SLACK / filter_unit(fc)

    def term(s, mag):
        return (2.0 * s + mag / 2.0 ** 15 + 2.0 ** -12) if mag else 0.0

    e_x = term(s_x, ax) + term(s_y, bx) + term(s_z, cx) + slack
    e_y = term(s_y, by) + term(s_z, cy) + slack
    e_z = term(s_z, cz) + slack
    return e_x, e_y, e_z


def filter_delta(fc):
    """delta in 2^-24 nm: every pair whose exact distance is below
    sqrt(LIST_CUTOFF2) - delta passes the filter.

    The filter passes when |f| < 2 sqrt(thr), and |f| is at most the exact
    distance (in steps) plus the length of the error vector of axis_errors,
    because steps 4 and 5 only truncate. The shifts take the exact image as
    long as a component stays one step plus its error inside the truncated
    half box, hence the floor of e + 1 on each shifted axis. For any box
    within the limits this is below 11 x 2^(15 - sh) + 5.
    """
    e_x, e_y, e_z = axis_errors(fc)
    steps = max(float(np.sqrt(e_x * e_x + e_y * e_y + e_z * e_z)), e_x + 1.0, e_y + 1.0)
    return steps * filter_unit(fc)


def delta_limit(sh):
    """Bound on filter_delta for every box within the limits, in 2^-24 nm."""
    return 11.0 * 2.0 ** (15 - sh) + 5.0


def filter_distance_nm24(fc, pos_i, pos_j):
    """Filter distance of a pair, r2 undone, in 2^-24 nm (for checks)."""
    r2 = filter_r2_batch(fc, pos_i, pos_j).astype(np.float64)
    return np.sqrt(4.0 * r2) * filter_unit(fc)


# -----------------------------------------------------------------------------
# Descriptor
# -----------------------------------------------------------------------------
OP_BUILD_LIST  = 0x09
EXCL_BIT       = 12
BUILT_BIT      = 12
CELL_LSB       = 128
EXCL_LSB       = 192
ADDRESS_MASK   = (1 << 64) - 1

CAUSE_INDEX       = 6
CAUSE_LIST_FORMAT = 7
CAUSE_AXI_READ    = 9
CAUSE_AXI_WRITE   = 10
CAUSE_LIST_FULL   = 11

# bits 7:0 opcode, 12 excl, 255:32 count and the three addresses
USED_BITS = 0xFF | (1 << EXCL_BIT) | (((1 << 224) - 1) << 32)


def build_descriptor(list_address, capacity, cell_address, excl_address=0, excl=False, extra=0):
    """BUILD_LIST descriptor; extra is ORed in raw, for reserved-bit cases."""
    word = OP_BUILD_LIST
    word |= int(bool(excl)) << EXCL_BIT
    word |= (capacity & WORD_MAX) << 32
    word |= (list_address & ADDRESS_MASK) << 64
    word |= (cell_address & ADDRESS_MASK) << CELL_LSB
    word |= (excl_address & ADDRESS_MASK) << EXCL_LSB
    return image.Descriptor(word | extra)


def run_built_descriptor(energy=True, virial=True, extra=0, groups=False):
    """RUN_PAIRS of the built list."""
    desc = image.descriptor(image.OP_RUN_PAIRS, energy=energy, virial=virial, groups=groups)
    return image.Descriptor(desc.word | (1 << BUILT_BIT) | extra)


def descriptor_fields(desc):
    """(capacity, list address, cell address, exclusion address, excl) of a BUILD_LIST."""
    word = desc.word
    return ((word >> 32) & WORD_MAX, (word >> 64) & ADDRESS_MASK, (word >> CELL_LSB) & ADDRESS_MASK,
            (word >> EXCL_LSB) & ADDRESS_MASK, bool((word >> EXCL_BIT) & 1))


# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------
GRID_DIM_MAX   = 64
CELLS_MAX      = 4096
CELLS_PER_BEAT = 16
EXCL_WORDS     = 32
EXCL_ROW_BYTES = 64
LIST_MAX       = 256
HEADER_CLASS   = 3
CLASS_SHIFT    = 14
ATOM_MASK      = 0x3FFF
WORDS_PER_BEAT = 32
BEAT_BYTES     = 64

GRID_SIZE_MASK = 0x007F7F7F
GRID_CTRL_MASK = 0x00000703
HOME_MASK      = 0x003F3F3F


@dataclass(frozen=True)
class Grid:
    """Cell grid of a build: cells per axis, reach R, periodic axes and home window.

    periodic, home_lo and home_hi are (x, y, z) tuples. A window with lo > hi
    on any axis is empty.
    """
    nx: int
    ny: int
    nz: int
    reach: int = 1
    periodic: tuple = (True, True, True)
    home_lo: tuple = (0, 0, 0)
    home_hi: tuple = (0, 0, 0)

    @classmethod
    def whole(cls, nx, ny, nz, reach=1):
        """Every axis periodic and every cell home."""
        return cls(nx, ny, nz, reach, (True, True, True), (0, 0, 0), (nx - 1, ny - 1, nz - 1))

    @property
    def dims(self):
        return (self.nx, self.ny, self.nz)

    @property
    def ncells(self):
        return self.nx * self.ny * self.nz

    def index(self, x, y, z):
        return x + self.nx * (y + self.ny * z)

    def coords(self, cell):
        x = cell % self.nx
        y = (cell // self.nx) % self.ny
        return x, y, cell // (self.nx * self.ny)

    def is_home(self, x, y, z):
        return all(lo <= v <= hi for v, lo, hi in zip((x, y, z), self.home_lo, self.home_hi))

    def home_cells(self):
        """Home cells in increasing cell index."""
        return [c for c in range(self.ncells) if self.is_home(*self.coords(c))]

    def neighbor(self, x, y, z, dx, dy, dz):
        """Cell index at an offset, or None beyond an open axis."""
        out = []
        for v, d, n, wrap in zip((x, y, z), (dx, dy, dz), self.dims, self.periodic):
            v += d
            if wrap:
                v %= n
            elif not 0 <= v < n:
                return None
            out.append(v)
        return self.index(*out)

    def range_ok(self):
        """RANGE check of the grid registers when BUILD_LIST is taken."""
        if not all(1 <= n <= GRID_DIM_MAX for n in self.dims):
            return False
        if self.ncells > CELLS_MAX or self.reach not in (1, 2):
            return False
        if any(wrap and n < 2 * self.reach + 1 for n, wrap in zip(self.dims, self.periodic)):
            return False
        return all(lo < n and hi < n for lo, hi, n in zip(self.home_lo, self.home_hi, self.dims))

    def registers(self):
        """GRID_SIZE, GRID_CTRL, HOME_LO and HOME_HI values by register name."""
        def axes(values, width):
            return sum((v & ((1 << width) - 1)) << (8 * k) for k, v in enumerate(values))
        ctrl = (self.reach & 0x3) | sum(int(bool(p)) << (8 + k) for k, p in enumerate(self.periodic))
        return {
            "GRID_SIZE": axes(self.dims, 7),
            "GRID_CTRL": ctrl,
            "HOME_LO": axes(self.home_lo, 6),
            "HOME_HI": axes(self.home_hi, 6),
        }

    @classmethod
    def from_registers(cls, grid_size, grid_ctrl, home_lo, home_hi):
        def axes(value, width):
            return tuple((value >> (8 * k)) & ((1 << width) - 1) for k in range(3))
        nx, ny, nz = axes(grid_size, 7)
        periodic = tuple(bool((grid_ctrl >> (8 + k)) & 1) for k in range(3))
        return cls(nx, ny, nz, grid_ctrl & 0x3, periodic, axes(home_lo, 6), axes(home_hi, 6))


def shell_rows(reach):
    """(dy, dz) of the half-shell rows in walk order."""
    rows = [(0, 0)] + [(dy, 0) for dy in range(1, reach + 1)]
    rows += [(dy, dz) for dz in range(1, reach + 1) for dy in range(-reach, reach + 1)]
    return rows


# -----------------------------------------------------------------------------
# Walk
# -----------------------------------------------------------------------------
def decode_cell(word):
    """(first, count) of a cell table entry."""
    return word & 0xFFFF, (word >> 16) & 0xFFFF


def candidate_ranges(grid, cells, i_atom, i_cell):
    """Merged candidate ranges (start, end exclusive) of one i atom, in candidate order.

    cells holds (first, count) per cell index; i_cell is a cell index or an
    (x, y, z) tuple. A row's cells join the range before them when their
    first atom equals its end. Empty and absent cells are skipped.
    """
    x, y, z = grid.coords(i_cell) if isinstance(i_cell, (int, np.integer)) else i_cell
    reach = grid.reach
    ranges = []
    for dy, dz in shell_rows(reach):
        if (dy, dz) == (0, 0):
            first, count = cells[grid.index(x, y, z)]
            spans = [(i_atom + 1, first + count)]
            offsets = range(1, reach + 1)
        else:
            spans = []
            offsets = range(-reach, reach + 1)
        for dx in offsets:
            cell = grid.neighbor(x, y, z, dx, dy, dz)
            if cell is not None:
                first, count = cells[cell]
                spans.append((first, first + count))

        row = []
        for start, end in spans:
            if end <= start:
                continue
            if row and row[-1][1] == start:
                row[-1] = (row[-1][0], end)
            else:
                row.append((start, end))
        ranges += row
    return ranges


def walk_atoms(grid, cells):
    """(i atom, cell index) of every i atom in walk order."""
    out = []
    for cell in grid.home_cells():
        first, count = cells[cell]
        out += [(atom, cell) for atom in range(first, first + count)]
    return out


def candidates(grid, cells, i_atom, i_cell):
    ranges = candidate_ranges(grid, cells, i_atom, i_cell)
    if not ranges:
        return np.zeros(0, dtype=np.int64)
    return np.concatenate([np.arange(start, end, dtype=np.int64) for start, end in ranges])


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
@dataclass
class BuildResult:
    """Outcome of one BUILD_LIST.

    words are the list words the build writes, from the list address on: every
    list before the stop point, or all of them. cause is None on completion.
    stop names the failing point: ("cell", c), ("row", atom) or
    ("list", atom, k) for the k-th list of that atom. write_error_beat is the
    first written beat (from the list address) whose write failed, and
    candidates counts the candidates walked up to the stop.

    Memory after the build, from the list address: on completion, and on a
    cell, row or LIST_FULL stop, exactly words (a cell-table stop writes
    nothing); bytes past 2 len(words) are untouched, the last beat being
    written with strobes for its words only. On AXI_WRITE the beats before
    write_error_beat hold words, and the bytes from that beat up to
    2 len(words) are undefined (the block may stop writing once the error is
    seen, and the memory decides what a failed beat stores); nothing past
    2 len(words) is written.
    """
    words: np.ndarray
    lists: list                      # (i, j array, class array) of every written list
    cause: object = None
    stop: object = None
    write_error_beat: object = None
    candidates: int = 0

    @property
    def nlists(self):
        return len(self.lists)

    @property
    def npairs(self):
        return int(sum(len(j) for _, j, _ in self.lists))

    @property
    def completed(self):
        return self.cause is None

    @property
    def known_bytes(self):
        """Bytes from the list address that memory must hold as words."""
        if self.write_error_beat is not None:
            return BEAT_BYTES * self.write_error_beat
        return 2 * len(self.words)

    def data(self):
        return np.asarray(self.words, dtype="<u2").tobytes()

    def pair_set(self):
        """Sorted (min, max, class) of every written entry."""
        out = []
        for i, j, c in self.lists:
            out += [(min(i, b), max(i, b), k) for b, k in zip(j.tolist(), c.tolist())]
        return sorted(out)


def check_row(row, atom_count):
    """Cause of an exclusion row (LIST_FORMAT before INDEX) or None."""
    classes = [(word >> CLASS_SHIFT) & 0x3 for word in row]
    if HEADER_CLASS in classes:
        return CAUSE_LIST_FORMAT
    if any(k and (word & ATOM_MASK) >= atom_count for word, k in zip(row, classes)):
        return CAUSE_INDEX
    return None


def row_classes(row):
    """Partner -> class of a row; the lower word wins."""
    out = {}
    for word in row:
        k = (word >> CLASS_SHIFT) & 0x3
        if k in (1, 2):
            out.setdefault(word & ATOM_MASK, k)
    return out


def build_list(grid, cell_words, frac, fc, capacity, excl_row=None, cell_beat_errors=frozenset(),
               row_errors=frozenset(), write_beat_errors=frozenset()):
    """BUILD_LIST on loaded atoms.

    cell_words are the grid's cell table entries; frac holds the positions of
    the ATOM_COUNT loaded atoms. excl_row(atom) returns an atom's 32 row
    words, or excl_row is None without excl. cell_beat_errors holds cell
    table beats (16 entries each) that return an error, row_errors atoms whose
    row beat does, and write_beat_errors list beats (from the list address)
    whose write response is an error, as a set or a test on the beat index.
    """
    frac = np.asarray(frac, dtype=np.int64)
    atom_count = len(frac)
    words = []
    lists = []
    total = 0

    def finish(cause=None, stop=None):
        out = np.asarray(words, dtype=np.uint16)
        written = -(-2 * len(out) // BEAT_BYTES)
        if callable(write_beat_errors):
            failed = [b for b in range(written) if write_beat_errors(b)]
        else:
            failed = sorted(b for b in write_beat_errors if b < written)
        if failed:
            cause = CAUSE_AXI_WRITE
        return BuildResult(out, lists, cause, stop, failed[0] if failed else None, total)

    # cell table, every entry in index order
    cells = []
    for cell in range(grid.ncells):
        if cell // CELLS_PER_BEAT in cell_beat_errors:
            return finish(CAUSE_AXI_READ, ("cell", cell))
        first, count = decode_cell(int(cell_words[cell]))
        if first + count > atom_count:
            return finish(CAUSE_INDEX, ("cell", cell))
        cells.append((first, count))

    for i_atom, i_cell in walk_atoms(grid, cells):
        classes = {}
        if excl_row is not None:
            if i_atom in row_errors:
                return finish(CAUSE_AXI_READ, ("row", i_atom))
            row = [int(w) & 0xFFFF for w in excl_row(i_atom)]
            cause = check_row(row, atom_count)
            if cause:
                return finish(cause, ("row", i_atom))
            classes = row_classes(row)

        cand = candidates(grid, cells, i_atom, i_cell)
        total += len(cand)
        listed = cand[filter_pass_batch(fc, frac[i_atom][None, :], frac[cand])] if len(cand) else cand
        pair_class = np.array([classes.get(j, 0) for j in listed.tolist()], dtype=np.int64)
        for k, start in enumerate(range(0, len(listed), LIST_MAX)):
            j = listed[start:start + LIST_MAX]
            c = pair_class[start:start + LIST_MAX]
            if len(words) + 2 + len(j) > capacity:
                return finish(CAUSE_LIST_FULL, ("list", i_atom, k))
            words += [(HEADER_CLASS << CLASS_SHIFT) | i_atom, len(j)]
            words += ((c << CLASS_SHIFT) | j).tolist()
            lists.append((i_atom, j, c))
    return finish()


# -----------------------------------------------------------------------------
# Cell layout of a box
# -----------------------------------------------------------------------------
@dataclass
class CellLayout:
    """Atoms of a box binned into the cells of one build window.

    order[k] is the box atom loaded at k: the home cells' atoms first, in
    cell order and box order within a cell, then the halo cells' atoms in
    cell order as one block. A global cell that the window holds twice is
    loaded twice. cell_words are the cell table entries of the window.
    """
    grid: Grid
    order: np.ndarray
    cell_words: np.ndarray
    home_count: int
    window: tuple                    # global cell of each window cell, per axis

    @property
    def count(self):
        return len(self.order)

    def cells(self):
        return [decode_cell(int(w)) for w in self.cell_words]

    def cell_table_bytes(self):
        return np.asarray(self.cell_words, dtype="<u4").tobytes()

    def atom_records(self, box):
        """(frac, types, charges) of the loaded atoms, for LOAD_ATOMS."""
        return box.frac[self.order], box.types[self.order], box.charges[self.order]

    def exclusion_rows(self, box):
        """(count, 32) row words naming every loaded copy of each excluded or 1-4 partner."""
        copies = {}
        for local, atom in enumerate(self.order.tolist()):
            copies.setdefault(atom, []).append(local)
        partners = {}
        for pairs, pair_class in ((box.excluded, 1), (box.scaled14, 2)):
            for a, b in pairs:
                partners.setdefault(a, []).append((b, pair_class))
                partners.setdefault(b, []).append((a, pair_class))
        rows = np.zeros((self.count, EXCL_WORDS), dtype=np.uint16)
        for local, atom in enumerate(self.order.tolist()):
            words = [(k << CLASS_SHIFT) | other for partner, k in sorted(partners.get(atom, []))
                     for other in copies.get(partner, [])]
            if len(words) > EXCL_WORDS:
                raise ValueError("atom %d has more than %d exclusion partners" % (atom, EXCL_WORDS))
            rows[local, :len(words)] = words
        return rows

    def exclusion_bytes(self, box):
        return self.exclusion_rows(box).astype("<u2").tobytes()

    def local_box(self, box):
        """The box with its atoms in load order (whole-box layouts only)."""
        if len(set(self.order.tolist())) != self.count or self.count != box.count:
            raise ValueError("a window with halo or repeated cells has no local box")
        local_of = np.empty(self.count, dtype=np.int64)
        local_of[self.order] = np.arange(self.count)

        def remap(pairs):
            return {tuple(sorted((int(local_of[a]), int(local_of[b])))) for a, b in pairs}
        molecules = [[int(local_of[a]) for a in m] for m in box.molecules]
        return replace(box, frac=box.frac[self.order], types=box.types[self.order],
                       charges=box.charges[self.order], molecules=molecules,
                       excluded=remap(box.excluded), scaled14=remap(box.scaled14))


def bin_atoms(frac, dims):
    """Global cell coordinates (N, 3) of fractions in a grid of dims cells."""
    frac = np.asarray(frac, dtype=np.int64)
    return (frac * np.asarray(dims, dtype=np.int64)[None, :]) >> POS_BITS


def cell_layout(frac, dims, reach=1, home=None):
    """Layout of a box (fractions) for a build window of a global grid.

    dims are the global cells per axis over the periodic box. home gives the
    home cells per axis as (lo, hi) in global cells, or None for the whole
    axis; a whole axis is periodic, and any other axis is open and carries R
    halo cells on each side (lo + hi + 2R cells, wrapping in the global grid).
    """
    home = home or (None, None, None)
    window = []
    periodic = []
    home_lo = []
    home_hi = []
    for n, span in zip(dims, home):
        if span is None or (span[0] == 0 and span[1] == n - 1):
            window.append(np.arange(n))
            periodic.append(True)
            home_lo.append(0)
            home_hi.append(n - 1)
            continue
        lo, hi = span
        if not 0 <= lo <= hi < n or hi - lo + 1 + reach > n:
            raise ValueError("home cells %r do not leave room for the halo" % (span,))
        window.append(np.arange(lo - reach, hi + reach + 1) % n)
        periodic.append(False)
        home_lo.append(reach)
        home_hi.append(reach + hi - lo)
    grid = Grid(len(window[0]), len(window[1]), len(window[2]), reach, tuple(periodic), tuple(home_lo),
                tuple(home_hi))

    # atoms of each global cell, in box order
    cell_of = bin_atoms(frac, dims)
    flat = cell_of[:, 0] + dims[0] * (cell_of[:, 1] + dims[1] * cell_of[:, 2])
    by_cell = np.argsort(flat, kind="stable")
    bounds = np.searchsorted(flat[by_cell], np.arange(int(np.prod(dims)) + 1))

    def members(cell):
        x, y, z = grid.coords(cell)
        g = window[0][x] + dims[0] * (window[1][y] + dims[1] * window[2][z])
        return by_cell[bounds[g]:bounds[g + 1]]

    home_cells = [c for c in range(grid.ncells) if grid.is_home(*grid.coords(c))]
    halo_cells = [c for c in range(grid.ncells) if not grid.is_home(*grid.coords(c))]
    cell_words = np.zeros(grid.ncells, dtype=np.uint32)
    parts = []
    loaded = 0
    for cell in home_cells + halo_cells:
        atoms = members(cell)
        cell_words[cell] = loaded | (len(atoms) << 16)
        parts.append(atoms)
        loaded += len(atoms)
    order = np.concatenate(parts) if parts else np.zeros(0, dtype=np.int64)
    home_count = int(sum(len(members(c)) for c in home_cells))
    return CellLayout(grid, order.astype(np.int64), cell_words, home_count, tuple(window))


def water_grid_dims(box, list_cutoff_nm, reach):
    """Most cells per axis whose face-to-face width is at least list_cutoff / R."""
    if box.orthorhombic:
        widths = box.box_nm
    else:
        widths = 1.0 / np.linalg.norm(np.linalg.inv(box.box_matrix_nm), axis=0)
    return tuple(int(min(GRID_DIM_MAX, np.floor(w * reach / list_cutoff_nm))) for w in widths)


def list_cutoff2(list_cutoff_nm):
    """LIST_CUTOFF2 register value of a list cutoff in nm."""
    return int(round(list_cutoff_nm * list_cutoff_nm * 2.0 ** 24))


def box_words(box):
    """(ax, by, cz, bx, cx, cy) register images of a box."""
    return tuple(box.box_reg) + box.tilt_register_words()


# -----------------------------------------------------------------------------
# Walk rate
# -----------------------------------------------------------------------------
POLICY_ONE_RANGE  = "one_range"
POLICY_NEXT_RANGE = "next_range"


@dataclass
class WalkCycles:
    candidates: int
    chunks: int
    i_only: int
    fill: int
    end: int
    num_banks: int

    @property
    def cycles(self):
        return self.chunks + self.i_only + self.fill + self.end

    @property
    def rate(self):
        return self.candidates / float(self.cycles * self.num_banks)


def atom_chunks(ranges, num_banks, policy):
    """Chunks of one i atom as lists of (start, length) pieces, at most two each."""
    queue = [list(r) for r in ranges]
    chunks = []
    while queue:
        start, end = queue.pop(0)
        a_len = min(num_banks, end - start)
        if a_len < end - start:
            queue.insert(0, [start + a_len, end])
            chunks.append([(start, a_len)])
            continue
        chunk = [(start, a_len)]
        if policy == POLICY_NEXT_RANGE and queue and a_len < num_banks:
            b_start, b_end = queue[0]
            free = num_banks - a_len
            offset = (b_start - (start + a_len)) % num_banks
            b_len = min(b_end - b_start, free - offset) if offset < free else 0
            if b_len > 0:
                chunk.append((b_start, b_len))
                queue[0][0] += b_len
                if queue[0][0] == b_end:
                    queue.pop(0)
        chunks.append(chunk)
    return chunks or [[]]


def walk_cycles(grid, cells, num_banks, policy=POLICY_ONE_RANGE):
    """Cycle count of the walker over a whole build (see lane_slot_rate)."""
    if policy not in (POLICY_ONE_RANGE, POLICY_NEXT_RANGE):
        raise ValueError("unknown walk policy %r" % policy)
    total = 0
    chunks = 0
    i_only = 0
    last_banks = None
    for i_atom, i_cell in walk_atoms(grid, cells):
        ranges = candidate_ranges(grid, cells, i_atom, i_cell)
        total += sum(end - start for start, end in ranges)
        if last_banks is None or i_atom % num_banks in last_banks:
            i_only += 1
        pieces = atom_chunks(ranges, num_banks, policy)
        chunks += len(pieces)
        last_banks = {a % num_banks for start, length in pieces[-1] for a in range(start, start + length)}
    fill = -(-grid.ncells // CELLS_PER_BEAT)
    return WalkCycles(total, chunks, i_only, fill, 1, num_banks)


def lane_slot_rate(grid, cells, num_banks, policy=POLICY_ONE_RANGE):
    """Fraction of filter lane slots that carry a candidate over a whole build.

    One cycle per chunk of up to num_banks consecutive candidates of one
    range, with POLICY_NEXT_RANGE letting the idle lanes of a range's last
    chunk take the start of the atom's next range where all their banks are
    free. An i record read rides on the previous atom's last chunk when its
    bank is free there, else costs a cycle. The cell table fill (one beat of
    16 entries per cycle) and the end chunk are counted. Exclusion-row
    latency is not.
    """
    return walk_cycles(grid, cells, num_banks, policy).rate
