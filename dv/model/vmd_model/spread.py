# =============================================================================
# spread.py : charge spreading weights, grid beats and float64 grid
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import image

OP_SPREAD_CHARGES = image.OP_SPREAD_CHARGES
TUSER_ABORT_BIT   = 27

# -----------------------------------------------------------------------------
# Grid register
# -----------------------------------------------------------------------------
K_BITS     = 10
K_MASK     = (1 << K_BITS) - 1
K_MIN      = 8
K_MAX      = 512
KX_LSB     = 0
KY_LSB     = 10
KZ_LSB     = 20
GRID_MASK  = (1 << 30) - 1
GRID_RESET = 0x02008020


def grid_fields(value):
    """(Kx, Ky, Kz) of a SPREAD_GRID value."""
    return tuple((value >> lsb) & K_MASK for lsb in (KX_LSB, KY_LSB, KZ_LSB))


def grid_value(kx, ky, kz):
    return ((kx & K_MASK) << KX_LSB) | ((ky & K_MASK) << KY_LSB) | ((kz & K_MASK) << KZ_LSB)


def grid_in_range(value):
    return all(K_MIN <= k <= K_MAX for k in grid_fields(value))


def grid_sizes(grid):
    """(Kx, Ky, Kz) from a register value or from the three sizes themselves."""
    if isinstance(grid, (int, np.integer)):
        return grid_fields(int(grid))
    return tuple(int(k) for k in grid)


# -----------------------------------------------------------------------------
# Weights of one axis
# -----------------------------------------------------------------------------
ORDER        = 4
FRAC_BITS    = 32
T_BITS       = 16
ONE          = 1 << T_BITS
HALF         = 1 << (T_BITS - 1)
CUBE_DIVISOR = 6 << 32
CUBE_ROUND   = 3 << 32


def middle_cube(s):
    """M(s) of the middle weights, six times 2^48 times M4(t + 1) at t = s / 2^16."""
    return (1 << 48) + 3 * s * (1 << 32) + 3 * s * s * (1 << 16) - 3 * s * s * s


def rounded_weight(value):
    """value / (6 x 2^32) rounded to the nearest integer."""
    return (value + CUBE_ROUND) // CUBE_DIVISOR


def weights(t):
    """The four 16-bit weights of spline argument t and the index R of the remainder."""
    a = ONE - t
    w0 = rounded_weight(a ** 3)
    w3 = rounded_weight(t ** 3)
    if t < HALF:
        w2 = rounded_weight(middle_cube(t))
        return [w0, ONE - w0 - w2 - w3, w2, w3], 1
    w1 = rounded_weight(middle_cube(a))
    return [w0, w1, ONE - w0 - w1 - w3, w3], 2


def axis(f, k):
    """(g, T, points, weights, R) of a 32-bit fraction on an axis of k points."""
    u = k * f
    g = u >> FRAC_BITS
    t = (u >> (FRAC_BITS - T_BITS)) & (ONE - 1)
    w, remainder = weights(t)
    points = [(g - 3 + n) % k for n in range(ORDER)]
    return g, t, points, w, remainder


# -----------------------------------------------------------------------------
# Contributions
# -----------------------------------------------------------------------------
def split(whole, axis_weights, remainder):
    """Truncated shares of whole for the explicit weights, the rest at the remainder."""
    shares = [(whole * w) >> T_BITS for w in axis_weights]
    shares[remainder] = whole - sum(share for n, share in enumerate(shares) if n != remainder)
    return shares


def atom_values(frac_xyz, q, grid):
    """The four beats of one atom as (values, px, py0, pz0), value (b, c) at 4b + c.

    grid is a SPREAD_GRID value or the tuple (Kx, Ky, Kz).
    """
    kx, ky, kz = grid_sizes(grid)
    _, _, px, wx, _ = axis(int(frac_xyz[0]), kx)
    _, _, py, wy, ry = axis(int(frac_xyz[1]), ky)
    _, _, pz, wz, rz = axis(int(frac_xyz[2]), kz)
    q = int(q)
    magnitude = abs(q)
    sign = -1 if q < 0 else 1
    beats = []
    for a in range(ORDER):
        values = []
        for cxy in split(magnitude * wx[a], wy, ry):
            values.extend(sign * cxyz for cxyz in split(cxy, wz, rz))
        beats.append((values, px[a], py[0], pz[0]))
    return beats


# -----------------------------------------------------------------------------
# Beats
# -----------------------------------------------------------------------------
VALUE_BITS      = 32
VALUE_MASK      = (1 << VALUE_BITS) - 1
VALUES_PER_BEAT = 16
BEAT_BYTES      = 64
INDEX_BITS      = 9
INDEX_MASK      = (1 << INDEX_BITS) - 1
TUSER_X_LSB     = 0
TUSER_Y_LSB     = 9
TUSER_Z_LSB     = 18


def pack_values(values):
    data = 0
    for n, value in enumerate(values):
        data |= (int(value) & VALUE_MASK) << (VALUE_BITS * n)
    return data


def unpack_values(data):
    values = []
    for n in range(VALUES_PER_BEAT):
        word = (data >> (VALUE_BITS * n)) & VALUE_MASK
        values.append(word - (1 << VALUE_BITS) if word >> (VALUE_BITS - 1) else word)
    return values


