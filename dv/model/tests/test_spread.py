# =============================================================================
# test_spread.py : charge spreading model against exact arithmetic
# =============================================================================

import random
from fractions import Fraction
from math import floor

import numpy as np
import pytest

from vmd_model import image, model, scenario, spread, system

from test_model import Bench

ONE = 1 << 16
HALF = 1 << 15
FRAC_MAX = (1 << 32) - 1
WEIGHT_MAX = 43691
VALUE_LIMIT = 1 << 31
ACCURACY_LIMIT = 1e-4

# T below 0.036, where rounded products would leave a remainder of -1
SMALL_T_LIMIT = int(0.036 * ONE)
DR_CHARGES = (1, -1, -32768)
EDGE_CHARGES = (0, 1, -1, 32767, -32768)


# -----------------------------------------------------------------------------
# Exact reference
# -----------------------------------------------------------------------------
def m4(x):
    """Cubic B-spline of order 4 on [0, 4)."""
    if x < 1:
        return x ** 3 / 6
    if x < 2:
        return (-3 * x ** 3 + 12 * x ** 2 - 12 * x + 4) / 6
    if x < 3:
        return (3 * x ** 3 - 24 * x ** 2 + 60 * x - 44) / 6
    return (4 - x) ** 3 / 6


def exact_weights(t):
    """2^16 M4(t + 3 - n) for n from 0 to 3, at t = T / 2^16."""
    x = Fraction(t, ONE)
    return [ONE * m4(x + 3 - n) for n in range(4)]


def rounded_weights(t):
    exact = exact_weights(t)
    remainder = 1 if t < HALF else 2
    weights = [floor(value + Fraction(1, 2)) for value in exact]
    weights[remainder] = ONE - sum(w for n, w in enumerate(weights) if n != remainder)
    return weights, remainder


def exact_shares(whole, weights, remainder):
    """One level of the outer product, with the remainder bound checked."""
    shares = [floor(Fraction(whole * w, ONE)) for w in weights]
    shares[remainder] = whole - sum(s for n, s in enumerate(shares) if n != remainder)
    exact = Fraction(whole * weights[remainder], ONE)
    assert exact <= shares[remainder] < exact + 3, (whole, weights, remainder)
    return shares


def reference_atom(frac_xyz, q, sizes):
    """The four beats of an atom as (values, px, py0, pz0), from exact spline values."""
    axes = []
    for f, k in zip(frac_xyz, sizes):
        u = Fraction(k * int(f), 1 << 32)
        g = floor(u)
        t = floor((u - g) * ONE)
        weights, remainder = rounded_weights(t)
        axes.append(([(g - 3 + n) % k for n in range(4)], weights, remainder))
    (px, wx, _), (py, wy, ry), (pz, wz, rz) = axes
    magnitude = abs(int(q))
    sign = -1 if q < 0 else 1
    beats = []
    for a in range(4):
        values = []
        for cxy in exact_shares(magnitude * wx[a], wy, ry):
            values.extend(sign * cxyz for cxyz in exact_shares(cxy, wz, rz))
        beats.append((values, px[a], py[0], pz[0]))
    return beats


