# =============================================================================
# reference.py : float64 pair forces, energy and virial
# =============================================================================

import math
from dataclasses import dataclass

import numpy as np
from scipy.special import erf, erfc

from . import numeric

# Lane of each slot and the physics it stands for, written out again here
# rather than taken from the table generator, so that the two can disagree.
SLOT_LANE = (0, 1, 2, 2, 0, 1, 2, 2)


@dataclass
class Physics:
    beta: float                     # nm^-1
    coulomb: float = 138.935458     # kJ mol^-1 nm e^-2
    fudge_lj: float = 0.5
    fudge_qq: float = 0.8333


def slot_energy_and_scalar(physics, slot, r):
    """U(r) and -(1/r) dU/dr per unit coefficient."""
    b = physics.beta
    kc = physics.coulomb
    inv = 1.0 / r
    if slot in (0, 4):
        scale = 1.0 if slot == 0 else physics.fudge_lj
        u = -scale * inv ** 6
        return u, 6.0 * u * inv * inv
    if slot in (1, 5):
        scale = 1.0 if slot == 1 else physics.fudge_lj
        u = scale * inv ** 12
        return u, 12.0 * u * inv * inv
    gauss = 2.0 * b / math.sqrt(math.pi) * np.exp(-(b * r) ** 2)
    if slot == 2:
        u = kc * erfc(b * r) * inv
        return u, (u + kc * gauss) * inv * inv
    if slot == 3:
        u = -kc * erf(b * r) * inv
        return u, (u + kc * gauss) * inv * inv
    if slot == 6:
        u = kc * (physics.fudge_qq - erf(b * r)) * inv
        return u, (u + kc * gauss) * inv * inv
    if slot == 7:
        u = kc * inv
        return u, u * inv * inv
    raise ValueError(slot)


# -----------------------------------------------------------------------------
# Nearest image
# -----------------------------------------------------------------------------
POSITION_SCALE = 2.0 ** 32

# the unshifted image comes first, so a tie keeps it (argmin takes the first)
IMAGE_SHIFTS = np.array(
    [(0, 0, 0)] + [(na, nb, nc) for na in (-1, 0, 1) for nb in (-1, 0, 1) for nc in (-1, 0, 1)
                   if (na, nb, nc) != (0, 0, 0)],
    dtype=np.float64)


def box_matrix(box, tilt=(0, 0, 0)):
    """Rows a, b and c of the lower-triangular box, in the unit of the arguments."""
    ax, by, cz = (float(v) for v in box)
    bx, cx, cy = (float(v) for v in tilt)
    return np.array([[ax, 0.0, 0.0], [bx, by, 0.0], [cx, cy, cz]])


def fraction_difference(frac_i, frac_j):
    """frac_i - frac_j modulo 2^32 as a signed fraction in [-1/2, 1/2)."""
    diff = (np.asarray(frac_i, dtype=np.int64) - np.asarray(frac_j, dtype=np.int64)) % (1 << 32)
    return np.where(diff >= (1 << 31), diff - (1 << 32), diff).astype(np.float64) / POSITION_SCALE


def nearest_image(sigma, matrix, chunk=1 << 16):
    """Shortest of the 27 images of the fraction differences sigma @ matrix."""
    base = sigma @ matrix
    images = IMAGE_SHIFTS @ matrix
    best = np.empty_like(base)
    for start in range(0, len(base), chunk):
        candidates = base[start:start + chunk, None, :] + images[None, :, :]
        r2 = np.einsum("nik,nik->ni", candidates, candidates)
        pick = np.argmin(r2, axis=1)
        best[start:start + chunk] = candidates[np.arange(len(pick)), pick]
    return best


def pair_vectors(system, pair_i, pair_j):
    """Cartesian nearest-image vectors r_i - r_j (nm) of listed pairs."""
    sigma = fraction_difference(system.frac[pair_i], system.frac[pair_j])
    return nearest_image(sigma, system.box_matrix_nm)


