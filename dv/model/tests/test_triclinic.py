# =============================================================================
# test_triclinic.py : skewed box geometry and test inputs
# =============================================================================

import random

import numpy as np
import pytest

from vmd_model import model, numeric

MASK32 = (1 << 32) - 1
HALF = 1 << 31


# -----------------------------------------------------------------------------
# Random boxes and pairs
# -----------------------------------------------------------------------------
def random_box(rng, limit=MASK32):
    """Diagonal and off-diagonals within the skew limits, odd values favoured."""
    box = tuple(rng.randrange(1, limit + 1) | (1 if rng.random() < 0.5 else 0) for _ in range(3))
    ax, by, _ = box
    bx = rng.randint(-(ax // 2), ax // 2)
    cx = rng.randint(-(ax // 2), ax // 2)
    cy = rng.randint(-(by // 2), by // 2)
    return box, (bx, cx, cy)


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
# Registers
# -----------------------------------------------------------------------------
def test_off_diagonal_registers():
    block = model.VmdModel(memory=None)
    for name in ("BOX_BX", "BOX_CX", "BOX_CY"):
        offset = model.OFFSET[name]
        assert block.read(offset)[:1] == (0,)
        assert block.write(offset, 0xFFFFFFFF) == "OKAY"
        assert block.read(offset)[0] == 0xFFFFFFFF
        block.write(offset, 0x12345678, strobe=0xA)
        assert block.read(offset)[0] == 0x12FF56FF
    assert (model.OFFSET["BOX_BX"], model.OFFSET["BOX_CX"], model.OFFSET["BOX_CY"]) == (0x0B0, 0x0B4, 0x0B8)

    block.write(model.OFFSET["BOX_BX"], 0x80000000)
    block.write(model.OFFSET["BOX_CX"], 0x7FFFFFFF)
    block.write(model.OFFSET["BOX_CY"], 0xFFFFFFFE)

    class Desc:
        energy = True
        virial = False
    run = block.run_registers(Desc())
    assert run.tilt == (-(1 << 31), (1 << 31) - 1, -2)
    block.reset()
    assert block.run_registers(Desc()).tilt == (0, 0, 0)
