# =============================================================================
# test_triclinic.py : skewed box geometry and test inputs
# =============================================================================

import hashlib
import math
import random
from functools import lru_cache

import numpy as np
import pytest

from vmd_model import image, model, numeric, reference, scenario
from vmd_model import system as water

MASK32 = (1 << 32) - 1
HALF = 1 << 31
SHAPES = ("dodecahedron", "octahedron")

# Largest error of the pair vector against the exact one, in 2^-24 nm. Each
# product truncates by less than half a unit and the final step by at most
# half a unit, and x has three products, y two and z one.
VECTOR_ERROR = (2.0, 1.5, 1.0)


# -----------------------------------------------------------------------------
# Random boxes and pairs
# -----------------------------------------------------------------------------
def random_box(rng, low=1, high=MASK32, at_limit=0.3, even_share=0.0):
    """Registers within the skew limits, odd diagonals favoured, some skews at the limit.

    With even_share, that share of boxes has diagonals within 10% of each other,
    where the skews reach furthest.
    """
    if rng.random() < even_share:
        length = rng.randint(low, int(high / 1.1))
        box = tuple(int(length * rng.uniform(1.0, 1.1)) | 1 for _ in range(3))
    else:
        box = tuple(rng.randint(low, high) | (1 if rng.random() < 0.6 else 0) for _ in range(3))
    ax, by, _ = box
    tilt = []
    for limit in (ax // 2, ax // 2, by // 2):
        if rng.random() < at_limit:
            tilt.append(rng.choice([-limit, limit]))
        else:
            tilt.append(rng.randint(-limit, limit))
    return box, tuple(tilt)


def float_matrix(box, tilt):
    """Box matrix in 2^-24 nm."""
    return reference.box_matrix(box, tilt)


def signed_vector(pos_i, pos_j, box, tilt):
    """Pair vector of the block in 2^-24 nm: signed distances."""
    dist, signs, _ = numeric.geometry(pos_i, pos_j, box, tilt)
    return tuple(-d if s else d for d, s in zip(dist, signs))


def sigma_of(pos_i, pos_j):
    return reference.fraction_difference(np.array([pos_i]), np.array([pos_j]))[0]


def on_boundary(half_vector, box):
    """A component on the edge of the region |x| <= ax/2, |y| <= by/2, |z| <= cz/2."""
    return any(abs(v) == length for v, length in zip(half_vector, box))


def close_to(vector, expected):
    return all(abs(v - e) < bound for v, e, bound in zip(vector, expected, VECTOR_ERROR))


def short_vectors(rng, count, cutoff, inner=0.0):
    """Random vectors with lengths from inner x cutoff up to cutoff."""
    vectors = []
    for _ in range(count):
        direction = np.array([rng.gauss(0.0, 1.0) for _ in range(3)])
        vectors.append(direction / np.linalg.norm(direction) * cutoff * rng.uniform(inner, 1.0))
    return vectors


def pairs_inside(rng, box, tilt, count, cutoff, inner=0.0):
    """Fraction pairs whose exact nearest image is shorter than cutoff (2^-24 nm)."""
    matrix = float_matrix(box, tilt)
    inverse = np.linalg.inv(matrix)
    pairs = []
    while len(pairs) < count:
        t = short_vectors(rng, 1, cutoff, inner)[0] @ inverse
        pos_j = [rng.randrange(1 << 32) for _ in range(3)]
        pos_i = [(pos_j[k] + int(round(t[k] * 2.0 ** 32))) & MASK32 for k in range(3)]
        exact = reference.nearest_image(sigma_of(pos_i, pos_j)[None, :], matrix)[0]
        if np.dot(exact, exact) < cutoff * cutoff:
            pairs.append((pos_i, pos_j))
    return pairs


def max_cutoff2(box):
    """Largest CUTOFF2 that keeps a pair half a diagonal apart outside the cutoff."""
    return min(((length >> 1) ** 2) >> 24 for length in box)


# -----------------------------------------------------------------------------
# Reduction to the orthorhombic arithmetic
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("seed", range(3))
def test_orthorhombic_reduction(seed):
    rng = random.Random(seed)
    for _ in range(4000):
        box = tuple(rng.choice([rng.randrange(1 << 32), MASK32, rng.randrange(1 << 26)]) for _ in range(3))
        a = [rng.randrange(1 << 32) for _ in range(3)]
        b = [rng.choice([rng.randrange(1 << 32), (a[k] + HALF) & MASK32, (a[k] + HALF + 1) & MASK32])
             for k in range(3)]
        dist, signs, r2 = numeric.geometry(a, b, box)
        expected = []
        for axis in range(3):
            u = (a[axis] - b[axis]) & MASK32
            sign = u >> 31
            magnitude = (1 << 32) - u if sign else u
            expected.append((magnitude * box[axis]) >> 32)
            assert signs[axis] == sign
        assert list(dist) == expected
        if max(expected) < numeric.DIST_LIMIT:
            assert r2 == min(sum((d * d) >> 24 for d in expected), numeric.R2_MAX)
        else:
            assert r2 == numeric.R2_MAX


# -----------------------------------------------------------------------------
# Vector path against the scalar definition
# -----------------------------------------------------------------------------
def random_fractions(rng, count, half_share=0.2):
    """Pairs of fraction triples, some with an axis on the half-box plane."""
    pos_i = []
    pos_j = []
    for _ in range(count):
        a = [rng.randrange(1 << 32) for _ in range(3)]
        b = [rng.randrange(1 << 32) for _ in range(3)]
        for axis in range(3):
            if rng.random() < half_share:
                b[axis] = (a[axis] + HALF) & MASK32
        pos_i.append(a)
        pos_j.append(b)
    return np.array(pos_i, dtype=np.int64), np.array(pos_j, dtype=np.int64)


@pytest.mark.parametrize("seed", range(3))
def test_batch_geometry_matches_scalar(seed):
    rng = random.Random(50 + seed)
    pos_i, pos_j = random_fractions(rng, 600)
    for trial in range(20):
        if trial % 2:
            box = tuple(rng.randrange(1 << 32) for _ in range(3))
            tilt = tuple(rng.randrange(-(1 << 31), 1 << 31) for _ in range(3))
        else:
            box, tilt = random_box(rng)
        dist, signs = model.batch_geometry(pos_i, pos_j, box, tilt)
        for k in range(len(pos_i)):
            scalar_dist, scalar_signs, _ = numeric.geometry(pos_i[k].tolist(), pos_j[k].tolist(), box, tilt)
            assert tuple(dist[k].tolist()) == scalar_dist
            assert tuple(signs[k].tolist()) == scalar_signs


# -----------------------------------------------------------------------------
# Listing order
# -----------------------------------------------------------------------------
def half_plane_pairs(rng, box, tilt, count):
    """Pairs on the plane sigma_x = -1/2 or sigma_y = -1/2 that the skew can bring close."""
    bx, _, cy = tilt
    pairs = []
    for _ in range(count):
        pos_j = [rng.randrange(1 << 32) for _ in range(3)]
        delta = [0, 0, 0]
        if rng.random() < 0.5:
            # x = -ax/2 + sy bx is short when sy bx is near ax/4
            delta[0] = HALF
            delta[1] = int(math.copysign(rng.uniform(0.1, 0.3), bx or 1) * 2.0 ** 32)
            delta[2] = int(rng.uniform(-0.05, 0.05) * 2.0 ** 32)
        else:
            delta[1] = HALF
            delta[2] = int(math.copysign(rng.uniform(0.1, 0.3), cy or 1) * 2.0 ** 32)
            delta[0] = int(rng.uniform(-0.05, 0.05) * 2.0 ** 32)
        pos_i = [(p + d) & MASK32 for p, d in zip(pos_j, delta)]
        pairs.append((pos_i, pos_j))
    return pairs


def simple_tables():
    force = numeric.Cubic(1 << 20, 1 << 12, 0, 0, 0)
    energy = numeric.Cubic(1 << 18, 0, 0, 0, 0)
    return {slot: [numeric.Segment(force, energy)] * numeric.SEG_COUNT for slot in range(8)}


@pytest.mark.parametrize("seed", range(4))
def test_listing_order_negates(seed):
    """(j, i) gives the exactly negated vector away from the region's edge, and the edge is outside."""
    rng = random.Random(200 + seed)
    tables = simple_tables()
    entries = [(1 << 12, 1 << 12)]
    half_inside = 0
    for _ in range(25):
        box, tilt = random_box(rng, low=1 << 24, high=(1 << 29) - 1, at_limit=0.7, even_share=0.7)
        cutoff2 = max_cutoff2(box)
        run = numeric.RunRegisters(box, cutoff2, 0, 0x005F3015, True, True, 1, tilt=tilt)
        pos_i, pos_j = random_fractions(rng, 80, half_share=0.3)
        pairs = list(zip(pos_i.tolist(), pos_j.tolist())) + half_plane_pairs(rng, box, tilt, 80)
        pairs += pairs_inside(rng, box, tilt, 20, 0.5 * min(box))
        for a, b in pairs:
            forward, _ = numeric.pair_vector(a, b, box, tilt)
            backward, _ = numeric.pair_vector(b, a, box, tilt)
            if on_boundary(forward, box) or on_boundary(backward, box):
                assert numeric.geometry(a, b, box, tilt)[2] >= cutoff2
                assert numeric.geometry(b, a, box, tilt)[2] >= cutoff2
            else:
                assert backward == tuple(-v for v in forward), (box, tilt, a, b)

            atom_i = (*a, 0, 1 << 12)
            atom_j = (*b, 0, -(1 << 11))
            there = numeric.evaluate_pair(atom_i, atom_j, numeric.CLASS_NORMAL, run, tables, entries)
            back = numeric.evaluate_pair(atom_j, atom_i, numeric.CLASS_NORMAL, run, tables, entries)
            assert there.inside == back.inside
            assert there.force == tuple(-f for f in back.force)
            assert there.energy == back.energy and there.virial == back.virial
            on_half = any((a[k] - b[k]) & MASK32 == HALF for k in range(3))
            half_inside += on_half and there.inside and any(there.force)
    assert half_inside > 50


def test_ties_keep_the_image():
    """Both comparisons are strict, so a vector on the edge of the region is not shifted."""
    box = (1 << 25, 1 << 24, 1 << 24)

    # y0 = +by from the c term: kept at +by/2
    tilt = (1 << 23, 0, 1 << 23)
    pos = ((1 << 30) + 128, (1 << 30) + 128, HALF - 1)
    half, _ = numeric.pair_vector((0, pos[1], pos[2]), (0, 0, 0), box, tilt)
    assert half[1] == box[1]
    assert signed_vector((0, pos[1], pos[2]), (0, 0, 0), box, tilt)[1] == box[1] // 2

    # y0 = -by on the half plane: kept at -by/2, x keeps its b term
    half, _ = numeric.pair_vector((0, HALF, 0), (0, 0, 0), box, tilt)
    assert half == (-(1 << 23), -box[1], 0)

    # x1 = -ax on the half plane: kept at -ax/2
    half, _ = numeric.pair_vector((HALF, 0, 0), (0, 0, 0), box, tilt)
    assert half == (-box[0], 0, 0)

    # y0 = -by with a negative bx: x takes +|bx| and no shift
    tilt = (-(1 << 24), 0, 0)
    half, _ = numeric.pair_vector((HALF, HALF, 0), (0, 0, 0), box, tilt)
    assert half == (-box[0] + (1 << 24), -box[1], 0)

    # x1 = +ax after a shift along b: kept at +ax/2
    tilt = (-(1 << 24), 0, 1 << 23)
    half, _ = numeric.pair_vector((3 << 28, 3 << 29, 3 << 29), (0, 0, 0), box, tilt)
    assert half == (box[0], -(7 << 21), 3 << 22)


def test_design_review_half_plane_case():
    """ax = 3 nm + 1 LSB, bx = 1.5 nm, u_x = 2^31 and sy = 0.2 in both listing orders."""
    box = (50331649, 50331648, 50331648)
    tilt = (25165824, 0, 0)
    pos_i = (HALF, int(0.2 * 2 ** 32), 0)
    pos_j = (0, 0, 0)
    forward = signed_vector(pos_i, pos_j, box, tilt)
    backward = signed_vector(pos_j, pos_i, box, tilt)
    assert forward[0] == -20132660
    assert backward == tuple(-v for v in forward)

    # -1.2 nm and 0.6 nm from the exact image
    exact = reference.nearest_image(sigma_of(pos_i, pos_j)[None, :], float_matrix(box, tilt))[0]
    assert close_to(forward, exact)
    r = math.sqrt(sum(v * v for v in forward)) * 2.0 ** -24
    assert abs(r - 1.342) < 1e-3 and 2.0 * r < min(box) * 2.0 ** -24


# -----------------------------------------------------------------------------
# Nearest image
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("seed", range(3))
def test_vector_is_nearest_image(seed):
    """Inside a cutoff below half the shortest diagonal, the vector is the 27-image nearest."""
    rng = random.Random(300 + seed)
    shifts = {}
    for trial in range(40):
        box, tilt = random_box(rng, low=1 << 20, at_limit=0.7, even_share=0.7)
        matrix = float_matrix(box, tilt)
        cutoff = 0.4999 * min(box)
        t = np.array(short_vectors(rng, 4000, cutoff, inner=0.8)) @ np.linalg.inv(matrix)
        pos_j = np.array([[rng.randrange(1 << 32) for _ in range(3)] for _ in range(len(t))], dtype=np.int64)
        pos_i = (pos_j + np.rint(t * 2.0 ** 32).astype(np.int64)) & MASK32
        sigma = reference.fraction_difference(pos_i, pos_j)
        exact = reference.nearest_image(sigma, matrix)
        keep = np.einsum("ij,ij->i", exact, exact) < cutoff * cutoff
        pos_i, pos_j, sigma, exact = pos_i[keep], pos_j[keep], sigma[keep], exact[keep]

        dist, signs = model.batch_geometry(pos_i, pos_j, box, tilt)
        got = np.where(signs == 1, -dist, dist)
        assert np.all(np.abs(got - exact) < np.array(VECTOR_ERROR)), (box, tilt)
        for k in range(0, len(got), 200):
            assert signed_vector(pos_i[k].tolist(), pos_j[k].tolist(), box, tilt) == tuple(got[k].tolist())

        # which images the arithmetic had to reach
        base = sigma @ matrix
        along_b = np.rint((exact[:, 1] - base[:, 1]) / box[1])
        along_a = np.rint((exact[:, 0] - base[:, 0] - along_b * tilt[0]) / box[0])
        for key in zip(along_a.astype(int).tolist(), along_b.astype(int).tolist()):
            shifts[key] = shifts.get(key, 0) + 1
    assert all(shifts.get(key, 0) > 100 for key in ((-1, 0), (1, 0), (0, -1), (0, 1))), shifts
    assert sum(count for (a, b), count in shifts.items() if a and b) > 5, shifts


def wide_nearest(sigma, matrix):
    """Shortest of 125 images, shifts of up to two box vectors."""
    wide = np.array([(a, b, c) for a in range(-2, 3) for b in range(-2, 3) for c in range(-2, 3)],
                    dtype=np.float64)
    candidates = (sigma @ matrix)[:, None, :] + (wide @ matrix)[None, :, :]
    return np.min(np.einsum("nik,nik->ni", candidates, candidates), axis=1)


def test_27_images_hold_the_nearest():
    """Inside half the shortest diagonal a search of 125 images finds nothing shorter."""
    rng = random.Random(400)
    for _ in range(60):
        box, tilt = random_box(rng, at_limit=0.6, even_share=0.5)
        matrix = float_matrix(box, tilt)
        r = np.array(short_vectors(rng, 200, 0.5 * min(box)))
        sigma = r @ np.linalg.inv(matrix)
        sigma -= np.floor(sigma + 0.5)
        near = reference.nearest_image(sigma, matrix)
        assert np.all(np.einsum("ij,ij->i", near, near) <= wide_nearest(sigma, matrix) * (1 + 1e-12))

    # every pair of the two shapes, near or far
    for shape in SHAPES:
        box, _, _ = skewed_step(shape)
        pos_i, pos_j = random_fractions(rng, 5000, half_share=0.1)
        sigma = reference.fraction_difference(pos_i, pos_j)
        near = reference.nearest_image(sigma, box.box_matrix_nm)
        best = wide_nearest(sigma, box.box_matrix_nm)
        assert np.all(np.einsum("ij,ij->i", near, near) <= best * (1 + 1e-12))


def region_images(pos_i, pos_j, box, tilt):
    """Float images inside the region |x| <= ax/2, |y| <= by/2, |z| <= cz/2, edges included."""
    matrix = float_matrix(box, tilt)
    base = sigma_of(pos_i, pos_j) @ matrix
    found = []
    for shift in reference.IMAGE_SHIFTS:
        image = base + shift @ matrix
        if all(abs(image[k]) <= box[k] / 2.0 + VECTOR_ERROR[k] for k in range(3)):
            found.append(image)
    return found


def test_maximum_registers_do_not_wrap():
    """Diagonals at 2^32 - 1, skews at their limits and sigma near +-1/2 on every axis."""
    top = MASK32
    skew = top // 2
    fractions = (HALF - 1, HALF, HALF + 1, 0, 1, MASK32)
    for tilt in [(sx * skew, sy * skew, sz * skew) for sx in (-1, 1) for sy in (-1, 1) for sz in (-1, 1)]:
        box = (top, top, top)
        pos_i = []
        pos_j = []
        for ux in fractions:
            for uy in fractions:
                for uz in fractions:
                    a = (ux, uy, uz)
                    pos_i.append(a)
                    pos_j.append((0, 0, 0))
                    got = signed_vector(a, (0, 0, 0), box, tilt)
                    images = region_images(a, (0, 0, 0), box, tilt)
                    assert images and any(close_to(got, image) for image in images), (tilt, a, got)
                    forward, _ = numeric.pair_vector(a, (0, 0, 0), box, tilt)
                    backward, _ = numeric.pair_vector((0, 0, 0), a, box, tilt)
                    if not (on_boundary(forward, box) or on_boundary(backward, box)):
                        assert backward == tuple(-v for v in forward)
        dist, signs = model.batch_geometry(np.array(pos_i), np.array(pos_j), box, tilt)
        for k in range(len(pos_i)):
            assert (tuple(dist[k].tolist()), tuple(signs[k].tolist())) == numeric.geometry(
                pos_i[k], pos_j[k], box, tilt)[:2]

    # the case of the design review, where x0 would wrap in 32 bits: one
    # shift along b and none along a
    s = (HALF - 1) / 2.0 ** 32
    got = signed_vector((HALF - 1,) * 3, (0, 0, 0), (top,) * 3, (skew,) * 3)
    assert close_to(got, (s * (top + skew) + (s - 1) * skew, s * skew + (s - 1) * top, s * top))


# -----------------------------------------------------------------------------
# Water boxes in skewed shapes
# -----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def skewed_step(shape):
    return scenario.water_step(scenario.SKEWED_REDUCED_ATOMS, 1, shape=shape)


@pytest.mark.parametrize("shape", SHAPES)
def test_shape_registers(shape):
    box, _, _ = skewed_step(shape)
    ax, by, cz = box.box_reg
    bx, cx, cy = box.tilt_reg
    assert 2 * abs(bx) <= ax and 2 * abs(cx) <= ax and 2 * abs(cy) <= by
    assert max_cutoff2(box.box_reg) >= scenario.DEFAULT_CUTOFF2
    assert 2 * 0.8 < min(box.box_reg) * 2.0 ** -24
    volume = ax * by * cz * 2.0 ** -72
    assert abs(volume * water.ATOM_DENSITY / box.count - 1.0) < 1e-3

    # both shapes have three box vectors of equal length
    rows = box.box_matrix_nm
    lengths = np.linalg.norm(rows, axis=1)
    assert np.max(np.abs(lengths / lengths[0] - 1.0)) < 1e-6
    cosines = [float(np.dot(rows[p], rows[q]) / (lengths[p] * lengths[q])) for p, q in ((0, 1), (0, 2), (1, 2))]
    expected = {"dodecahedron": (0.0, 0.5, 0.5), "octahedron": (1.0 / 3.0, -1.0 / 3.0, 1.0 / 3.0)}[shape]
    assert np.allclose(cosines, expected, atol=1e-6)

    # the skews that are exactly half a diagonal stay exact
    if shape == "dodecahedron":
        assert 2 * cx == ax and 2 * cy == by and bx == 0
    else:
        assert 2 * cy == by and bx == -cx


def test_too_small_skewed_box_is_refused():
    with pytest.raises(ValueError):
        scenario.water_step(scenario.SKEWED_REDUCED_ATOMS - 1, 1, shape="dodecahedron")


@pytest.mark.parametrize("shape", SHAPES)
def test_skewed_box_contents(shape):
    box, nlist, _ = skewed_step(shape)
    ortho = water.water_box(scenario.SKEWED_REDUCED_ATOMS, seed=1)
    assert box.count == ortho.count and box.ntypes == ortho.ntypes
    assert np.array_equal(np.sort(box.types), np.sort(ortho.types))
    assert int(np.sum(box.charges)) == int(np.sum(ortho.charges))
    assert len(box.excluded) == len(ortho.excluded) and len(box.scaled14) == len(ortho.scaled14)

    # molecules survive the skewed wrap
    waters = [m for m in box.molecules if len(m) == 3]
    oxygen = np.array([m[0] for m in waters])
    for hydrogen in (1, 2):
        bond = reference.pair_vectors(box, oxygen, np.array([m[hydrogen] for m in waters]))
        assert np.allclose(np.linalg.norm(bond, axis=1), water.WATER_OH, atol=1e-5)

    # closest approach of two atoms in different molecules
    i, j, c = nlist.flatten()
    other = c == numeric.CLASS_NORMAL
    r = np.linalg.norm(reference.pair_vectors(box, i[other], j[other]), axis=1)
    assert np.min(r) > 0.1
    assert 95 < nlist.npairs / box.count < 115


@pytest.mark.parametrize("shape", SHAPES)
def test_half_list_matches_brute_force(shape):
    box, nlist, _ = skewed_step(shape)

    # every pair by the nearest of 27 images
    every_i, every_j = np.triu_indices(box.count, k=1)
    rvec = reference.pair_vectors(box, every_i, every_j)
    r2 = np.einsum("ij,ij->i", rvec, rvec)

    # the shorter ranges cut the box into more cells than the neighbourhood spans
    found = {}
    for cutoff in (0.8, 0.45, 0.3):
        close = r2 < cutoff * cutoff
        found[cutoff] = set(zip(every_i[close].tolist(), every_j[close].tolist()))
        cells_i, cells_j = water.find_pairs(box, cutoff)
        assert sorted(zip(cells_i.tolist(), cells_j.tolist())) == sorted(found[cutoff])

    listed = {(a, b) for a, b, _ in nlist.pair_key_set()}
    assert found[0.8] <= listed
    assert listed - found[0.8] <= box.excluded | box.scaled14


def test_orthorhombic_box_unchanged():
    """The cubic water box is the one of release 1.0, atom for atom."""
    expected = {
        (768, 11): "ee8509fb84f9b5adecec71253d55b0243acbdec01c27dd3f0597ede96253f957",
    }
    for (atoms, seed), digest in expected.items():
        box = water.water_box(atoms, seed=seed)
        assert box.tilt_reg == (0, 0, 0) and box.box_reg == (33100938,) * 3
        h = hashlib.sha256()
        for values in (box.frac.astype("<u4"), box.types.astype("<i8"), box.charges.astype("<i8")):
            h.update(np.ascontiguousarray(values).tobytes())
        assert h.hexdigest() == digest


# -----------------------------------------------------------------------------
# Block model on skewed water boxes
# -----------------------------------------------------------------------------
class SkewedBench:
    def __init__(self):
        self.memory = image.MemoryImage()
        self.alloc = image.Allocator()
        self.model = model.VmdModel(self.memory)
        self.ring = scenario.Ring(self.memory, self.alloc.alloc(64 * 32), 64)
        self.write("RING_BASE_LO", self.ring.base & MASK32)
        self.write("RING_BASE_HI", self.ring.base >> 32)
        self.write("RING_SIZE", 64)

    def write(self, name, value):
        assert self.model.write(model.OFFSET[name], value) == "OKAY"

    def step(self, box, table_set, lists):
        buffers = scenario.write_step_inputs(self.memory, self.alloc, box, table_set, lists)
        for name, value in scenario.box_register_writes(box):
            self.write(name, value)
        tail, _ = self.ring.put(scenario.step_descriptors(buffers, box.count, box.ntypes))
        self.write("RING_TAIL", tail)
        assert self.model.err_cause == 0
        return self.model.stores[-1]


@pytest.mark.parametrize("shape", SHAPES)
def test_skewed_step_accuracy_and_order(shape):
    box, nlist, table_set = skewed_step(shape)
    bench = SkewedBench()
    store = bench.step(box, table_set, [nlist])
    assert bench.model.runs[-1].registers.tilt == box.tilt_reg
    assert not store.overflow.any()
    assert store.forces.sum(axis=0).tolist() == [0, 0, 0]

    i, j, c = nlist.flatten()
    ref = reference.evaluate(box, i, j, c, reference.Physics(beta=table_set.kernels.beta), scenario.DEFAULT_CUTOFF2)
    rms = reference.force_rms_error(store.forces * 2.0 ** -20, ref.forces)
    energy_error = abs(store.energy * 2.0 ** -32 - ref.energy) / abs(ref.energy)
    virial_error = np.max(np.abs(np.array(store.virial) * 2.0 ** -32 - ref.virial)) / np.max(np.abs(ref.virial))
    assert rms < 1e-4 and energy_error < 1e-5 and virial_error < 1e-4
    assert bench.model.runs[-1].inside == ref.pairs_inside

    swapped = SkewedBench().step(box, table_set, [water.group_pairs(j, i, c)])
    assert np.array_equal(swapped.forces, store.forces)
    assert swapped.energy == store.energy and swapped.virial == store.virial


def test_off_diagonal_registers():
    block = model.VmdModel(memory=None)
    assert (model.OFFSET["BOX_BX"], model.OFFSET["BOX_CX"], model.OFFSET["BOX_CY"]) == (0x0B0, 0x0B4, 0x0B8)
    for name in ("BOX_BX", "BOX_CX", "BOX_CY"):
        offset = model.OFFSET[name]
        assert block.read(offset)[0] == 0
        assert block.write(offset, 0xFFFFFFFF) == "OKAY"
        assert block.read(offset)[0] == 0xFFFFFFFF
        block.write(offset, 0x12345678, strobe=0xA)
        assert block.read(offset)[0] == 0x12FF56FF

    block.write(model.OFFSET["BOX_BX"], 0x80000000)
    block.write(model.OFFSET["BOX_CX"], 0x7FFFFFFF)
    block.write(model.OFFSET["BOX_CY"], 0xFFFFFFFE)

    class Descriptor:
        energy = True
        virial = False
        groups = False
    assert block.run_registers(Descriptor()).tilt == (-(1 << 31), (1 << 31) - 1, -2)
    block.reset()
    assert block.run_registers(Descriptor()).tilt == (0, 0, 0)
