# =============================================================================
# test_top_triclinic.py : skewed boxes at the top level
# =============================================================================

import itertools
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from cocotbext.axi.constants import AxiResp

import vmd_env
from vmd_model import image, model, numeric, scenario, tables
from vmd_model import system as water

NM         = 1 << 24
MASK32     = (1 << 32) - 1
HALF       = 1 << 31
CUTOFF_NM  = 0.8
RUNS_MASK  = 0x30
RUNS_SHIFT = 4
SHIFTS     = tuple(itertools.product((-1, 0, 1), repeat=2))
IMAGES     = np.array(list(itertools.product((-1, 0, 1), repeat=3)), dtype=np.float64)
WATER_O    = (water.TYPE_OW, water.charge_to_int(water.WATER_CHARGE_O))
WATER_H    = (water.TYPE_HW, water.charge_to_int(water.WATER_CHARGE_H))

# Pairs are taken inside or outside the cutoff only with this margin in nm^2,
# so that the fixed-point rounding can never move them across it.
R2_MARGIN = 1e-3


def odd(value):
    return int(value) | 1


def odd_half(value):
    """Largest odd value not above value / 2."""
    half = value // 2
    return half if half % 2 else half - 1


# -----------------------------------------------------------------------------
# Boxes
# -----------------------------------------------------------------------------
# Diagonals just above twice the 0.8 nm cutoff, so that pairs inside the cutoff
# reach across the skewed faces. Every value is odd except the exact limits.
BOX = (odd(1.62 * NM), odd(1.61 * NM), odd(1.605 * NM))
AX, BY, CZ = BOX
BOX_MAX = (MASK32,) * 3
TILT_MAX = (HALF - 1,) * 3