def pack_index(px, py0, pz0):
    return (px << TUSER_X_LSB) | (py0 << TUSER_Y_LSB) | (pz0 << TUSER_Z_LSB)


@dataclass(frozen=True)
class Beat:
    data: int      # 512 bits, value (b, c) at bits 32(4b + c)
    user: int      # 28 bits
    last: bool

    @classmethod
    def closing(cls):
        """Zero beat that ends a packet cut by an abort."""
        return cls(0, 1 << TUSER_ABORT_BIT, True)

    @property
    def abort(self):
        return bool((self.user >> TUSER_ABORT_BIT) & 1)

    @property
    def index(self):
        """(px, py0, pz0) of the beat's plane and first point."""
        return tuple((self.user >> lsb) & INDEX_MASK for lsb in (TUSER_X_LSB, TUSER_Y_LSB, TUSER_Z_LSB))

    def values(self):
        return unpack_values(self.data)

    def __str__(self):
        if self.abort:
            return "closing beat user=0x%07x last=%d" % (self.user, self.last)
        return "beat index=%s last=%d values=%s" % (self.index, self.last, self.values())


def spread_beats(frac, charges, first, count, grid_value):
    """Beats of a SPREAD_CHARGES of atoms first to first + count - 1, in order."""
    beats = []
    for atom in range(first, first + count):
        group = atom_values(frac[atom], charges[atom], grid_value)
        for a, (values, px, py0, pz0) in enumerate(group):
            last = atom == first + count - 1 and a == ORDER - 1
            beats.append(Beat(pack_values(values), pack_index(px, py0, pz0), last))
    return beats


def open_after(transferred, beats):
    """Whether a packet of these beats is open once the first `transferred` are taken."""
    return 0 < transferred < len(beats)


# -----------------------------------------------------------------------------
# Grids
# -----------------------------------------------------------------------------
def grid_sum(beats, grid_value):
    """Integer grid (Kx, Ky, Kz) of every value added at its point."""
    kx, ky, kz = grid_sizes(grid_value)
    grid = np.zeros((kx, ky, kz), dtype=np.int64)
    kept = [beat for beat in beats if not beat.abort]
    if not kept:
        return grid
    data = b"".join(beat.data.to_bytes(BEAT_BYTES, "little") for beat in kept)
    values = np.frombuffer(data, dtype="<i4").astype(np.int64).reshape(len(kept), ORDER, ORDER)
    index = np.array([beat.index for beat in kept], dtype=np.int64)
    offsets = np.arange(ORDER)
    ix = np.broadcast_to(index[:, 0, None, None], values.shape)
    iy = np.broadcast_to((index[:, 1, None] + offsets)[:, :, None] % ky, values.shape)
    iz = np.broadcast_to((index[:, 2, None] + offsets)[:, None, :] % kz, values.shape)
    np.add.at(grid, (ix.ravel(), iy.ravel(), iz.ravel()), values.ravel())
    return grid


def m4_weights(t):
    """Cubic B-spline weights M4(t + 3 - n), n from 0 to 3, of float arrays t in [0, 1)."""
    t2 = t * t
    t3 = t2 * t
    return np.stack([
        (1.0 - t) ** 3 / 6.0,
        (3.0 * t3 - 6.0 * t2 + 4.0) / 6.0,
        (-3.0 * t3 + 3.0 * t2 + 3.0 * t + 1.0) / 6.0,
        t3 / 6.0,
    ], axis=-1)


def float_grid(frac, charges, grid_value):
    """float64 spreading of every atom given, in the units of the integer grid (2^-28 e)."""
    sizes = grid_sizes(grid_value)
    frac = np.asarray(frac, dtype=np.float64).reshape(-1, 3)
    charges = np.asarray(charges, dtype=np.float64).reshape(-1)
    grid = np.zeros(sizes, dtype=np.float64)
    offsets = np.arange(ORDER) - 3
    points = []
    weights = []
    for axis_index, k in enumerate(sizes):
        u = frac[:, axis_index] * k / float(1 << FRAC_BITS)
        g = np.floor(u)
        weights.append(m4_weights(u - g))
        points.append((g.astype(np.int64)[:, None] + offsets) % k)
    scale = charges * float(ONE)
    values = (scale[:, None, None, None] * weights[0][:, :, None, None] * weights[1][:, None, :, None]
              * weights[2][:, None, None, :])
    ix = np.broadcast_to(points[0][:, :, None, None], values.shape)
    iy = np.broadcast_to(points[1][:, None, :, None], values.shape)
    iz = np.broadcast_to(points[2][:, None, None, :], values.shape)
    np.add.at(grid, (ix.ravel(), iy.ravel(), iz.ravel()), values.ravel())
    return grid


def relative_rms(grid, reference):
    """RMS of the difference over the RMS of the reference grid."""
    reference = np.asarray(reference, dtype=np.float64)
    difference = np.asarray(grid, dtype=np.float64) - reference
    return float(np.sqrt(np.mean(difference ** 2)) / np.sqrt(np.mean(reference ** 2)))
