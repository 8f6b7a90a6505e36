# =============================================================================
# test_build.py : BUILD_LIST filter, walk, errors and built runs
# =============================================================================

import zlib
from functools import lru_cache

import numpy as np
import pytest

from vmd_model import build, image, model, reference, scenario, tables
from vmd_model import system as water

from test_model import Bench as ModelBench

NM = 1 << 24
RING_SIZE = 256
H = 0xC000

# reduced box: 768 atoms, 5 cells per axis at R = 2
REDUCED_ATOMS = 768
REDUCED_SEED = 11
REDUCED_LIST_CUTOFF = 0.75
REDUCED_FORCE_CUTOFF = 0.7


# -----------------------------------------------------------------------------
# Reference walk
# -----------------------------------------------------------------------------
def reference_candidates(grid, cells, i_atom, cell):
    """Candidates of one i atom, cell by cell in the order of the half shell."""
    x, y, z = cell % grid.nx, (cell // grid.nx) % grid.ny, cell // (grid.nx * grid.ny)
    reach = grid.reach
    offsets = [(dx, 0, 0) for dx in range(0, reach + 1)]
    offsets += [(dx, dy, 0) for dy in range(1, reach + 1) for dx in range(-reach, reach + 1)]
    offsets += [(dx, dy, dz) for dz in range(1, reach + 1) for dy in range(-reach, reach + 1)
                for dx in range(-reach, reach + 1)]
    out = []
    for dx, dy, dz in offsets:
        place = []
        for v, d, n, wrap in zip((x, y, z), (dx, dy, dz), grid.dims, grid.periodic):
            v += d
            if wrap:
                v = (v + n) % n
            if not 0 <= v < n:
                break
            place.append(v)
        else:
            first, count = cells[place[0] + grid.nx * (place[1] + grid.ny * place[2])]
            start = i_atom + 1 if (dx, dy, dz) == (0, 0, 0) else first
            out += list(range(start, first + count))
    return out


def reference_lists(grid, cells, frac, fc, rows=None):
    """(i, j, class) lists of a complete build, with the scalar filter."""
    lists = []
    for cell in range(grid.ncells):
        x, y, z = cell % grid.nx, (cell // grid.nx) % grid.ny, cell // (grid.nx * grid.ny)
        if not all(lo <= v <= hi for v, lo, hi in zip((x, y, z), grid.home_lo, grid.home_hi)):
            continue
        first, count = cells[cell]
        for i in range(first, first + count):
            pos_i = tuple(int(v) for v in frac[i])
            listed = []
            for j in reference_candidates(grid, cells, i, cell):
                if build.filter_pass(fc, pos_i, tuple(int(v) for v in frac[j])):
                    pair_class = 0
                    for word in (rows[i] if rows is not None else []):
                        if word >> 14 in (1, 2) and word & 0x3FFF == j:
                            pair_class = word >> 14
                            break
                    listed.append((j, pair_class))
            for start in range(0, len(listed), 256):
                part = listed[start:start + 256]
                lists.append((i, [j for j, _ in part], [c for _, c in part]))
    return lists


def words_of(lists):
    out = []
    for i, j, c in lists:
        out += [H | i, len(j)] + [(k << 14) | a for a, k in zip(j, c)]
    return out


def random_cells(rng, grid, mean, empty=0.2):
    """Cell table of contiguous cells in index order, some empty."""
    cells = []
    loaded = 0
    for _ in range(grid.ncells):
        count = 0 if rng.random() < empty else int(rng.integers(1, 2 * mean))
        cells.append((loaded, count))
        loaded += count
    return cells, loaded


def cell_words(cells):
    return np.array([first | (count << 16) for first, count in cells], dtype=np.uint32)


def open_box(count, rng):
    """Random fractions and a 3 nm box whose list cutoff passes every pair."""
    frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    fc = build.filter_setup((3 * NM, 3 * NM, 3 * NM, 0, 0, 0), 0xFFFFFFFF)
    return frac, fc


# -----------------------------------------------------------------------------
# Water boxes
# -----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def water_layout(atoms, seed, list_cutoff, reach, shape="ortho", home=None):
    box = water.water_box(atoms, seed=seed, shape=shape)
    dims = build.water_grid_dims(box, list_cutoff, reach)
    return box, build.cell_layout(box.frac, dims, reach, home)


def box_filter(box, list_cutoff):
    return build.filter_setup(build.box_words(box), build.list_cutoff2(list_cutoff))


def built(box, layout, list_cutoff, excl=False, capacity=1 << 30):
    frac = box.frac[layout.order].astype(np.int64)
    rows = layout.exclusion_rows(box) if excl else None
    row = (lambda a: rows[a]) if excl else None
    return build.build_list(layout.grid, layout.cell_words, frac, box_filter(box, list_cutoff), capacity, row)


def exact_distance(box, frac_i, frac_j):
    dist, _ = model.batch_geometry(frac_i, frac_j, box.box_reg, box.tilt_reg)
    return np.sqrt(np.sum(dist.astype(np.float64) ** 2, axis=1))


# -----------------------------------------------------------------------------
# Filter setup
# -----------------------------------------------------------------------------
def test_filter_setup_by_hand():
    # one unit on one axis: o < 2 gives sh = 31
    fc = build.filter_setup((1, 0, 0, 0, 0, 0), 100)
    assert fc.sh == 31 and fc.mag16 == (32768, 0, 0, 0, 0, 0)
    assert fc.thr == 0xFFFFFFFF

    # -2^31 off-diagonal: magnitude 2^31, sign set, sh = 0, thr rounded up
    fc = build.filter_setup((3 * NM, 3 * NM, 3 * NM, 0x80000000, 0, 0), 257)
    assert fc.sh == 0
    assert fc.mag16 == ((3 * NM) >> 16, (3 * NM) >> 16, (3 * NM) >> 16, 32768, 0, 0)
    assert fc.sign == (0, 0, 0, 1, 0, 0)
    assert fc.thr == 2

    # 3 nm cube: 0x03000000 has 6 leading zeros
    fc = build.filter_setup((3 * NM, 3 * NM, 3 * NM, (-NM) & 0xFFFFFFFF, NM, 0), 0x00A3D70A)
    assert fc.sh == 6
    assert fc.mag16 == (0xC000, 0xC000, 0xC000, 0x4000, 0x4000, 0)
    assert fc.sign == (0, 0, 0, 1, 0, 0)
    assert fc.thr == 0x00A3D70A << 4

    # threshold clipped at 2^32 - 1
    assert build.filter_setup((NM, NM, NM, 0, 0, 0), 0xFFFFFFFF).thr == 0xFFFFFFFF


def test_filter_scalar_matches_batch():
    rng = np.random.default_rng(3)
    for _ in range(20):
        box6 = tuple(int(v) for v in rng.integers(0, 1 << 32, size=6))
        fc = build.filter_setup(box6, int(rng.integers(0, 1 << 32)))
        pos_i = rng.integers(0, 1 << 32, size=(200, 3), dtype=np.int64)
        pos_j = rng.integers(0, 1 << 32, size=(200, 3), dtype=np.int64)
        pos_j[:20] = pos_i[:20] ^ (1 << 31)
        batch = build.filter_r2_batch(fc, pos_i, pos_j)
        for a, b, r2 in zip(pos_i.tolist(), pos_j.tolist(), batch.tolist()):
            assert build.filter_r2(fc, tuple(a), tuple(b)) == r2
            assert 0 <= r2 < 1 << 32
        assert (build.filter_pass_batch(fc, pos_i, pos_j) == (batch < fc.thr)).all()


def test_filter_strict_at_threshold():
    """A pair whose r2 equals the threshold is dropped, one below passes."""
    fc0 = build.filter_setup((3 * NM, 3 * NM, 3 * NM, 0, 0, 0), 1)
    assert fc0.sh == 6
    ax16 = fc0.mag16[0]
    k = 999
    m16 = next(m for m in range(1 << 15) if ((m * ax16) >> 3) >> 12 == 8 * k)
    pos_i = (m16 << 16, 0, 0)
    assert build.filter_r2(fc0, pos_i, (0, 0, 0)) == 16 * k * k
    assert not build.filter_pass(build.filter_setup((3 * NM,) * 3 + (0, 0, 0), k * k), pos_i, (0, 0, 0))
    assert build.filter_pass(build.filter_setup((3 * NM,) * 3 + (0, 0, 0), k * k + 1), pos_i, (0, 0, 0))
    for cutoff2, passed in ((k * k, False), (k * k + 1, True)):
        fc = build.filter_setup((3 * NM,) * 3 + (0, 0, 0), cutoff2)
        assert build.filter_pass_batch(fc, [pos_i], [(0, 0, 0)]).tolist() == [passed]


@pytest.mark.parametrize("tilt, pos_i, r2", [
    ((NM, 0, -3 * NM), (0, 0, 1 << 31), 2 * (49152 ** 2 >> 2)),     # y0 = +Hb
    ((NM, 0, 0), (1 << 28, 1 << 31, 0), (49152 ** 2 >> 2) + (10240 ** 2 >> 2)),   # y0 = -Hb
    ((0, -3 * NM, 0), (0, 0, 1 << 31), 2 * (49152 ** 2 >> 2)),      # x1 = +Ha
    ((0, 0, 0), (1 << 31, 0, 0), 49152 ** 2 >> 2),                  # x1 = -Ha
])
def test_filter_shifts_strict(tilt, pos_i, r2):
    """A component exactly at the half box is not shifted."""
    fc = build.filter_setup((3 * NM,) * 3 + tuple(v & 0xFFFFFFFF for v in tilt), 0xFFFFFFFF)
    assert fc.sh == 6 and fc.mag16[0] == 49152
    assert build.filter_r2(fc, pos_i, (0, 0, 0)) == r2
    assert build.filter_r2_batch(fc, [pos_i], [(0, 0, 0)]).tolist() == [r2]


# -----------------------------------------------------------------------------
# Filter accuracy
# -----------------------------------------------------------------------------
def limit_cutoff2(box_reg):
    return min([0xFFFFFFFF] + [((length >> 1) ** 2) >> 24 for length in box_reg])


def delta_boxes():
    cases = []
    cube = water.shape_registers("ortho", 40.96)
    cases.append(("water cube", cube[0], cube[1], 0.9))
    for shape in ("dodecahedron", "octahedron"):
        box_reg, tilt = water.shape_registers(shape, 40.96)
        cases.append((shape, box_reg, tilt, 0.9))
    three = (3 * NM, 3 * NM, 3 * NM)
    cases.append(("skew at +limits", three, (3 * NM // 2, 3 * NM // 2, 3 * NM // 2), None))
    cases.append(("skew at -limits", three, (-3 * NM // 2, 3 * NM // 2, -3 * NM // 2), None))
    cases.append(("largest box", (0xFFFFFFFF, 0xFFFFFFFE, 0xFFFFFFFD), (0x7FFFFFFF, -0x7FFFFFFF, 0x7FFFFFFE), None))
    cases.append(("small flat box", (NM // 3, NM // 5, NM // 2), (0, 0, 0), None))
    rng = np.random.default_rng(17)
    for k in range(4):
        ax, by, cz = (int(v) for v in rng.integers(NM, 200 * NM, size=3))
        tilt = (int(rng.integers(-(ax // 2), ax // 2 + 1)), int(rng.integers(-(ax // 2), ax // 2 + 1)),
                int(rng.integers(-(by // 2), by // 2 + 1)))
        cases.append(("random %d" % k, (ax, by, cz), tilt, None))
    return [pytest.param(*case, id=case[0].replace(" ", "-")) for case in cases]


def near_pairs(rng, box_reg, tilt, count, limit):
    """Pairs at distances up to limit (2^-24 nm), half of them near it, in random directions."""
    matrix = reference.box_matrix(box_reg, tilt)
    inverse = np.linalg.inv(matrix)
    pos_i = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    direction = rng.normal(size=(count, 3))
    direction /= np.linalg.norm(direction, axis=1)[:, None]
    length = limit * np.where(rng.random(count) < 0.5, rng.random(count) ** (1.0 / 3.0),
                              rng.uniform(0.97, 1.03, count))
    step = (direction * length[:, None]) @ inverse
    pos_j = (pos_i - np.round(step * 2.0 ** 32).astype(np.int64)) % (1 << 32)
    return pos_i, pos_j


@pytest.mark.parametrize("label, box_reg, tilt, cutoff_nm", delta_boxes())
def test_filter_delta(label, box_reg, tilt, cutoff_nm):
    """Every pair closer than sqrt(LIST_CUTOFF2) - delta by the exact geometry passes."""
    box_reg = tuple(int(v) for v in box_reg)
    cutoff2 = limit_cutoff2(box_reg) if cutoff_nm is None else build.list_cutoff2(cutoff_nm)
    assert cutoff2 <= limit_cutoff2(box_reg)
    fc = build.filter_setup(box_reg + tuple(v & 0xFFFFFFFF for v in tilt), cutoff2)
    delta = build.filter_delta(fc)
    assert delta <= build.delta_limit(fc.sh)

    rng = np.random.default_rng(zlib.crc32(label.encode()))
    cut = np.sqrt(cutoff2) * 2.0 ** 12
    pos_i, pos_j = near_pairs(rng, box_reg, tilt, 100000, cut)
    dist, _ = model.batch_geometry(pos_i, pos_j, box_reg, tilt)
    exact = np.sqrt(np.sum(dist.astype(np.float64) ** 2, axis=1))
    passed = build.filter_pass_batch(fc, pos_i, pos_j)
    filtered = build.filter_distance_nm24(fc, pos_i, pos_j)
    inside = exact < cut
    assert inside.sum() > 40000 and (exact < cut - delta).sum() > 30000

    # completeness and the bound on the filter reading long
    missed = np.flatnonzero(~passed & (exact < cut - delta))
    assert len(missed) == 0, "pair %d missed at %.1f, cutoff %.1f, delta %.1f" % (
        missed[0], exact[missed[0]], cut, delta)
    assert np.max((filtered - exact)[inside]) <= delta
    # and short by no more than delta and the truncations of steps 4 and 5
    assert np.max((exact - filtered)[inside & (exact > 8 * build.filter_unit(fc))]) <= \
        delta + 3 * build.filter_unit(fc)

    # float64 nearest image against both
    sigma = reference.fraction_difference(pos_i, pos_j)
    vector = reference.nearest_image(sigma, reference.box_matrix(box_reg, tilt))
    float_distance = np.linalg.norm(vector, axis=1)
    assert np.max(np.abs(float_distance - exact)[inside]) < 3.0
    assert np.all(passed[float_distance < cut - delta - 3.0])


def test_delta_formula_water_box():
    fc = box_filter(water.water_box(768, seed=REDUCED_SEED), REDUCED_LIST_CUTOFF)
    assert fc.sh == 7
    # orthorhombic: about 2 |s| + ax16 / 2^15 steps per axis
    assert build.filter_delta(fc) < 6 * build.filter_unit(fc)


# -----------------------------------------------------------------------------
# Grid registers
# -----------------------------------------------------------------------------
def test_grid_registers():
    grid = build.Grid(7, 6, 5, 2, (True, False, True), (1, 2, 3), (4, 5, 4))
    assert grid.registers() == {"GRID_SIZE": 0x00050607, "GRID_CTRL": 0x00000502, "HOME_LO": 0x00030201,
                                "HOME_HI": 0x00040504}
    assert build.Grid.from_registers(0x00050607, 0x00000502, 0x00030201, 0x00040504) == grid
    assert grid.range_ok()
    reset = build.Grid.from_registers(0x00010101, 0x00000001, 0, 0)
    assert reset == build.Grid(1, 1, 1, 1, (False, False, False), (0, 0, 0), (0, 0, 0))
    assert reset.range_ok()


@pytest.mark.parametrize("grid, ok", [
    (build.Grid(64, 64, 1, 1, (False, False, False), (0, 0, 0), (63, 63, 0)), True),
    (build.Grid(64, 64, 2, 1, (False, False, False), (0, 0, 0), (0, 0, 0)), False),
    (build.Grid(0, 4, 4, 1, (False, False, False), (0, 0, 0), (0, 0, 0)), False),
    (build.Grid(65, 4, 4, 1, (False, False, False), (0, 0, 0), (0, 0, 0)), False),
    (build.Grid(4, 4, 4, 0, (False, False, False), (0, 0, 0), (0, 0, 0)), False),
    (build.Grid(4, 4, 4, 3, (False, False, False), (0, 0, 0), (0, 0, 0)), False),
    (build.Grid(5, 5, 5, 2, (True, True, True), (0, 0, 0), (4, 4, 4)), True),
    (build.Grid(5, 4, 5, 2, (True, True, True), (0, 0, 0), (4, 3, 4)), False),
    (build.Grid(5, 4, 5, 2, (True, False, True), (0, 0, 0), (4, 3, 4)), True),
    (build.Grid(3, 3, 2, 1, (True, True, True), (0, 0, 0), (0, 0, 0)), False),
    (build.Grid(4, 4, 4, 1, (False, False, False), (0, 0, 0), (4, 0, 0)), False),
    (build.Grid(4, 4, 4, 1, (False, False, False), (0, 0, 4), (0, 0, 3)), False),
    (build.Grid(4, 4, 4, 1, (False, False, False), (3, 0, 0), (0, 3, 3)), True),
])
def test_grid_range(grid, ok):
    assert grid.range_ok() == ok


# -----------------------------------------------------------------------------
# Walk
# -----------------------------------------------------------------------------
def test_wrapped_rows_by_hand():
    # 7 x 7 x 7, R = 2, cells of 10 atoms in index order
    grid = build.Grid.whole(7, 7, 7, 2)
    cells = [(10 * c, 10) for c in range(grid.ncells)]
    ranges = build.candidate_ranges(grid, cells, 3, 0)
    assert ranges[0] == (4, 30)
    # row dy = 1 of cell (0, 0, 0): cells 12, 13 wrap ahead of 7, 8, 9
    assert ranges[1] == (120, 140) and ranges[2] == (70, 100)
    assert len(ranges) == 2 * 12 + 1
    # a cell in the middle of x: every row is one range
    ranges = build.candidate_ranges(grid, cells, 35, (3, 0, 0))
    assert ranges[0] == (36, 60)
    assert ranges[1] == (80, 130) and len(ranges) == 13

    # minimum periodic grid of 2R + 1 cells: a row holds every cell once
    grid = build.Grid.whole(5, 5, 5, 2)
    cells = [(10 * c, 10) for c in range(grid.ncells)]
    assert build.candidate_ranges(grid, cells, 20, (2, 0, 0))[1] == (50, 100)
    assert build.candidate_ranges(grid, cells, 0, (0, 0, 0))[1:3] == [(80, 100), (50, 80)]


def test_ranges_join_only_abutting_cells():
    grid = build.Grid(5, 1, 1, 2, (False, False, False), (0, 0, 0), (4, 0, 0))
    # cells out of order: 2 then 0 then an empty cell then 1 then 3
    cells = [(10, 5), (15, 5), (0, 10), (40, 0), (20, 4)]
    assert build.candidate_ranges(grid, cells, 2, (2, 0, 0)) == [(3, 10), (20, 24)]
    assert build.candidate_ranges(grid, cells, 10, (0, 0, 0)) == [(11, 20), (0, 10)]
    assert build.candidate_ranges(grid, cells, 19, (1, 0, 0)) == [(0, 10)]
    assert build.candidate_ranges(grid, cells, 23, (4, 0, 0)) == []


@pytest.mark.parametrize("reach, dims, periodic", [
    (1, (3, 3, 3), (True, True, True)),
    (1, (5, 4, 6), (True, False, True)),
    (2, (5, 5, 5), (True, True, True)),
    (2, (6, 7, 5), (False, True, False)),
    (2, (1, 1, 9), (False, False, True)),
])
def test_candidates_match_reference_order(reach, dims, periodic):
    rng = np.random.default_rng(sum(dims) + reach)
    grid = build.Grid(*dims, reach, periodic, (0, 0, 0), tuple(n - 1 for n in dims))
    cells, count = random_cells(rng, grid, 4)
    for cell in range(grid.ncells):
        first, n = cells[cell]
        for i in range(first, first + n):
            assert build.candidates(grid, cells, i, cell).tolist() == reference_candidates(grid, cells, i, cell)


@pytest.mark.parametrize("reach, dims, periodic", [
    (1, (3, 3, 3), (True, True, True)),
    (1, (4, 5, 3), (False, True, False)),
    (2, (5, 5, 5), (True, True, True)),
    (2, (5, 6, 7), (True, False, True)),
    (2, (3, 3, 3), (False, False, False)),
])
def test_every_pair_a_candidate_once(reach, dims, periodic):
    """Over all home cells, every pair of atoms within reach is a candidate exactly once."""
    rng = np.random.default_rng(7 * reach + sum(dims))
    grid = build.Grid(*dims, reach, periodic, (0, 0, 0), tuple(n - 1 for n in dims))
    cells, count = random_cells(rng, grid, 3)
    seen = {}
    for i, cell in build.walk_atoms(grid, cells):
        for j in build.candidates(grid, cells, i, cell).tolist():
            key = (min(i, j), max(i, j))
            assert i != j
            seen[key] = seen.get(key, 0) + 1
    assert max(seen.values()) == 1

    cell_of = np.empty(count, dtype=np.int64)
    for c, (first, n) in enumerate(cells):
        cell_of[first:first + n] = c
    xyz = np.array([grid.coords(int(c)) for c in cell_of]).reshape(-1, 3)
    want = set()
    for a in range(count):
        for b in range(a + 1, count):
            ok = True
            for axis in range(3):
                d = abs(xyz[a, axis] - xyz[b, axis])
                if periodic[axis]:
                    d = min(d, dims[axis] - d)
                ok = ok and d <= reach
            if ok:
                want.add((a, b))
    assert set(seen) == want


def test_walk_build_matches_reference():
    rng = np.random.default_rng(5)
    grid = build.Grid(6, 5, 5, 2, (False, True, True), (2, 0, 1), (3, 4, 3))
    cells, count = random_cells(rng, grid, 5)
    frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    # neighbors at about a cell, so about half the candidates pass
    fc = build.filter_setup((NM, NM, NM, 0, 0, 0), build.list_cutoff2(0.5))
    result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20)
    want = reference_lists(grid, cells, frac, fc)
    assert result.cause is None
    assert result.words.tolist() == words_of(want)
    assert result.nlists == len(want) and result.npairs == sum(len(j) for _, j, _ in want)
    assert 0 < result.npairs < result.candidates


def test_empty_cells_and_window():
    rng = np.random.default_rng(9)
    grid = build.Grid.whole(3, 3, 3, 1)
    cells, count = random_cells(rng, grid, 3, empty=0.6)
    frac, fc = open_box(count, rng)
    result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20)
    assert result.words.tolist() == words_of(reference_lists(grid, cells, frac, fc))

    # lo > hi on one axis: nothing is walked and nothing written
    empty = build.Grid(3, 3, 3, 1, (True, True, True), (0, 2, 0), (2, 1, 2))
    result = build.build_list(empty, cell_words(cells), frac, fc, 0)
    assert result.cause is None and len(result.words) == 0 and result.nlists == 0 and result.candidates == 0

    # every cell empty: nothing written either
    result = build.build_list(grid, np.zeros(grid.ncells, np.uint32), frac[:0], fc, 0)
    assert result.cause is None and result.nlists == 0


def test_lists_split_at_256():
    rng = np.random.default_rng(4)
    grid = build.Grid(3, 1, 1, 1, (True, False, False), (0, 0, 0), (2, 0, 0))
    cells = [(0, 600), (600, 10), (610, 0)]
    frac, fc = open_box(610, rng)
    result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20)
    assert [len(j) for i, j, _ in result.lists[:4]] == [256, 256, 97, 256]
    assert [i for i, _, _ in result.lists[:4]] == [0, 0, 0, 1]
    assert result.words[:2].tolist() == [H, 256] and result.words[258:260].tolist() == [H, 256]
    assert result.words[516:518].tolist() == [H, 97]
    assert result.words.tolist() == words_of(reference_lists(grid, cells, frac, fc))
    # the own-cell row of the cell's last atom is empty, the next cell still follows
    assert result.lists[-1][0] == 608 and result.lists[-1][1].tolist() == [609]


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def test_exclusion_classes():
    grid = build.Grid(4, 1, 1, 1, (False, False, False), (1, 0, 0), (2, 0, 0))
    cells = [(30, 5), (0, 10), (10, 10), (20, 10)]      # home x = 1, 2; halo x = 0, 3
    count = 35
    frac = np.zeros((count, 3), dtype=np.int64)
    frac[:, 0] = np.arange(count) << 24                 # 0.039 nm apart in a 10 nm box
    fc = build.filter_setup((10 * NM, 10 * NM, 10 * NM, 0, 0, 0), build.list_cutoff2(0.3))
    rows = np.zeros((count, 32), dtype=np.int64)
    rows[0, :3] = [(1 << 14) | 1, (2 << 14) | 8, 0x0003]     # own cell, beyond the cutoff, class 0
    rows[1, :3] = [(2 << 14) | 2, (1 << 14) | 2, (1 << 14) | 0]
    rows[5, 31] = (1 << 14) | 6
    rows[17, 4] = (2 << 14) | 21                              # halo cell
    rows[22, 0] = (1 << 14) | 19                              # only the partner's row names it
    result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20, lambda a: rows[a])
    assert result.cause is None
    assert result.words.tolist() == words_of(reference_lists(grid, cells, frac, fc, rows.tolist()))
    classes = {(i, j): k for i, js, ks in result.lists for j, k in zip(js.tolist(), ks.tolist())}
    assert classes[(0, 1)] == 1 and classes[(0, 3)] == 0 and (0, 8) not in classes and classes[(0, 7)] == 0
    assert classes[(1, 2)] == 2 and classes[(5, 6)] == 1 and classes[(17, 21)] == 2
    assert classes[(19, 22)] == 0
    assert (17, 25) not in classes and classes[(17, 24)] == 0


def test_water_exclusions_follow_topology():
    box, layout = water_layout(REDUCED_ATOMS, REDUCED_SEED, REDUCED_LIST_CUTOFF, 2)
    result = built(box, layout, REDUCED_LIST_CUTOFF, excl=True)
    order = layout.order
    marked = 0
    for i, js, ks in result.lists:
        for j, k in zip(js.tolist(), ks.tolist()):
            assert k == box.pair_class(int(order[i]), int(order[j]))
            marked += k != 0
    assert marked == len(box.excluded) + len(box.scaled14)


# -----------------------------------------------------------------------------
# Water box lists
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("atoms, list_cutoff, reach, shape", [
    (REDUCED_ATOMS, REDUCED_LIST_CUTOFF, 2, "ortho"),
    (REDUCED_ATOMS, 0.65, 1, "ortho"),
    (1000, 0.6, 2, "dodecahedron"),
    (1000, 0.7, 2, "octahedron"),
    (4096, 0.9, 2, "ortho"),
])
def test_built_list_complete(atoms, list_cutoff, reach, shape):
    """Every pair within the list cutoff - delta by float64 is listed exactly once."""
    box, layout = water_layout(atoms, REDUCED_SEED, list_cutoff, reach, shape)
    assert min(layout.grid.dims) >= 2 * reach + 1
    result = built(box, layout, list_cutoff)
    fc = box_filter(box, list_cutoff)
    delta_nm = build.filter_delta(fc) * tables.LENGTH_UNIT
    local = layout.local_box(box)

    listed = [(min(i, j), max(i, j)) for i, js, _ in result.lists for j in js.tolist()]
    assert len(listed) == len(set(listed))
    a, b = water.find_pairs(local, list_cutoff - delta_nm)
    wanted = set(zip(a.tolist(), b.tolist()))
    assert wanted <= set(listed)
    assert len(wanted) > 30 * atoms

    # and nothing far past the cutoff
    pairs = np.array(listed)
    frac = local.frac.astype(np.int64)
    far = exact_distance(box, frac[pairs[:, 0]], frac[pairs[:, 1]]) * tables.LENGTH_UNIT
    assert far.max() < list_cutoff + delta_nm + 4 * build.filter_unit(fc) * tables.LENGTH_UNIT


def test_decomposition_matches_whole_box():
    """Two regions split along x, then along y: their pairs are the whole box's pairs."""
    box, whole = water_layout(REDUCED_ATOMS, REDUCED_SEED, REDUCED_LIST_CUTOFF, 2)
    dims = whole.grid.dims
    assert dims == (5, 5, 5)
    result = built(box, whole, REDUCED_LIST_CUTOFF)
    whole_pairs = sorted((int(min(whole.order[i], whole.order[j])), int(max(whole.order[i], whole.order[j])))
                         for i, js, _ in result.lists for j in js.tolist())
    cutoff_nm24 = REDUCED_FORCE_CUTOFF * NM

    def inside(pairs):
        pairs = np.array(pairs)
        d = exact_distance(box, box.frac[pairs[:, 0]].astype(np.int64), box.frac[pairs[:, 1]].astype(np.int64))
        return sorted(map(tuple, pairs[d < cutoff_nm24].tolist()))

    for axis in (0, 1):
        union = []
        for span in ((0, 2), (3, 4)):
            home = [None, None, None]
            home[axis] = span
            layout = build.cell_layout(box.frac, dims, 2, tuple(home))
            assert not layout.grid.periodic[axis] and layout.grid.dims[axis] == span[1] - span[0] + 5
            region = built(box, layout, REDUCED_LIST_CUTOFF)
            assert region.cause is None
            assert all(i < layout.home_count for i, _, _ in region.lists)
            union += [(int(min(layout.order[i], layout.order[j])), int(max(layout.order[i], layout.order[j])))
                      for i, js, _ in region.lists for j in js.tolist()]
        assert len(union) == len(set(union))
        assert inside(union) == inside(whole_pairs)
        assert sorted(union) == whole_pairs


def test_layout_tables():
    box, layout = water_layout(REDUCED_ATOMS, REDUCED_SEED, REDUCED_LIST_CUTOFF, 2, "ortho", ((0, 2), None, None))
    grid = layout.grid
    assert grid.dims == (7, 5, 5) and grid.home_lo == (2, 0, 0) and grid.home_hi == (4, 4, 4)
    assert grid.periodic == (False, True, True)
    data = layout.cell_table_bytes()
    assert len(data) == 4 * grid.ncells
    cells = layout.cells()
    home = [c for c in range(grid.ncells) if grid.is_home(*grid.coords(c))]
    # home cells first in cell order, then the halo as one block
    assert [cells[c][0] for c in home] == sorted(cells[c][0] for c in home)
    assert cells[home[0]][0] == 0 and sum(cells[c][1] for c in home) == layout.home_count
    # global cells 3 and 4 are loaded twice, as halo on both sides of the window
    bins = build.bin_atoms(box.frac[layout.order], (5, 5, 5))
    for c in range(grid.ncells):
        first, count = cells[c]
        x, y, z = grid.coords(c)
        assert (bins[first:first + count] == [layout.window[0][x], y, z]).all()
    assert layout.count == REDUCED_ATOMS + int(np.sum(build.bin_atoms(box.frac, (5, 5, 5))[:, 0] >= 3))
    rows = layout.exclusion_rows(box)
    assert rows.shape == (layout.count, 32) and len(layout.exclusion_bytes(box)) == 64 * layout.count
    with pytest.raises(ValueError):
        build.cell_layout(box.frac, (5, 5, 5), 2, ((0, 3), None, None))


# -----------------------------------------------------------------------------
# Errors and capacity
# -----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def error_case():
    """A home window with halo, exclusion rows and about 15 lists, and its full build."""
    rng = np.random.default_rng(21)
    grid = build.Grid(4, 4, 3, 1, (False, True, True), (1, 0, 0), (2, 3, 2))
    cells, count = random_cells(rng, grid, 3, empty=0.1)
    frac = rng.integers(0, 1 << 32, size=(count, 3), dtype=np.int64)
    fc = build.filter_setup((NM, NM, NM, 0, 0, 0), build.list_cutoff2(0.45))
    rows = np.zeros((count, 32), dtype=np.int64)
    for a in range(count):
        rows[a, 3] = (1 << 14) | ((a + 1) % count)
    full = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20, lambda a: rows[a])
    assert full.cause is None and full.nlists > 20
    return grid, cells, frac, fc, rows, full


def i_atoms(grid, cells):
    return [a for a, _ in build.walk_atoms(grid, cells)]


def prefix_words(full, before):
    """Words of the full build's lists of the i atoms before one."""
    return words_of([(i, j.tolist(), c.tolist()) for i, j, c in full.lists if i in before])


@pytest.mark.parametrize("where", ["first", "middle", "last"])
@pytest.mark.parametrize("fault", ["row_read", "format", "index", "format_and_index", "read_and_format"])
def test_row_errors(where, fault):
    grid, cells, frac, fc, rows, full = error_case()
    atoms = i_atoms(grid, cells)
    k = {"first": 0, "middle": len(atoms) // 2, "last": len(atoms) - 1}[where]
    atom = atoms[k]
    bad = rows.copy()
    errors = set()
    if fault in ("row_read", "read_and_format"):
        errors.add(atom)
    if fault in ("format", "format_and_index", "read_and_format"):
        bad[atom, 20] = (3 << 14) | 1
    if fault in ("index", "format_and_index"):
        bad[atom, 7] = (2 << 14) | len(frac)
    cause = {"row_read": build.CAUSE_AXI_READ, "read_and_format": build.CAUSE_AXI_READ,
             "format": build.CAUSE_LIST_FORMAT, "format_and_index": build.CAUSE_LIST_FORMAT,
             "index": build.CAUSE_INDEX}[fault]
    result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20, lambda a: bad[a],
                              row_errors=frozenset(errors))
    assert result.cause == cause and result.stop == ("row", atom)
    assert result.words.tolist() == prefix_words(full, set(atoms[:k]))


def test_row_word_rules():
    grid, cells, frac, fc, rows, full = error_case()
    atom = i_atoms(grid, cells)[3]
    bad = rows.copy()
    bad[atom, 9] = len(frac)                       # class 0: partner ignored
    bad[atom, 10] = (1 << 14) | (len(frac) - 1)    # last atom: fine
    result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20, lambda a: bad[a])
    assert result.cause is None


@pytest.mark.parametrize("where", ["first", "middle", "last"])
@pytest.mark.parametrize("fault", ["read", "index"])
def test_cell_table_errors(where, fault):
    grid, cells, frac, fc, rows, full = error_case()
    c = {"first": 0, "middle": grid.ncells // 2, "last": grid.ncells - 1}[where]
    words = cell_words(cells)
    beat_errors = frozenset()
    if fault == "read":
        beat_errors = frozenset([c // 16])
    else:
        words[c] = (len(frac) - 2) | (3 << 16)
    # a later INDEX never outranks an earlier failing entry
    words[-1] = 0xFFFF0000 if c != grid.ncells - 1 else words[-1]
    result = build.build_list(grid, words, frac, fc, 1 << 20, lambda a: rows[a], cell_beat_errors=beat_errors)
    first_bad = c - c % 16 if fault == "read" else c
    assert result.stop == ("cell", first_bad)
    assert result.cause == (build.CAUSE_AXI_READ if fault == "read" else build.CAUSE_INDEX)
    assert len(result.words) == 0 and result.known_bytes == 0


def test_cell_index_sum_does_not_wrap():
    grid = build.Grid(1, 1, 1, 1, (False, False, False), (0, 0, 0), (0, 0, 0))
    frac = np.zeros((10, 3), dtype=np.int64)
    fc = build.filter_setup((NM, NM, NM, 0, 0, 0), 0xFFFFFFFF)
    assert build.build_list(grid, [0xFFFF0001], frac, fc, 100).cause == build.CAUSE_INDEX
    assert build.build_list(grid, [0x0001FFFF], frac, fc, 100).cause == build.CAUSE_INDEX
    assert build.build_list(grid, [0x000A0000], frac, fc, 100).cause is None
    assert build.build_list(grid, [0x000B0000], frac, fc, 100).cause == build.CAUSE_INDEX


@pytest.mark.parametrize("where", ["first", "middle", "last"])
def test_list_full(where):
    grid, cells, frac, fc, rows, full = error_case()
    k = {"first": 0, "middle": full.nlists // 2, "last": full.nlists - 1}[where]
    before = words_of([(i, j.tolist(), c.tolist()) for i, j, c in full.lists[:k]])
    need = len(before) + 2 + len(full.lists[k][1])
    result = build.build_list(grid, cell_words(cells), frac, fc, need - 1, lambda a: rows[a])
    assert result.cause == build.CAUSE_LIST_FULL and result.words.tolist() == before
    assert result.stop[0] == "list" and result.stop[1] == full.lists[k][0]
    result = build.build_list(grid, cell_words(cells), frac, fc, need, lambda a: rows[a])
    assert result.cause == (None if k == full.nlists - 1 else build.CAUSE_LIST_FULL)


def test_capacity_met_exactly_and_zero():
    grid, cells, frac, fc, rows, full = error_case()
    exact = build.build_list(grid, cell_words(cells), frac, fc, len(full.words), lambda a: rows[a])
    assert exact.cause is None and exact.words.tolist() == full.words.tolist()
    short = build.build_list(grid, cell_words(cells), frac, fc, len(full.words) - 1, lambda a: rows[a])
    assert short.cause == build.CAUSE_LIST_FULL and short.nlists == full.nlists - 1
    zero = build.build_list(grid, cell_words(cells), frac, fc, 0, lambda a: rows[a])
    assert zero.cause == build.CAUSE_LIST_FULL and zero.stop[2] == 0 and len(zero.words) == 0


def test_list_split_full_at_second_part():
    rng = np.random.default_rng(4)
    grid = build.Grid(1, 1, 1, 1, (False, False, False), (0, 0, 0), (0, 0, 0))
    frac, fc = open_box(300, rng)
    result = build.build_list(grid, [300 << 16], frac, fc, 258 + 2 + 42)
    assert result.cause == build.CAUSE_LIST_FULL and result.stop == ("list", 0, 1) and result.nlists == 1


def test_write_errors():
    grid, cells, frac, fc, rows, full = error_case()
    beats = -(-len(full.words) // 32)
    for beat in (0, beats // 2, beats - 1):
        result = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20, lambda a: rows[a],
                                  write_beat_errors=frozenset([beat, beats + 3]))
        assert result.cause == build.CAUSE_AXI_WRITE and result.write_error_beat == beat
        assert result.words.tolist() == full.words.tolist() and result.known_bytes == 64 * beat
    clean = build.build_list(grid, cell_words(cells), frac, fc, 1 << 20, lambda a: rows[a],
                             write_beat_errors=lambda b: b >= beats)
    assert clean.cause is None


def test_write_error_outranks_later_stop():
    """A capacity 1 to 300 words past a failing beat gives AXI_WRITE."""
    grid, cells, frac, fc, rows, full = error_case()
    beat = 3
    boundary = 32 * beat
    for extra in range(1, 301):
        capacity = boundary + extra
        result = build.build_list(grid, cell_words(cells), frac, fc, capacity, lambda a: rows[a],
                                  write_beat_errors=frozenset([beat]))
        short = build.build_list(grid, cell_words(cells), frac, fc, capacity, lambda a: rows[a])
        if len(short.words) > boundary:
            assert result.cause == build.CAUSE_AXI_WRITE, capacity
        else:
            assert result.cause == short.cause
        assert len(result.words) <= capacity


# -----------------------------------------------------------------------------
# Walk rate
# -----------------------------------------------------------------------------
def test_chunks_by_hand():
    ranges = [(0, 40), (45, 50), (100, 101)]
    assert build.atom_chunks(ranges, 32, build.POLICY_ONE_RANGE) == [[(0, 32)], [(32, 8)], [(45, 5)], [(100, 1)]]
    # 32..39 sit in banks 0..7; 45..49 in free banks 13..17; 100 in bank 4, busy beside 45
    assert build.atom_chunks(ranges, 32, build.POLICY_NEXT_RANGE) == [[(0, 32)], [(32, 8), (45, 5)], [(100, 1)]]
    # the next range's start is free, its tail runs into busy banks
    assert build.atom_chunks([(0, 20), (52, 80)], 32, build.POLICY_NEXT_RANGE) == [
        [(0, 20)] + [(52, 12)], [(64, 16)]]
    assert build.atom_chunks([(0, 20), (40, 80)], 32, build.POLICY_NEXT_RANGE) == [[(0, 20)], [(40, 32)],
                                                                                    [(72, 8)]]
    assert build.atom_chunks([], 8, build.POLICY_ONE_RANGE) == [[]]


def test_walk_cycles_by_hand():
    # atoms 0, 1, 2 in one cell with 2, 1 and 0 candidates: every i read finds its bank busy
    grid = build.Grid(1, 1, 1, 1, (False, False, False), (0, 0, 0), (0, 0, 0))
    walk = build.walk_cycles(grid, [(0, 3)], 8)
    assert (walk.candidates, walk.chunks, walk.i_only, walk.fill, walk.end) == (3, 3, 3, 1, 1)
    assert walk.cycles == 8 and walk.rate == 3 / 64

    # atom 2 rides on the empty chunk of atom 1
    grid = build.Grid(3, 1, 1, 1, (False, False, False), (0, 0, 0), (2, 0, 0))
    walk = build.walk_cycles(grid, [(0, 2), (2, 0), (2, 1)], 8)
    assert (walk.candidates, walk.chunks, walk.i_only) == (1, 3, 2)

    # the next range fills idle lanes
    grid = build.Grid(5, 1, 1, 2, (False, False, False), (0, 0, 0), (0, 0, 0))
    cells = [(0, 4), (40, 4), (4, 4), (44, 4), (8, 4)]
    one = build.walk_cycles(grid, cells, 32, build.POLICY_ONE_RANGE)
    two = build.walk_cycles(grid, cells, 32, build.POLICY_NEXT_RANGE)
    # ranges of atom a: (a + 1, 4), (40, 44), (4, 8), none of them abutting
    assert one.candidates == two.candidates == 11 + 10 + 9 + 8
    assert one.chunks == 3 + 3 + 3 + 2
    # the cell at 40 rides beside the own cell, and the one at 4 beside it for atom 3
    assert two.chunks == 2 + 2 + 2 + 1


def test_lane_slot_rate_water_box():
    box, layout = water_layout(4096, 1, 0.9, 2)
    assert layout.grid.dims == (7, 7, 7)
    cells = layout.cells()
    rates = {}
    for banks in (32, 8):
        for policy in (build.POLICY_ONE_RANGE, build.POLICY_NEXT_RANGE):
            rates[banks, policy] = build.lane_slot_rate(layout.grid, cells, banks, policy)
    for banks in (32, 8):
        assert rates[banks, build.POLICY_NEXT_RANGE] > rates[banks, build.POLICY_ONE_RANGE]
        assert rates[banks, build.POLICY_NEXT_RANGE] >= 0.70


# -----------------------------------------------------------------------------
# Block model
# -----------------------------------------------------------------------------
class Bench(ModelBench):
    def __init__(self, build_name="small"):
        super().__init__(build_name, RING_SIZE)
        self.write("IRQ_ENABLE", 7)

    def put(self, data):
        address = self.alloc.alloc(max(len(data), 1))
        self.memory.write(address, data)
        return address

    def set_grid(self, grid, cutoff2):
        for name, value in grid.registers().items():
            self.write(name, value)
        self.write("LIST_CUTOFF2", cutoff2)

    def run(self, descs):
        return self.submit(descs + [image.fence(False)])

    def clear_stop(self):
        self.write("CTRL", 1)
        self.ring.restart()


@lru_cache(maxsize=None)
def reduced_step():
    box, layout = water_layout(REDUCED_ATOMS, REDUCED_SEED, REDUCED_LIST_CUTOFF, 2)
    local = layout.local_box(box)
    cutoff2 = build.list_cutoff2(REDUCED_FORCE_CUTOFF)
    table_set = tables.generate(cutoff2, c6_unit=box.c6_unit, c12_unit=box.c12_unit)
    return box, layout, local, cutoff2, table_set


def loaded_bench(build_name="small"):
    box, layout, local, cutoff2, table_set = reduced_step()
    bench = Bench(build_name)
    buffers = scenario.write_step_inputs(bench.memory, bench.alloc, local, table_set, [])
    for name, value in scenario.box_register_writes(local):
        bench.write(name, value)
    bench.write("CUTOFF2", cutoff2)
    bench.set_grid(layout.grid, build.list_cutoff2(REDUCED_LIST_CUTOFF))
    bench.run(scenario.load_descriptors(buffers, local.count, local.ntypes))
    assert bench.model.err_cause == 0
    cells = bench.put(layout.cell_table_bytes())
    excl = bench.put(layout.exclusion_bytes(box))
    return bench, buffers, cells, excl


def test_built_run_matches_host_list():
    """RUN_PAIRS on the built list gives the forces of RUN_PAIRS on the host's list."""
    box, layout, local, cutoff2, table_set = reduced_step()
    bench, buffers, cells, excl = loaded_bench()
    capacity = 1 << 20
    listed = bench.alloc.alloc(2 * capacity)
    bench.run([build.build_descriptor(listed, capacity, cells, excl, excl=True),
               build.run_built_descriptor(), image.store_forces(buffers.store)])
    assert bench.model.err_cause == 0, model.CAUSE_NAMES[bench.model.err_cause]
    record = bench.model.builds[-1]
    assert bench.read("LOADED") & 4
    assert bench.read("LIST_NLISTS") == record.result.nlists and bench.read("LIST_NPAIRS") == record.result.npairs
    assert bench.memory.read(listed, 2 * len(record.result.words)) == record.result.data()
    built_store = bench.model.stores[-1]
    run = bench.model.runs[-1]
    assert (run.nlists, run.npairs) == (record.result.nlists, record.result.npairs)

    host = water.half_list(local, REDUCED_FORCE_CUTOFF)
    address, count, npairs = scenario.write_list(bench.memory, bench.alloc, host)
    bench.run([image.run_pairs(address, count, npairs), image.store_forces(buffers.store)])
    host_store = bench.model.stores[-1]
    assert bench.model.runs[-1].inside == run.inside > 50 * REDUCED_ATOMS
    assert built_store.forces.tolist() == host_store.forces.tolist()
    assert built_store.energy == host_store.energy and built_store.virial == host_store.virial
    assert built_store.forces.any()


def test_build_decode_checks():
    bench = Bench()
    cells = bench.put(bytes(64))
    # NOT_LOADED ranks after the field checks, and after RANGE when both are found at the take
    cases = [
        (build.build_descriptor(0x1000, 10, cells, extra=1 << 8), model.CAUSE_RESERVED),
        (build.build_descriptor(0x1000, 10, cells, extra=1 << 13), model.CAUSE_RESERVED),
        (build.build_descriptor(0x1000, 10, cells, extra=1 << 31), model.CAUSE_RESERVED),
        (build.build_descriptor(0x1000, 10, cells, excl_address=0x2000), model.CAUSE_RESERVED),
        (build.build_descriptor(0x1000, 10, cells, excl_address=0x2001), model.CAUSE_RESERVED),
        (build.build_descriptor(0x1020, 10, cells), model.CAUSE_MISALIGNED),
        (build.build_descriptor(0x1000, 10, cells + 4), model.CAUSE_MISALIGNED),
        (build.build_descriptor(0x1000, 10, cells, 0x2010, excl=True), model.CAUSE_MISALIGNED),
        (build.build_descriptor(0x1000, 10, cells, 0x2000, excl=True), model.CAUSE_NOT_LOADED),
        (build.run_built_descriptor(), model.CAUSE_NOT_LOADED),
    ]
    for desc, cause in cases:
        placed = bench.run([desc])
        assert bench.read("ERR_CAUSE") == cause, str(desc)
        assert bench.model.err_addr == bench.ring.address(placed[0])
        bench.clear_stop()

    # both checks of a taken build fail: the lower cause code wins
    bench.set_grid(build.Grid(0, 5, 5, 2, (False, True, True), (0, 0, 0), (0, 4, 4)), 0x00A3D70A)
    bench.run([build.build_descriptor(0x1000, 10, cells)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_RANGE


def test_run_built_checks():
    bench, buffers, cells, excl = loaded_bench()
    for extra in (1 << 32, 1 << 64, 1 << 127, 1 << 128, 1 << 159, 1 << 14, 1 << 15):
        bench.run([build.run_built_descriptor(extra=extra)])
        assert bench.read("ERR_CAUSE") == model.CAUSE_RESERVED
        bench.clear_stop()
    bench.run([build.run_built_descriptor()])
    assert bench.read("ERR_CAUSE") == model.CAUSE_NOT_LOADED
    bench.clear_stop()
    assert bench.read("RUNS_STARTED") == 0


def test_build_range_checks():
    bench, buffers, cells, excl = loaded_bench()
    capacity = 1 << 20
    listed = bench.alloc.alloc(2 * capacity)
    table = bench.put(bytes(4 * 4096))
    bench.run([build.build_descriptor(listed, capacity, cells)])
    assert bench.model.err_cause == 0 and bench.read("LOADED") & 4
    good = bench.read("LIST_NLISTS")
    assert good > 0

    bad = [
        build.Grid(0, 5, 5, 2, (False, True, True), (0, 0, 0), (0, 4, 4)),
        build.Grid(64, 65, 1, 1, (False, False, False), (0, 0, 0), (0, 0, 0)),
        build.Grid(16, 16, 17, 1, (False, False, False), (0, 0, 0), (0, 0, 0)),
        build.Grid(5, 5, 5, 0, (False, False, False), (0, 0, 0), (0, 0, 0)),
        build.Grid(5, 5, 5, 3, (False, False, False), (0, 0, 0), (0, 0, 0)),
        build.Grid(5, 5, 4, 2, (True, True, True), (0, 0, 0), (0, 0, 0)),
        build.Grid(5, 5, 5, 1, (False, False, False), (0, 0, 0), (0, 5, 0)),
        build.Grid(5, 5, 5, 1, (False, False, False), (0, 0, 5), (0, 0, 0)),
    ]
    for grid in bad:
        bench.set_grid(grid, 0x00A3D70A)
        bench.run([build.build_descriptor(listed, capacity, table)])
        assert bench.read("ERR_CAUSE") == model.CAUSE_RANGE, grid
        # a refused build never starts, so the list built before it is kept
        assert bench.read("LOADED") & 4
        assert bench.read("LIST_NLISTS") == good
        bench.clear_stop()

    # at the limits: 4,096 cells, a minimum periodic axis, an empty window
    for grid in (build.Grid(64, 64, 1, 2, (False, False, False), (0, 0, 0), (63, 63, 0)),
                 build.Grid(5, 64, 1, 2, (True, False, False), (0, 0, 0), (4, 0, 0)),
                 build.Grid(5, 5, 5, 2, (True, True, True), (4, 0, 0), (3, 4, 4))):
        bench.set_grid(grid, 0x00A3D70A)
        bench.run([build.build_descriptor(listed, capacity, table)])
        assert bench.model.err_cause == 0
        assert bench.read("LOADED") & 4 and bench.read("LIST_NLISTS") == 0 and bench.read("LIST_NPAIRS") == 0


def test_built_list_state():
    bench, buffers, cells, excl = loaded_bench()
    capacity = 1 << 20
    listed = bench.alloc.alloc(2 * capacity)
    bench.run([build.build_descriptor(listed, capacity, cells, excl, excl=True)])
    nlists, npairs = bench.read("LIST_NLISTS"), bench.read("LIST_NPAIRS")
    assert bench.read("LOADED") & 4 and npairs > 0

    # kept through abort, LOAD_ATOMS and another descriptor's error stop
    bench.clear_stop()
    assert bench.read("LOADED") & 4
    bench.run([image.load_atoms(buffers.atoms, REDUCED_ATOMS), image.descriptor(0x0C)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_BAD_OPCODE and bench.read("LOADED") & 4
    bench.clear_stop()
    bench.run([build.run_built_descriptor()])
    assert bench.model.err_cause == 0 and bench.model.runs[-1].npairs == npairs
    assert bench.model.runs[-1].nlists == nlists

    # a build that stops drops it and leaves the counts
    bench.run([build.build_descriptor(listed, 5, cells, excl, excl=True)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_LIST_FULL
    assert not bench.read("LOADED") & 4
    assert (bench.read("LIST_NLISTS"), bench.read("LIST_NPAIRS")) == (nlists, npairs)
    bench.clear_stop()
    bench.run([build.run_built_descriptor()])
    assert bench.read("ERR_CAUSE") == model.CAUSE_NOT_LOADED
    bench.clear_stop()

    # reset clears it
    bench.run([build.build_descriptor(listed, capacity, cells, excl, excl=True)])
    assert bench.read("LOADED") & 4
    bench.model.reset()
    assert bench.read("LOADED") == 0 and bench.read("LIST_NLISTS") == 0


def test_build_stops_in_memory():
    """After a stop memory holds the lists before the failing point and nothing past them."""
    bench, buffers, cells, excl = loaded_bench()
    capacity = 4000
    listed = bench.alloc.alloc(2 * capacity + 256)
    fill = bytes([0xA5]) * (2 * capacity + 256)
    bench.memory.write(listed, fill)
    bench.run([build.build_descriptor(listed, capacity, cells, excl, excl=True)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_LIST_FULL
    result = bench.model.builds[-1].result
    size = 2 * len(result.words)
    assert 2 * capacity - 2 * 260 < size <= 2 * capacity
    assert bench.memory.read(listed, size) == result.data()
    assert bench.memory.read(listed + size, len(fill) - size) == fill[size:]
    bench.clear_stop()

    # a row read error at a middle atom
    _, layout, _, _, _ = reduced_step()
    atom = layout.home_count // 2
    bench.model.read_errors.append((excl + 64 * atom, excl + 64 * atom + 1))
    bench.run([build.build_descriptor(listed, 1 << 20, cells, excl, excl=True)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_READ
    assert bench.model.builds[-1].result.stop == ("row", atom)
    assert max(i for i, _, _ in bench.model.builds[-1].result.lists) < atom
    bench.model.read_errors.clear()
    bench.clear_stop()

    # a cell table beat
    bench.model.read_errors.append((cells + 64, cells + 128))
    bench.run([build.build_descriptor(listed, 1 << 20, cells)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_READ
    assert bench.model.builds[-1].result.stop == ("cell", 16)
    bench.model.read_errors.clear()
    bench.clear_stop()

    # a write error
    bench.model.write_errors.append((listed + 640, listed + 641))
    bench.run([build.build_descriptor(listed, 1 << 20, cells)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_WRITE
    assert bench.model.builds[-1].result.write_error_beat == 10


def test_list_registers():
    bench = Bench()
    for name, reset, mask in (("GRID_SIZE", 0x00010101, 0x007F7F7F), ("GRID_CTRL", 1, 0x00000703),
                              ("HOME_LO", 0, 0x003F3F3F), ("HOME_HI", 0, 0x003F3F3F),
                              ("LIST_CUTOFF2", 0x00A3D70A, 0xFFFFFFFF)):
        assert bench.read(name) == reset
        bench.write(name, 0xFFFFFFFF)
        assert bench.read(name) == mask
    for name in ("LIST_NLISTS", "LIST_NPAIRS"):
        assert bench.read(name) == 0
        bench.model.write(model.OFFSET[name], 5)
        assert bench.read(name) == 0
    assert model.CAUSE_LIST_FULL == 11 and model.CAUSE_NAMES[11] == "LIST_FULL"