SKEWED_TILTS = {
    "positive": (odd(0.40 * AX), odd(0.30 * AX), odd(0.45 * BY)),
    "mixed":    (odd(0.48 * AX), odd(-0.48 * AX), odd(0.48 * BY)),
    "negative": (odd(-0.48 * AX), odd(-0.48 * AX), odd(-0.48 * BY)),
}
LIMIT_TILTS = {
    "limits +++": (AX // 2, AX // 2, BY // 2),
    "limits +-+": (AX // 2, -(AX // 2), BY // 2),
    "limits -+-": (-(AX // 2), AX // 2, -(BY // 2)),
    "limits ---": (-(AX // 2), -(AX // 2), -(BY // 2)),
}
PLANE_TILTS = {
    "plane positive": (odd_half(AX), odd(0.30 * AX), odd_half(BY)),
    "plane negative": (-odd_half(AX), odd(-0.45 * AX), -odd_half(BY)),
}


def box_matrix(box, tilt):
    """Rows a, b and c in nm."""
    ax, by, cz = box
    bx, cx, cy = tilt
    return np.array([[ax, 0, 0], [bx, by, 0], [cx, cy, cz]], dtype=np.float64) / NM


def nearest_r2(frac_i, frac_j, matrix):
    """Squared distance in nm^2 to the nearest of the 27 images, in float64."""
    diff = (np.asarray(frac_i, dtype=np.int64) - np.asarray(frac_j, dtype=np.int64)) & MASK32
    sigma = np.where(diff >= HALF, diff - (1 << 32), diff) / 2.0 ** 32
    vectors = (sigma[..., None, :] + IMAGES) @ matrix
    return np.min(np.sum(vectors * vectors, axis=-1), axis=-1)


def shift_kinds(frac_i, frac_j, box, tilt):
    """Direction of the b shift and of the a shift (-1, 0 or +1) of each pair listed as (i, j)."""
    ax, by, _ = box
    bx, cx, cy = tilt
    diff = (np.asarray(frac_i, dtype=np.int64) - np.asarray(frac_j, dtype=np.int64)) & MASK32
    sign = diff >> 31
    magnitude = np.where(sign == 1, (1 << 32) - diff, diff)

    def term(axis, register):
        value = (magnitude[:, axis] * abs(register)) >> 31
        return np.where((sign[:, axis] ^ int(register < 0)) == 1, -value, value)

    y0 = term(1, by) + term(2, cy)
    x0 = term(0, ax) + term(1, bx) + term(2, cx)
    b_shift = np.where(y0 > by, -1, np.where(y0 < -by, 1, 0))
    x1 = x0 + b_shift * 2 * bx
    a_shift = np.where(x1 > ax, -1, np.where(x1 < -ax, 1, 0))
    return b_shift, a_shift


# -----------------------------------------------------------------------------
# Pair sets
# -----------------------------------------------------------------------------
@dataclass
class PairSet:
    """Disjoint pairs (2k, 2k + 1) with their nearest-image r^2 and shifts."""

    box: tuple
    tilt: tuple
    frac: list
    r2_nm: list
    kinds: list
    labels: list

    @property
    def count(self):
        return len(self.frac) // 2

    def inside(self, cutoff2):
        limit = cutoff2 / NM
        return [r2 < limit - R2_MARGIN for r2 in self.r2_nm]

    def outside(self, cutoff2):
        limit = cutoff2 / NM
        return [r2 > limit + R2_MARGIN for r2 in self.r2_nm]


def pair_set(box, tilt, pairs, labels):
    frac = []
    for frac_i, frac_j in pairs:
        frac += [[int(v) & MASK32 for v in frac_i], [int(v) & MASK32 for v in frac_j]]
    frac_i = np.array(frac[0::2], dtype=np.int64)
    frac_j = np.array(frac[1::2], dtype=np.int64)
    r2 = nearest_r2(frac_i, frac_j, box_matrix(box, tilt)).tolist()
    b_shift, a_shift = shift_kinds(frac_i, frac_j, box, tilt)
    kinds = list(zip(b_shift.tolist(), a_shift.tolist()))
    return PairSet(tuple(box), tuple(tilt), frac, r2, kinds, list(labels))


def shifted_pairs(box, tilt, rng, per_kind=2, cutoff_nm=CUTOFF_NM, candidates=60000):
    """Per b and a shift direction, pairs inside the cutoff, and two pairs outside it.

    Random fractions of two atoms are uniform over the box, so pairs of every
    shift come up often in a box this small.
    """
    frac_i = rng.integers(0, 1 << 32, size=(candidates, 3), dtype=np.int64)
    frac_j = rng.integers(0, 1 << 32, size=(candidates, 3), dtype=np.int64)
    r2 = nearest_r2(frac_i, frac_j, box_matrix(box, tilt))
    b_shift, a_shift = shift_kinds(frac_i, frac_j, box, tilt)
    inside = r2 < cutoff_nm ** 2 - R2_MARGIN
    pairs = []
    labels = []
    for b_dir, a_dir in SHIFTS:
        rows = np.flatnonzero(inside & (b_shift == b_dir) & (a_shift == a_dir))[:per_kind]
        pairs += [(frac_i[k], frac_j[k]) for k in rows]
        labels += ["shift b %+d a %+d" % (b_dir, a_dir)] * len(rows)
    rows = np.flatnonzero(r2 > cutoff_nm ** 2 + R2_MARGIN)[:2]
    pairs += [(frac_i[k], frac_j[k]) for k in rows]
    labels += ["outside"] * len(rows)
    return pair_set(box, tilt, pairs, labels)


def plane_pairs(box, tilt, rng, per_axis=3, cutoff_nm=CUTOFF_NM, candidates=40000):
    """Pairs with u = 2^31 on x, on y, on both and on z, the first two inside the cutoff."""
    matrix = box_matrix(box, tilt)
    pairs = []
    labels = []
    for axes, wanted_inside in (((0,), True), ((1,), True), ((0, 1), False), ((2,), False)):
        frac_i = rng.integers(0, 1 << 32, size=(candidates, 3), dtype=np.int64)
        frac_j = rng.integers(0, 1 << 32, size=(candidates, 3), dtype=np.int64)
        for axis in axes:
            frac_j[:, axis] = (frac_i[:, axis] + HALF) & MASK32
        r2 = nearest_r2(frac_i, frac_j, matrix)
        keep = r2 < cutoff_nm ** 2 - R2_MARGIN if wanted_inside else r2 > cutoff_nm ** 2 + R2_MARGIN
        rows = np.flatnonzero(keep)[:per_axis if wanted_inside else 1]
        pairs += [(frac_i[k], frac_j[k]) for k in rows]
        labels += ["plane %s" % "".join("xyz"[a] for a in axes)] * len(rows)
    return pair_set(box, tilt, pairs, labels)


def max_register_pairs(rng, cutoff_nm, close=8):
    """Box registers at their maximum: close pairs across the faces, and far pairs with x0 past 2^32.

    The far pairs have sigma_x near +-1/2 and small sigma_y and sigma_z, so x0
    exceeds 2^32 half units before the a shift. A 32-bit wrap there gives a
    vector of a few nm, inside the cutoff, where the right one is 128 nm long.
    """
    matrix = box_matrix(BOX_MAX, TILT_MAX)
    inverse = np.linalg.inv(matrix)
    pairs = []
    labels = []
    while len(pairs) < close:
        offset = rng.normal(size=3)
        offset *= rng.uniform(0.3, 0.9) * cutoff_nm / np.linalg.norm(offset)
        delta = offset @ inverse
        start = np.where(rng.random(3) < 0.7, -delta / 2, rng.random(3))
        frac_i = np.floor(np.mod(start, 1.0) * 2.0 ** 32).astype(np.int64)
        frac_j = np.floor(np.mod(start + delta, 1.0) * 2.0 ** 32).astype(np.int64)
        pairs.append((frac_i, frac_j))
        labels.append("close, maximum registers")
    for sign in (1, -1):
        for near_half, small in ((HALF - 40000, 1 << 25), (HALF - 3, 3 << 24), (HALF - 1, 1 << 26)):
            frac_j = rng.integers(0, 1 << 32, size=3, dtype=np.int64)
            frac_i = frac_j + sign * np.array([near_half, small, small // 2], dtype=np.int64)
            pairs.append((frac_i, frac_j))
            labels.append("x0 past 2^32, maximum registers")
    frac_j = rng.integers(0, 1 << 32, size=3, dtype=np.int64)
    pairs.append((frac_j + (HALF - 1), frac_j))
    labels.append("sigma near +1/2 on every axis")
    return pair_set(BOX_MAX, TILT_MAX, pairs, labels)


def rescaled(frac_i, frac_j, matrix, r2_nm):
    """j moved along the pair vector of its nearest image to about the given r^2."""
    diff = (np.asarray(frac_i, dtype=np.int64) - np.asarray(frac_j, dtype=np.int64)) & MASK32
    sigma = np.where(diff >= HALF, diff - (1 << 32), diff) / 2.0 ** 32
    vectors = (sigma + IMAGES) @ matrix
    lengths = np.sum(vectors * vectors, axis=1)
    image_shift = IMAGES[np.argmin(lengths)]
    scale = np.sqrt(r2_nm / np.min(lengths))
    moved = scale * (sigma + image_shift) - image_shift
    return (np.asarray(frac_i, dtype=np.int64) - np.rint(moved * 2.0 ** 32).astype(np.int64)) & MASK32


def cutoff_pairs(box, tilt, rng, candidates=100000):
    """Pairs across skewed faces with r^2 exactly at CUTOFF2, one below and one above.

    CUTOFF2 is the r^2 of a pair that takes both shifts, as the model computes
    it. The other pairs start from a pair of each shift moved to about that
    r^2, and j then steps through a grid of fraction steps until r^2 hits
    each value with the same shifts.
    """
    matrix = box_matrix(box, tilt)
    frac_i = rng.integers(0, 1 << 32, size=(candidates, 3), dtype=np.int64)
    frac_j = rng.integers(0, 1 << 32, size=(candidates, 3), dtype=np.int64)
    r2 = nearest_r2(frac_i, frac_j, matrix)
    b_shift, a_shift = shift_kinds(frac_i, frac_j, box, tilt)
    picks = []
    for kind in ((b_shift != 0) & (a_shift != 0), (b_shift != 0) & (a_shift == 0), (b_shift == 0) & (a_shift != 0)):
        rows = np.flatnonzero(kind & (r2 > 0.55) & (r2 < 0.63))
        assert len(rows), "no pair of the wanted shifts near the cutoff"
        picks.append(int(rows[0]))

    base = picks[0]
    dist, _ = model.batch_geometry(frac_i[base:base + 1], frac_j[base:base + 1], box, tilt)
    cutoff2 = int(np.sum((dist * dist) >> 24))
    for pick in picks[1:]:
        frac_j[pick] = rescaled(frac_i[pick], frac_j[pick], matrix, cutoff2 / NM)

    steps = np.arange(-200, 201, dtype=np.int64) * 37
    grid = np.array(list(itertools.product(steps, steps)), dtype=np.int64)
    pairs = [(frac_i[base], frac_j[base])]
    labels = ["r2 == CUTOFF2, shifts b and a"]
    for pick, target, label in ((base, cutoff2 - 1, "r2 == CUTOFF2 - 1, shifts b and a"),
                                (base, cutoff2 + 1, "r2 == CUTOFF2 + 1, shifts b and a"),
                                (picks[1], cutoff2, "r2 == CUTOFF2, shift b"),
                                (picks[1], cutoff2 - 1, "r2 == CUTOFF2 - 1, shift b"),
                                (picks[2], cutoff2, "r2 == CUTOFF2, shift a"),
                                (picks[2], cutoff2 - 1, "r2 == CUTOFF2 - 1, shift a")):
        moved = np.repeat(frac_j[pick:pick + 1], len(grid), axis=0)
        moved[:, 0] = (moved[:, 0] + grid[:, 0]) & MASK32
        moved[:, 1] = (moved[:, 1] + grid[:, 1]) & MASK32
        fixed = np.repeat(frac_i[pick:pick + 1], len(grid), axis=0)
        dist, _ = model.batch_geometry(fixed, moved, box, tilt)
        hit_r2 = np.sum((dist * dist) >> 24, axis=1)
        moved_b, moved_a = shift_kinds(fixed, moved, box, tilt)
        rows = np.flatnonzero((hit_r2 == target) & (moved_b == b_shift[pick]) & (moved_a == a_shift[pick]))
        assert len(rows), "no pair found with r2 %d (%s)" % (target, label)
        pairs.append((frac_i[pick], moved[rows[0]]))
        labels.append(label)
    return pair_set(box, tilt, pairs, labels), cutoff2


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def pair_system(pairs, rng):
    """Atoms of a pair set: i is an oxygen, j an oxygen or a hydrogen, water charges."""
    kinds = []
    for _ in range(pairs.count):
        kinds += [WATER_O, WATER_O if rng.random() < 0.5 else WATER_H]
    c6_unit, c12_unit, c6, c12 = water.quantize_types()
    return water.System(
        box_reg=pairs.box,
        frac=np.array(pairs.frac, dtype=np.int64).astype(np.uint32),
        types=np.array([kind[0] for kind in kinds], dtype=np.int64),
        charges=np.array([kind[1] for kind in kinds], dtype=np.int64),
        ntypes=len(water.TYPE_PARAMS),
        c6_unit=c6_unit,
        c12_unit=c12_unit,
        c6=c6,
        c12=c12,
    )


def pair_lists(pairs, swapped):
    lists = []
    for k in range(pairs.count):
        i, j = (2 * k + 1, 2 * k) if swapped else (2 * k, 2 * k + 1)
        lists.append((i, np.array([j], dtype=np.int64), np.zeros(1, dtype=np.int64)))
    return water.NeighborList(lists)


def water_tables(cutoff2):
    c6_unit, c12_unit, _, _ = water.quantize_types()
    table_set = tables.generate(cutoff2, c6_unit=c6_unit, c12_unit=c12_unit)
    return {slot: table_set.segments(slot) for slot in scenario.used_slots()}


async def load_tables(env, slots, system):
    descs = [image.load_table(slot, scenario.write_slot(env.memory, env.alloc, segments))
             for slot, segments in sorted(slots.items())]
    descs.append(image.load_types(scenario.write_types(env.memory, env.alloc, system.type_entries()),
                                  system.ntypes))
    descs.append(image.fence(True))
    await env.submit(descs)
    await env.wait_fence(40000)


async def both_orders(env, pairs, cutoff2, rng, slots=None):
    """The pairs listed as (i, j) in one run and as (j, i) in the next, each run stored.

    Both stores are checked against the model. Because the pairs share no
    atom, each atom's stored force is its pair's force, so the two stores must
    also be equal, the two atoms of a pair must hold exact negatives, and a
    pair inside the cutoff must push or pull.
    """
    system = pair_system(pairs, rng)
    if slots is not None:
        await load_tables(env, slots, system)
    await env.write_reg("CUTOFF2", cutoff2)
    await env.set_box(pairs.box, pairs.tilt)

    atoms = scenario.write_atoms(env.memory, env.alloc, system.frac, system.types, system.charges)
    descs = [image.load_atoms(atoms, system.count)]
    for swapped in (False, True):
        address, count, npairs = scenario.write_list(env.memory, env.alloc, pair_lists(pairs, swapped))
        store = env.alloc.alloc(scenario.store_size(system.count))
        env.prepare_store(store, system.count)
        descs += [image.run_pairs(address, count, npairs), image.store_forces(store)]
    descs.append(image.fence(True))
    await env.submit(descs)
    assert env.model.err_cause == 0, model.CAUSE_NAMES[env.model.err_cause]
    await env.wait_fence(env.step_timeout(2 * pairs.count, 400, 2 * pairs.count))
    first, second = env.check_stores()[-2:]
    await env.check_registers()

    inside = pairs.inside(cutoff2)
    outside = pairs.outside(cutoff2)
    if all(i or o for i, o in zip(inside, outside)):
        found = [run.inside for run in env.model.runs[-2:]]
        assert found == [sum(inside)] * 2, "model finds %s pairs inside, the nearest image %d" % (found, sum(inside))
    assert np.array_equal(first.forces, second.forces), "forces differ between the (i, j) and (j, i) listings"
    assert first.energy == second.energy and first.virial == second.virial, "energy or virial differ by listing"
    for k in range(pairs.count):
        force_i = first.forces[2 * k].tolist()
        force_j = first.forces[2 * k + 1].tolist()
        where = "pair %d (%s, r %.4f nm, shifts %s)" % (k, pairs.labels[k], np.sqrt(pairs.r2_nm[k]), pairs.kinds[k])
        assert force_i == [-f for f in force_j], "%s: forces %s and %s are not negatives" % (where, force_i, force_j)
        if inside[k]:
            assert any(force_i), "%s: no force inside the cutoff" % where
        if outside[k]:
            assert not any(force_i), "%s: force %s outside the cutoff" % (where, force_i)
    return first


def covered_kinds(pairs, cutoff2):
    """Shift directions met inside the cutoff in either listing order."""
    kinds = set()
    for kind, inside in zip(pairs.kinds, pairs.inside(cutoff2)):
        if inside:
            kinds.add(kind)
            kinds.add((-kind[0], -kind[1]))
    return kinds


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
async def sparse_write(env, name, value, strobe):
    """A register write with any strobe pattern, sent on the write channels directly.

    The AXI4-Lite master builds strobes from a byte range only, so patterns
    with gaps (0x5, 0x9, 0xA, 0xB, 0xD) go straight to its channels while it
    is idle. Its response process waits for a command of its own, so the
    response is taken here.
    """
    channels = env.axil.write_if
    offset = model.OFFSET[name]
    address = channels.aw_channel._transaction_obj()
    address.awaddr = offset
    address.awprot = 0
    data = channels.w_channel._transaction_obj()
    data.wdata = value & MASK32
    data.wstrb = strobe
    await channels.aw_channel.send(address)
    await channels.w_channel.send(data)
    response = await channels.b_channel.recv()
    assert int(response.bresp) == AxiResp.OKAY, "write %s: response %d" % (name, int(response.bresp))
    env.model.write(offset, value, strobe)


async def check_box_registers(env):
    for name in vmd_env.BOX_NAMES + vmd_env.TILT_NAMES:
        await env.check_reg(name)


@cocotb.test()
async def tilt_registers(dut):
    """BOX_BX, BOX_CX and BOX_CY: reset values, every bit, byte strobes, neighbours and reset."""
    env = await vmd_env.make_env(dut)
    rng = env.rng
    await check_box_registers(env)

    # whole words, sign bit and neighbours
    for name in vmd_env.TILT_NAMES:
        for value in (0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0, 0x55AA33CC, rng.getrandbits(32)):
            await env.write_reg(name, value)
            await check_box_registers(env)

    # byte strobes with and without gaps
    for name in vmd_env.TILT_NAMES:
        for strobe in range(1, 16):
            value = rng.getrandbits(32)
            lanes = [k for k in range(4) if strobe >> k & 1]
            if lanes == list(range(lanes[0], lanes[-1] + 1)):
                await env.write_reg(name, value, strobe=strobe)
            else:
                await sparse_write(env, name, value, strobe)
            await check_box_registers(env)

    # the addresses around them stay unmapped
    for offset in (0x0A8, 0x0AC, 0x0BC, 0x0DC):
        value, resp = await env.read_reg(offset=offset)
        assert resp == AxiResp.SLVERR and value == 0, "read 0x%03x: 0x%x %s" % (offset, value, resp)

    # reset clears them
    for name in vmd_env.TILT_NAMES:
        await env.write_reg(name, rng.getrandbits(32) | 1)
    await env.reset()
    await env.wait_sweep()
    for name in vmd_env.TILT_NAMES:
        assert await env.reg(name) == 0, "%s not zero after reset" % name
    await check_box_registers(env)
    await env.finish()


# -----------------------------------------------------------------------------
# Geometry corners
# -----------------------------------------------------------------------------
@cocotb.test()
async def skewed_face_shifts(dut):
    """Pairs that take the b shift, the a shift or both, each way, in both listing orders."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed)
    slots = water_tables(scenario.DEFAULT_CUTOFF2)
    kinds = set()
    first = True
    for name, tilt in SKEWED_TILTS.items():
        pairs = shifted_pairs(BOX, tilt, rng)
        env.log.info("%s box %s tilt %s: %d pairs", name, BOX, tilt, pairs.count)
        await both_orders(env, pairs, scenario.DEFAULT_CUTOFF2, rng, slots if first else None)
        kinds |= covered_kinds(pairs, scenario.DEFAULT_CUTOFF2)
        first = False
    missing = set(SHIFTS) - kinds
    assert not missing, "no pair inside the cutoff took the shifts %s" % sorted(missing)
    await env.finish()


@cocotb.test()
async def half_box_plane(dut):
    """Pairs with u = 2^31 inside the cutoff, odd registers, positive and negative skew."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed + 1)
    slots = water_tables(scenario.DEFAULT_CUTOFF2)
    for register in BOX + sum(PLANE_TILTS.values(), ()):
        assert register % 2, "register value %d is even" % register
    first = True
    for name, tilt in PLANE_TILTS.items():
        pairs = plane_pairs(BOX, tilt, rng)
        inside = pairs.inside(scenario.DEFAULT_CUTOFF2)
        for plane in ("plane x", "plane y"):
            count = sum(1 for label, flag in zip(pairs.labels, inside) if label == plane and flag)
            assert count >= 2, "%s: only %d pairs on %s inside the cutoff" % (name, count, plane)
        env.log.info("%s box %s tilt %s: %d pairs", name, BOX, tilt, pairs.count)
        await both_orders(env, pairs, scenario.DEFAULT_CUTOFF2, rng, slots if first else None)
        first = False
    await env.finish()


@cocotb.test()
async def skew_limits(dut):
    """Off-diagonals at their limits in every sign pattern, then every box register at its maximum."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed + 2)
    slots = water_tables(scenario.DEFAULT_CUTOFF2)
    first = True
    for name, tilt in LIMIT_TILTS.items():
        pairs = shifted_pairs(BOX, tilt, rng, per_kind=1)
        env.log.info("%s box %s tilt %s: %d pairs", name, BOX, tilt, pairs.count)
        await both_orders(env, pairs, scenario.DEFAULT_CUTOFF2, rng, slots if first else None)
        first = False

    # a 16 nm cutoff, below half of the 256 nm box
    cutoff2 = numeric.R2_MAX
    pairs = max_register_pairs(rng, np.sqrt(cutoff2 / NM))
    far = [label.startswith("x0") for label in pairs.labels]
    assert all(out for out, is_far in zip(pairs.outside(cutoff2), far) if is_far)
    env.log.info("maximum registers: %d pairs", pairs.count)
    await both_orders(env, pairs, cutoff2, rng, water_tables(cutoff2))
    await env.finish()


@cocotb.test()
async def exact_cutoff_skewed(dut):
    """r2 == CUTOFF2 gives nothing and CUTOFF2 - 1 contributes, for pairs across skewed faces."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed + 3)
    tilt = LIMIT_TILTS["limits +-+"]
    pairs, cutoff2 = cutoff_pairs(BOX, tilt, rng)
    env.log.info("CUTOFF2 %d, box %s tilt %s", cutoff2, BOX, tilt)
    result = await both_orders(env, pairs, cutoff2, rng, water_tables(cutoff2))
    for k, label in enumerate(pairs.labels):
        _, _, r2 = numeric.geometry(pairs.frac[2 * k], pairs.frac[2 * k + 1], pairs.box, pairs.tilt)
        contributes = any(result.forces[2 * k].tolist())
        if label.startswith("r2 == CUTOFF2 - 1"):
            assert r2 == cutoff2 - 1 and contributes, "%s: r2 %d, force %s" % (label, r2, result.forces[2 * k])
        else:
            assert r2 >= cutoff2 and not contributes, "%s: r2 %d, force %s" % (label, r2, result.forces[2 * k])
    assert env.model.runs[-1].inside == 3
    await env.finish()


# -----------------------------------------------------------------------------
# Box changes between runs
# -----------------------------------------------------------------------------
RUN_ATOMS = 512
LONG_RUN  = 5000
SHORT_RUN = 2000


def other_box(box, scale, tilt_fractions):
    ax, by, cz = (odd(v * s) for v, s in zip(box, scale))
    bx, cx, cy = tilt_fractions
    return (ax, by, cz), (odd(bx * ax), odd(cx * ax), odd(cy * by))


async def wait_runs_started(env, count, timeout=20000):
    start = env.cycle
    while await env.reg("RUNS_STARTED") < count:
        assert env.cycle - start < timeout, "RUNS_STARTED did not reach %d" % count
        await ClockCycles(env.dut.clk, 4)


def run_parts(nlist, rng, sizes):
    parts = []
    lists = water.shuffle_lists(nlist, rng).lists
    for size in sizes:
        part = vmd_env.leading_lists(water.NeighborList(lists), size)
        lists = lists[part.count:]
        parts.append(part)
    return parts


def check_box_mattered(env, parts):
    """Each run's pairs give other forces under the box of the run before, so a stale box shows."""
    runs = env.model.runs[-len(parts):]
    for index in range(1, len(parts)):
        pair_i, pair_j, classes = parts[index].flatten()
        own = env.model.evaluate(pair_i, pair_j, classes, runs[index].registers)
        stale = env.model.evaluate(pair_i, pair_j, classes, runs[index - 1].registers)
        assert runs[index].inside > 0, "run %d has no pair inside the cutoff" % index
        assert not np.array_equal(own.force, stale.force), "runs %d and %d give the same forces" % (index - 1, index)


async def load_water(env):
    box_case, nlist, table_set = vmd_env.water_case(RUN_ATOMS, 31)
    buffers = await env.write_inputs(box_case, table_set, [])
    await env.set_box(box_case.box_reg)
    await env.submit(scenario.load_descriptors(buffers, box_case.count, box_case.ntypes) + [image.fence(True)])
    await env.wait_fence(40000)
    return box_case, nlist


def run_descriptor(env, nlist):
    address, count, npairs = scenario.write_list(env.memory, env.alloc, nlist)
    return image.run_pairs(address, count, npairs)


async def finish_runs(env, box_case, parts):
    store = env.alloc.alloc(scenario.store_size(box_case.count))
    env.prepare_store(store, box_case.count)
    await env.submit([image.store_forces(store), image.fence(True)])
    await env.wait_fence(env.step_timeout(sum(p.npairs for p in parts), 3000, sum(p.count for p in parts)))
    env.check_stores()
    await env.check_registers()
    check_box_mattered(env, parts)
    counters = await env.read_counters()
    assert counters["CNT_ISSUE"] == sum(p.npairs for p in parts), "CNT_ISSUE %d" % counters["CNT_ISSUE"]
    assert counters["CNT_GAP_MAX"] <= vmd_env.GAP_TARGET, "CNT_GAP_MAX %d between the runs, target at most %d" % (
        counters["CNT_GAP_MAX"], vmd_env.GAP_TARGET)
    env.log.info("CNT_GAP_MAX %d, CNT_RUN %d, CNT_ISSUE %d", counters["CNT_GAP_MAX"], counters["CNT_RUN"],
                 counters["CNT_ISSUE"])


@cocotb.test()
async def box_changed_between_runs(dut):
    """Two back-to-back runs in two box shapes, the second written once the first has started."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed + 4)
    box_case, nlist = await load_water(env)
    first_box, first_tilt = other_box(box_case.box_reg, (1.0, 1.0, 1.0), (0.30, -0.20, 0.25))
    second_box, second_tilt = other_box(box_case.box_reg, (1.01, 0.99, 1.005), (-0.40, 0.35, -0.30))
    parts = run_parts(nlist, rng, (LONG_RUN, SHORT_RUN))
    await env.write_reg("CNT_CTRL", 1)

    await env.set_box(first_box, first_tilt)
    await env.submit([run_descriptor(env, parts[0])])
    await wait_runs_started(env, 1)
    await env.set_box(second_box, second_tilt)
    await env.submit([run_descriptor(env, parts[1])])
    await wait_runs_started(env, 2)
    status = await env.reg("STATUS")
    assert (status & RUNS_MASK) >> RUNS_SHIFT == 2, "the first run ended before the second started (STATUS 0x%x)" % (
        status)

    await finish_runs(env, box_case, parts)
    await env.finish()


@cocotb.test()
async def box_rewritten_in_flight(dut):
    """Box registers rewritten while two runs are in flight: both keep their own, a third takes the new box."""
    env = await vmd_env.make_env(dut)
    rng = np.random.default_rng(env.seed + 5)
    box_case, nlist = await load_water(env)
    boxes = [other_box(box_case.box_reg, (1.0, 1.0, 1.0), (-0.40, 0.35, -0.30)),
             (tuple(box_case.box_reg), (0, 0, 0)),
             other_box(box_case.box_reg, (0.995, 1.01, 1.0), (0.45, -0.45, 0.45))]
    parts = run_parts(nlist, rng, (LONG_RUN, LONG_RUN, SHORT_RUN))
    await env.write_reg("CNT_CTRL", 1)

    await env.set_box(*boxes[0])
    await env.submit([run_descriptor(env, parts[0])])
    await wait_runs_started(env, 1)
    await env.set_box(*boxes[1])
    await env.submit([run_descriptor(env, parts[1])])
    await wait_runs_started(env, 2)

    # no run waits to start, so the third box may be written now
    await env.set_box(*boxes[2])
    status = await env.reg("STATUS")
    assert (status & RUNS_MASK) >> RUNS_SHIFT == 2, "a run left before the rewrite ended (STATUS 0x%x)" % status
    await env.submit([run_descriptor(env, parts[2])])

    await finish_runs(env, box_case, parts)
    await env.finish()