# -----------------------------------------------------------------------------
# Pair sums
# -----------------------------------------------------------------------------
@dataclass
class ReferenceResult:
    forces: np.ndarray      # (N, 3) kJ mol^-1 nm^-1
    energy: float           # kJ mol^-1
    virial: np.ndarray      # (6,) xx yy zz xy xz yz, kJ mol^-1
    pairs_inside: int
    group_energy: np.ndarray = None     # (10, 2) Lennard-Jones and Coulomb sum of each group pair, kJ mol^-1
    group_magnitude: np.ndarray = None  # (10, 2) sums of the magnitudes of the same pair energies


def evaluate(system, pair_i, pair_j, pair_class, physics, cutoff2, floor2=0, class_map=0x005F3015,
             clamp=True):
    """Float64 sums over listed pairs from the dequantized system.

    cutoff2 and floor2 are the register values (2^-24 nm^2). With clamp set,
    a pair closer than the table floor takes the kernel at the floor, as the
    block does, while its direction and length stay exact.
    """
    pair_i = np.asarray(pair_i, dtype=np.int64)
    pair_j = np.asarray(pair_j, dtype=np.int64)
    pair_class = np.asarray(pair_class, dtype=np.int64)
    rvec = pair_vectors(system, pair_i, pair_j)
    r2 = np.sum(rvec * rvec, axis=1)

    area = 2.0 ** -24
    inside = r2 < cutoff2 * area
    floor = max(floor2, 1 << (int(cutoff2 - 1).bit_length() - 8)) * area
    r_kernel = np.sqrt(np.maximum(r2, floor) if clamp else r2)

    types = system.types
    ti, tj = types[pair_i], types[pair_j]
    c6 = system.c6_nm()[ti, tj]
    c12 = system.c12_nm()[ti, tj]
    big = np.maximum(ti, tj) >= system.ntypes
    c6 = np.where(big, 0.0, c6)
    c12 = np.where(big, 0.0, c12)
    q = system.charges_e()
    coef = (c6, c12, q[pair_i] * q[pair_j])

    scalar = np.zeros(len(pair_i))
    energy = np.zeros(len(pair_i))
    coulomb = np.zeros(len(pair_i))
    for cls in (numeric.CLASS_NORMAL, numeric.CLASS_EXCLUDED, numeric.CLASS_SCALED14):
        rows = np.flatnonzero(inside & (pair_class == cls))
        if len(rows) == 0:
            continue
        for lane, slot in enumerate(numeric.lane_slots(class_map, cls)):
            if slot is None:
                continue
            assert SLOT_LANE[slot] == lane
            u, g = slot_energy_and_scalar(physics, slot, r_kernel[rows])
            scalar[rows] += coef[lane][rows] * g
            energy[rows] += coef[lane][rows] * u
            if lane == numeric.LANE_ELECTROSTATIC:
                coulomb[rows] += coef[lane][rows] * u
    lennard_jones = energy - coulomb

    force = scalar[:, None] * rvec
    forces = np.zeros((system.count, 3))
    np.add.at(forces, pair_i, force)
    np.add.at(forces, pair_j, -force)
    virial = np.array([np.sum(rvec[:, a] * force[:, b]) for a, b in numeric.VIRIAL_AXES])

    # group pair energies
    groups = system.group_array() if hasattr(system, "group_array") else np.zeros(system.count, dtype=np.int64)
    table = np.array([[numeric.group_pair(a, b) for b in range(numeric.GROUPS)] for a in range(numeric.GROUPS)])
    pair = table[groups[pair_i], groups[pair_j]]
    group_energy = np.zeros((numeric.GROUP_PAIRS, 2))
    group_magnitude = np.zeros((numeric.GROUP_PAIRS, 2))
    for term, values in enumerate((lennard_jones, coulomb)):
        np.add.at(group_energy[:, term], pair, values)
        np.add.at(group_magnitude[:, term], pair, np.abs(values))
    return ReferenceResult(forces, float(np.sum(energy)), virial, int(np.count_nonzero(inside)), group_energy,
                           group_magnitude)


def force_rms_error(forces, reference):
    """sqrt(mean |dF|^2) / sqrt(mean |F|^2) over atoms."""
    diff = np.sum((forces - reference) ** 2, axis=1)
    norm = np.sum(reference ** 2, axis=1)
    return math.sqrt(float(np.mean(diff)) / float(np.mean(norm)))