def fraction_for(t, k, g=0):
    """A 32-bit fraction whose u = K f has grid index g and argument t."""
    return -(-((g << 32) | (t << 16)) // k)


def flat(beats):
    return [v for values, _, _, _ in beats for v in values]


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def corner_fractions(rng, k):
    values = [0, FRAC_MAX, 1, 1 << 31, (1 << 31) - 1]
    for t in (0, 1, SMALL_T_LIMIT - 1, HALF - 1, HALF, HALF + 1, ONE - 1):
        g = rng.randrange(k)
        f = fraction_for(t, k, g)
        if f <= FRAC_MAX:
            values.append(f)
    return values


def random_atoms(rng, count):
    atoms = []
    for _ in range(count):
        sizes = tuple(rng.choice((8, 13, 512, rng.randint(8, 512))) for _ in range(3))
        frac = tuple(rng.choice(corner_fractions(rng, k)) if rng.random() < 0.2 else rng.getrandbits(32)
                     for k in sizes)
        q = rng.choice(EDGE_CHARGES) if rng.random() < 0.2 else rng.randint(-32768, 32767)
        atoms.append((frac, q, sizes))
    return atoms


# -----------------------------------------------------------------------------
# Weights
# -----------------------------------------------------------------------------
def test_weights_every_t():
    largest = 0
    for t in range(ONE):
        weights, remainder = spread.weights(t)
        exact = exact_weights(t)
        assert remainder == (1 if t < HALF else 2), t
        assert sum(weights) == ONE, t
        for n in range(4):
            error = abs(weights[n] - exact[n])
            if n == remainder:
                assert error <= Fraction(3, 2), (t, weights)
            else:
                assert error < Fraction(1, 2), (t, n, weights)
        assert min(weights) >= 0 and max(weights) == weights[remainder], (t, weights)
        largest = max(largest, weights[remainder])
    assert largest == WEIGHT_MAX

    # t = 0: 2^16 / 6 rounded up, remainder below 2^17 / 3
    assert spread.weights(0) == ([10923, 43690, 10923, 0], 1)


def test_axis_index_and_points():
    rng = random.Random(0x5A1)
    cases = [(f, k) for k in (8, 13, 512) for f in corner_fractions(rng, k)]
    cases += [(rng.getrandbits(32), rng.randint(8, 512)) for _ in range(2000)]
    for f, k in cases:
        g, t, points, weights, remainder = spread.axis(f, k)
        u = Fraction(k * f, 1 << 32)
        assert g == floor(u) and 0 <= g < k, (f, k)
        assert t == floor((u - g) * ONE), (f, k)
        assert points == [(g - 3 + n) % k for n in range(4)], (f, k)
        assert (weights, remainder) == spread.weights(t)


# -----------------------------------------------------------------------------
# Contributions
# -----------------------------------------------------------------------------
def test_values_match_exact_reference():
    rng = random.Random(0x5A2)
    atoms = random_atoms(rng, 1500)
    for k in (8, 13, 512):
        for f in corner_fractions(rng, k):
            for q in EDGE_CHARGES:
                atoms.append(((f, f, f), q, (k, k, k)))
    for frac, q, sizes in atoms:
        assert spread.atom_values(frac, q, sizes) == reference_atom(frac, q, sizes), (frac, q, sizes)
        assert spread.atom_values(frac, q, spread.grid_value(*sizes)) == reference_atom(frac, q, sizes)


def test_small_t_no_negative_remainder():
    rng = random.Random(0x5A3)
    ts = [0, 1, 2, 3, SMALL_T_LIMIT - 1] + [rng.randrange(SMALL_T_LIMIT) for _ in range(40)]
    checked = 0
    for k in (8, 13, 32, 512):
        for t in ts:
            f = fraction_for(t, k, rng.randrange(k))
            for frac in ((f, f, f), (f, rng.getrandbits(32), rng.getrandbits(32)),
                         (rng.getrandbits(32), f, rng.getrandbits(32)), (rng.getrandbits(32), rng.getrandbits(32), f)):
                for q in DR_CHARGES:
                    values = flat(spread.atom_values(frac, q, (k, k, k)))
                    assert sum(values) == q * ONE
                    assert all(v * q >= 0 and abs(v) < VALUE_LIMIT for v in values), (frac, q, values)
                    assert flat(reference_atom(frac, q, (k, k, k))) == values
                    checked += 1
    assert checked == 4 * len(ts) * 4 * len(DR_CHARGES)

    # Every fraction zero and q = 1: cx(0) = 10,923 and the remainder
    # cxy(0, 1) takes what the three truncated products leave
    values = flat(spread.atom_values((0, 0, 0), 1, (32, 32, 32)))
    assert min(values) == 0 and sum(values) == ONE
    plane = spread.atom_values((0, 0, 0), 1, (32, 32, 32))[0][0]
    assert [sum(plane[4 * b:4 * b + 4]) for b in range(4)] == [1820, 7283, 1820, 0]
    assert plane[4 * 1:4 * 2] == [1213, 4857, 1213, 0]


def test_atom_sums_and_signs():
    rng = random.Random(0x5A4)
    for frac, q, sizes in random_atoms(rng, 3000):
        values = flat(spread.atom_values(frac, q, sizes))
        assert len(values) == 64
        assert sum(values) == q * ONE, (frac, q, sizes)
        assert all(v * q >= 0 for v in values), (frac, q, sizes)
        assert max(abs(v) for v in values) <= abs(q) * WEIGHT_MAX
        if q == 0:
            assert not any(values)


def test_negation_symmetry():
    rng = random.Random(0x5A5)
    for frac, q, sizes in random_atoms(rng, 1000):
        q = rng.randint(1, 32767) if q in (0, -32768) else abs(q)
        positive = spread.atom_values(frac, q, sizes)
        negative = spread.atom_values(frac, -q, sizes)
        for (pv, px, py, pz), (nv, nx, ny, nz) in zip(positive, negative):
            assert nv == [-v for v in pv] and (px, py, pz) == (nx, ny, nz)
        # -32768 takes the magnitude path of 32768
        assert flat(spread.atom_values(frac, -32768, sizes)) == [-v for v in flat(spread.atom_values(frac, 32768,
                                                                                                     sizes))]


# -----------------------------------------------------------------------------
# Grid sizes and beats
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("k", [8, 13, 512])
def test_grid_sizes_wrap(k):
    rng = random.Random(k)
    other = (32, 13, 8)
    for axis_index in range(3):
        sizes = list(other)
        sizes[axis_index] = k
        for f, first_point in ((0, k - 3), (FRAC_MAX, k - 4), (fraction_for(0, k, 1), k - 2),
                               (fraction_for(ONE - 1, k, 2), k - 1), (fraction_for(5, k, 3), 0)):
            frac = [rng.getrandbits(32) for _ in range(3)]
            frac[axis_index] = f
            q = rng.choice((1, -1, 32767, -32768, 12345))
            grid = spread.grid_value(*sizes)
            beats = spread.spread_beats(np.array([frac]), np.array([q]), 0, 1, grid)
            reference = reference_atom(frac, q, sizes)
            assert [b.index for b in beats] == [(px, py, pz) for _, px, py, pz in reference]
            assert [b.values() for b in beats] == [values for values, _, _, _ in reference]
            points = [(first_point + n) % k for n in range(4)]
            assert spread.axis(f, k)[2] == points
            if axis_index == 0:
                assert [b.index[0] for b in beats] == points
            else:
                assert all(b.index[axis_index] == first_point for b in beats)

            # every value lands on its own point, as the float64 spreading puts it
            summed = spread.grid_sum(beats, grid)
            floating = spread.float_grid(np.array([frac]), np.array([q]), grid)
            assert int(summed.sum()) == q * ONE
            assert np.count_nonzero(summed) <= 64
            assert np.max(np.abs(summed - floating)) <= 4e-4 * abs(q) * ONE


def test_beat_format_and_closing():
    rng = np.random.default_rng(7)
    count = 5
    frac = rng.integers(0, 1 << 32, (count + 2, 3), dtype=np.int64)
    charges = np.array([0, 1, -1, 32767, -32768, 4321, -77])
    grid = spread.grid_value(8, 13, 512)
    beats = spread.spread_beats(frac, charges, 2, count, grid)
    assert len(beats) == 4 * count
    assert [b.last for b in beats] == [False] * (4 * count - 1) + [True]
    for n, beat in enumerate(beats):
        atom = 2 + n // 4
        values, px, py0, pz0 = spread.atom_values(frac[atom], charges[atom], grid)[n % 4]
        assert beat.user == px | (py0 << 9) | (pz0 << 18) and not beat.abort
        assert beat.user < (1 << 27) and beat.data < (1 << 512)
        for m, value in enumerate(values):
            assert (beat.data >> (32 * m)) & 0xFFFFFFFF == value & 0xFFFFFFFF

    closing = spread.Beat.closing()
    assert (closing.data, closing.user, closing.last) == (0, 1 << 27, True) and closing.abort
    assert spread.TUSER_ABORT_BIT == 27
    assert np.array_equal(spread.grid_sum(beats[:6] + [closing], grid), spread.grid_sum(beats[:6], grid))
    assert [spread.open_after(n, beats) for n in (0, 1, 4 * count - 1, 4 * count)] == [False, True, True, False]


def test_grid_register_fields():
    assert spread.grid_fields(spread.GRID_RESET) == (32, 32, 32)
    assert spread.grid_value(8, 13, 512) == 8 | (13 << 10) | (512 << 20)
    assert spread.grid_fields(spread.grid_value(511, 9, 300)) == (511, 9, 300)
    assert spread.grid_in_range(spread.grid_value(8, 512, 8))
    for bad in ((7, 32, 32), (32, 513, 32), (32, 32, 0), (1023, 32, 32)):
        assert not spread.grid_in_range(spread.grid_value(*bad))


# -----------------------------------------------------------------------------
# Accuracy
# -----------------------------------------------------------------------------
def grid_accuracy(box, k):
    grid = spread.grid_value(k, k, k)
    beats = spread.spread_beats(box.frac, box.charges, 0, box.count, grid)
    summed = spread.grid_sum(beats, grid)
    assert int(summed.sum()) == int(box.charges.sum()) * ONE
    return spread.relative_rms(summed, spread.float_grid(box.frac, box.charges, grid))


def test_reduced_box_accuracy(small_water):
    box = small_water[0]
    error = grid_accuracy(box, 32)
    print("atoms %d K 32 relative rms %.2e" % (box.count, error))
    assert error < ACCURACY_LIMIT


@pytest.mark.full
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_full_box_accuracy(full_water, seed):
    box = full_water[0] if seed == 1 else system.water_box(4096, seed=seed)
    assert box.count == 4096
    error = grid_accuracy(box, 32)
    print("atoms %d seed %d K 32 relative rms %.2e" % (box.count, seed, error))
    assert error < ACCURACY_LIMIT


# -----------------------------------------------------------------------------
# Block model
# -----------------------------------------------------------------------------
def loaded_bench(box, read_error=False):
    bench = Bench()
    bench.write("IRQ_ENABLE", 7)
    address = scenario.write_atoms(bench.memory, bench.alloc, box.frac, box.types, box.charges)
    if read_error:
        bench.model.read_errors.append((address + 64, address + 128))
    bench.submit([image.load_atoms(address, box.count)])
    if read_error:
        assert bench.read("ERR_CAUSE") == model.CAUSE_AXI_READ
        bench.write("CTRL", 1)
        bench.ring.restart()
    return bench


def test_spread_record_and_completion(small_water):
    box = small_water[0]
    bench = loaded_bench(box)
    bench.write("SPREAD_GRID", spread.grid_value(8, 13, 512))
    placed = bench.submit([image.spread_charges(3, 40), image.spread_charges(box.count - 1, 1)])
    bench.write("SPREAD_GRID", spread.grid_value(16, 16, 16))
    bench.submit([image.fence(True)])
    assert bench.read("ERR_CAUSE") == 0
    assert bench.read("COMPLETED") == 4
    first, last = bench.model.spreads
    assert (first.address, first.first, first.count) == (bench.ring.address(placed[0]), 3, 40)
    assert first.grid == spread.grid_value(8, 13, 512) and last.grid == first.grid
    assert first.beats == spread.spread_beats(box.frac, box.charges, 3, 40, first.grid)
    assert len(last.beats) == 4 and last.beats[-1].last
    assert flat(reference_atom(box.frac[box.count - 1], box.charges[box.count - 1], (8, 13, 512))) == [
        v for beat in last.beats for v in beat.values()]
    assert str(image.spread_charges(3, 40)) == "SPREAD_CHARGES first=3 count=40"


CHECK_CASES = {
    "irq flag": (lambda n: image.spread_charges(0, 1, extra=1 << 8), None, model.CAUSE_RESERVED),
    "clear flag": (lambda n: image.spread_charges(0, 1, extra=1 << 9), None, model.CAUSE_RESERVED),
    "arg": (lambda n: image.spread_charges(0, 1, extra=1 << 16), None, model.CAUSE_RESERVED),
    "address low": (lambda n: image.spread_charges(0, 1, extra=1 << 64), None, model.CAUSE_RESERVED),
    "address high": (lambda n: image.spread_charges(0, 1, extra=1 << 127), None, model.CAUSE_RESERVED),
    "bit 160": (lambda n: image.spread_charges(0, 1, extra=1 << 160), None, model.CAUSE_RESERVED),
    "bit 255": (lambda n: image.spread_charges(0, 1, extra=1 << 255), None, model.CAUSE_RESERVED),
    "reserved and count 0": (lambda n: image.spread_charges(0, 0, extra=1 << 200), None, model.CAUSE_RESERVED),
    "count 0": (lambda n: image.spread_charges(0, 0), None, model.CAUSE_RANGE),
    "first at count": (lambda n: image.spread_charges(n, 1), None, model.CAUSE_RANGE),
    "one past": (lambda n: image.spread_charges(n - 10, 11), None, model.CAUSE_RANGE),
    "wrapped sum": (lambda n: image.spread_charges(FRAC_MAX - 15, 32), None, model.CAUSE_RANGE),
    "count max": (lambda n: image.spread_charges(1, FRAC_MAX), None, model.CAUSE_RANGE),
    "Kx 7": (lambda n: image.spread_charges(0, 1), (7, 32, 32), model.CAUSE_RANGE),
    "Ky 513": (lambda n: image.spread_charges(0, 1), (32, 513, 32), model.CAUSE_RANGE),
    "Kz 0": (lambda n: image.spread_charges(0, 1), (32, 32, 0), model.CAUSE_RANGE),
    "Kz 1023": (lambda n: image.spread_charges(0, 1), (32, 32, 1023), model.CAUSE_RANGE),
    "last ten": (lambda n: image.spread_charges(n - 10, 10), (8, 512, 8), model.CAUSE_NONE),
    "all": (lambda n: image.spread_charges(0, n), (512, 8, 13), model.CAUSE_NONE),
}


@pytest.mark.parametrize("name", list(CHECK_CASES))
def test_check_causes(small_water, name):
    case, grid, cause = CHECK_CASES[name]
    box = small_water[0]
    bench = loaded_bench(box)
    if grid is not None:
        bench.write("SPREAD_GRID", spread.grid_value(*grid))
    placed = bench.submit([image.fence(False), case(box.count), image.fence(True)])
    assert bench.read("ERR_CAUSE") == cause
    if cause:
        assert bench.model.err_addr == bench.ring.address(placed[1])
        assert bench.read("RING_HEAD") == placed[1] and bench.read("COMPLETED") == 2
        assert bench.model.spreads == []
    else:
        assert bench.read("COMPLETED") == 4 and len(bench.model.spreads) == 1


def test_not_loaded_ranks_after_range(small_water):
    box = small_water[0]

    # never loaded: ATOM_COUNT is zero, so every range is out
    bench = Bench()
    bench.submit([image.spread_charges(0, 1)])
    assert bench.read("ERR_CAUSE") == model.CAUSE_RANGE

    # a load cut short keeps ATOM_COUNT and clears the atoms' load-valid flag
    for desc, grid, cause in ((image.spread_charges(0, 1), None, model.CAUSE_NOT_LOADED),
                              (image.spread_charges(0, box.count), None, model.CAUSE_NOT_LOADED),
                              (image.spread_charges(0, 0), None, model.CAUSE_RANGE),
                              (image.spread_charges(0, 1), (32, 32, 513), model.CAUSE_RANGE)):
        bench = loaded_bench(box, read_error=True)
        if grid is not None:
            bench.write("SPREAD_GRID", spread.grid_value(*grid))
        bench.submit([desc])
        assert bench.read("ERR_CAUSE") == cause, str(desc)
        assert bench.model.spreads == []


def test_registers():
    bench = Bench()
    assert bench.read("SPREAD_GRID") == 0x02008020
    bench.write("SPREAD_GRID", 0xFFFFFFFF)
    assert bench.read("SPREAD_GRID") == 0x3FFFFFFF
    bench.model.write(model.OFFSET["SPREAD_GRID"], 0x00000008, strobe=0x1)
    assert bench.read("SPREAD_GRID") == 0x3FFFFF08
    assert model.OFFSET["SPREAD_GRID"] == 0x0E0 and model.OFFSET["SPREAD_STALL"] == 0x0E4
    assert "SPREAD_STALL" in model.COUNTERS
    assert bench.model.write(model.OFFSET["SPREAD_STALL"], 0xFFFFFFFF) == "OKAY"
    bench.model.reset()
    assert bench.read("SPREAD_GRID") == 0x02008020
