# =============================================================================
# test_spread_calc.py : spread weights and products against the model
# =============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from vmd_model import spread
from vmd_model.defs import read_defs

D = read_defs()
POS_W = D["POS_W"]
CHARGE_W = D["CHARGE_W"]
GRID_W = D["SPREAD_GRID_W"]
INDEX_W = D["SPREAD_INDEX_W"]
POS_MASK = (1 << POS_W) - 1
CHARGE_MASK = (1 << CHARGE_W) - 1
ONE = 1 << 16
HALF = 1 << 15
SMALL_T_LIMIT = int(0.036 * ONE)

EDGE_CHARGES = (0, 1, -1, 32767, -32768)
EDGE_SIZES = (8, 13, 511, 512)

# Longest wait for the pipeline to empty with advance held high
DRAIN_LIMIT = 64


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def fraction_for(t, k, g):
    """A fraction whose u = K f has grid index g and spline argument t."""
    return -(-((g << 32) | (t << 16)) // k)


def edge_fraction(rng, k):
    kind = rng.randrange(8)
    if kind == 0:
        return rng.choice((0, POS_MASK))
    if kind == 1:
        return fraction_for(0, k, rng.randrange(k))
    if kind == 2:
        return fraction_for(rng.randrange(1, SMALL_T_LIMIT), k, rng.randrange(k))
    if kind == 3:
        return fraction_for(rng.choice((HALF - 1, HALF)), k, rng.randrange(k))
    if kind == 4:
        return fraction_for(ONE - 1, k, rng.randrange(k)) + rng.randrange(2)
    if kind == 5:
        # the grid ends, where the points wrap
        return fraction_for(rng.randrange(ONE), k, rng.choice((0, 1, 2, k - 1)))
    return rng.getrandbits(POS_W)


class Atom:
    serial = 0

    def __init__(self, frac, charge, sizes):
        Atom.serial += 1
        self.serial = Atom.serial
        self.frac = tuple(f & POS_MASK for f in frac)
        self.charge = charge
        self.sizes = tuple(sizes)
        self.grid = spread.grid_value(*sizes)
        self.expected = spread.atom_values(self.frac, charge, sizes)

    def __str__(self):
        return "frac %s q %d K %s" % (["0x%08x" % f for f in self.frac], self.charge, self.sizes)


class Beat:
    def __init__(self, atom, plane, last):
        self.atom = atom
        self.plane = plane
        self.last = last
        values, px, py0, pz0 = atom.expected[plane]
        self.data = spread.pack_values(values)
        self.index = spread.pack_index(px, py0, pz0)
        self.entered = None


def random_sizes(rng):
    return tuple(rng.choice(EDGE_SIZES) if rng.random() < 0.4 else rng.randint(8, 512) for _ in range(3))


def random_atom(rng, edge_rate=0.3):
    sizes = random_sizes(rng)
    frac = [edge_fraction(rng, k) if rng.random() < edge_rate else rng.getrandbits(POS_W) for k in sizes]
    charge = rng.choice(EDGE_CHARGES) if rng.random() < edge_rate else rng.randint(-32768, 32767)
    return Atom(frac, charge, sizes)


def atom_beats(atom, last=False):
    return [Beat(atom, plane, last and plane == 3) for plane in range(4)]


def corner_atoms(rng):
    """Every mix of fractions 0 and 2^32 - 1, and each spline corner on each
    axis, at the edge grid sizes and charges."""
    atoms = []
    for k in EDGE_SIZES:
        for mix in range(8):
            frac = [POS_MASK if mix >> axis & 1 else 0 for axis in range(3)]
            for charge in EDGE_CHARGES:
                atoms.append(Atom(frac, charge, (k, k, k)))
    for k in (8, 13, 512):
        for t in (0, 1, SMALL_T_LIMIT - 1, HALF - 1, HALF, ONE - 1):
            for axis in range(3):
                sizes = list(random_sizes(rng))
                sizes[axis] = k
                frac = [rng.getrandbits(POS_W) for _ in range(3)]
                frac[axis] = fraction_for(t, k, rng.randrange(k))
                for charge in (1, -1, -32768):
                    atoms.append(Atom(frac, charge, sizes))
            frac = [fraction_for(t, k, rng.randrange(k)) for _ in range(3)]
            atoms.append(Atom(frac, rng.choice(EDGE_CHARGES), (k, k, k)))
    return atoms


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class CalcBench:
    """Beats enter in advancing cycles and leave in order; every stage holds
    while advance is low. An atom enters as its planes 0 to 3 in order, and a
    flush or reset ends an atom that has not entered whole."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.in_flight = deque()
        self.advances = 0
        self.latencies = Counter()
        self.checked = 0
        self.flushed = 0
        self.cycle = 0
        self.atom_sums = {}

    async def begin(self):
        Clock(self.dut.clk, 2500, unit="ps").start()
        self.drive_idle()
        self.dut.rst_n.value = 0
        self.dut.advance.value = 0
        self.dut.flush.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def drive_idle(self, valid=0):
        """Random data on the inputs, which a beat that does not enter must not leave behind."""
        dut = self.dut
        rng = self.rng
        dut.in_valid.value = valid
        dut.in_pos.value = rng.getrandbits(3 * POS_W)
        dut.in_charge.value = rng.getrandbits(CHARGE_W)
        dut.in_plane.value = rng.getrandbits(2)
        dut.in_grid.value = rng.getrandbits(GRID_W)
        dut.in_last.value = rng.getrandbits(1)

    def drive_beat(self, beat):
        dut = self.dut
        atom = beat.atom
        dut.in_valid.value = 1
        dut.in_pos.value = atom.frac[0] | (atom.frac[1] << POS_W) | (atom.frac[2] << (2 * POS_W))
        dut.in_charge.value = atom.charge & CHARGE_MASK
        dut.in_plane.value = beat.plane
        dut.in_grid.value = atom.grid
        dut.in_last.value = int(beat.last)

    async def step(self, beat=None, advance=1, flush=0, rst_n=1, junk_rate=0.3):
        """One cycle. Returns True when the beat entered."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if beat is not None and advance and not flush:
            self.drive_beat(beat)
        else:
            self.drive_idle(int(not advance and self.rng.random() < junk_rate))
        dut.advance.value = advance
        dut.flush.value = flush
        dut.rst_n.value = rst_n
        await ReadOnly()
        self.check_outputs(advance, flush, rst_n)

        if not rst_n:
            self.in_flight.clear()
            return False
        if flush:
            self.flushed += len(self.in_flight)
            self.in_flight.clear()
            return False
        if advance:
            self.advances += 1
            if beat is not None:
                beat.entered = self.advances
                self.in_flight.append(beat)
                return True
        return False

    def check_outputs(self, advance, flush, rst_n):
        dut = self.dut
        valid = dut.out_valid.value
        busy = dut.busy.value
        assert valid.is_resolvable and busy.is_resolvable, (
            f"cycle {self.cycle}: out_valid {valid} busy {busy}")
        valid = int(valid)
        assert int(busy) == int(bool(self.in_flight)), (
            f"cycle {self.cycle}: busy {int(busy)} with {len(self.in_flight)} beats in flight")
        if not self.in_flight:
            assert not valid, f"cycle {self.cycle}: out_valid with no beat in flight"
            return
        if not (valid and advance and not flush and rst_n):
            return

        # the consumer takes the beat
        beat = self.in_flight.popleft()
        data = dut.out_data.value
        index = dut.out_index.value
        last = dut.out_last.value
        assert data.is_resolvable and index.is_resolvable and last.is_resolvable, (
            f"cycle {self.cycle}: unknown bits in the beat of {beat.atom} plane {beat.plane}")
        got_data, got_index, got_last = int(data), int(index), int(last)
        if got_data != beat.data:
            got = spread.unpack_values(got_data)
            want = spread.unpack_values(beat.data)
            wrong = [(n // 4, n % 4, g, w) for n, (g, w) in enumerate(zip(got, want)) if g != w]
            raise AssertionError(
                f"cycle {self.cycle}: {beat.atom} plane {beat.plane}: values (b, c, got, expected) {wrong}")
        assert got_index == beat.index, (
            f"cycle {self.cycle}: {beat.atom} plane {beat.plane}: index 0x{got_index:07x} "
            f"expected 0x{beat.index:07x}")
        assert got_last == int(beat.last), f"cycle {self.cycle}: out_last {got_last} expected {int(beat.last)}"
        self.latencies[self.advances + 1 - beat.entered] += 1
        self.checked += 1

        # the four planes of an atom sum to its charge
        total, planes = self.atom_sums.pop(beat.atom.serial, (0, 0))
        total += sum(spread.unpack_values(got_data))
        planes += 1
        if planes == 4:
            assert total == beat.atom.charge * ONE, f"{beat.atom}: planes sum to {total}"
        else:
            self.atom_sums[beat.atom.serial] = (total, planes)

    async def run(self, beats, stall_rate=0.0, flush_rate=0.0, gap_rate=0.0):
        """Offer beats in order, each held until an advancing cycle takes it,
        with idle cycles between any two beats at gap_rate. After a flush the
        planes of an atom that has entered in part are not offered."""
        pending = deque(beats)
        while pending:
            advance = int(self.rng.random() >= stall_rate)
            flush = int(self.rng.random() < flush_rate)
            if not flush and self.rng.random() < gap_rate:
                await self.step(advance=advance)
                continue
            if await self.step(pending[0], advance, flush):
                pending.popleft()
            elif flush:
                while pending and pending[0].plane != 0:
                    pending.popleft()

    async def drain(self, stall_rate=0.0):
        waited = 0
        while self.in_flight:
            await self.step(advance=int(self.rng.random() >= stall_rate))
            waited += 1
            assert waited < DRAIN_LIMIT * (1 + 4 * stall_rate), f"{len(self.in_flight)} beats never left"
        await self.step()

    def latency(self):
        assert len(self.latencies) == 1, f"latency in advancing cycles varies: {dict(self.latencies)}"
        return next(iter(self.latencies))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_corners(dut):
    """Fractions 0 and 2^32 - 1, T at 0, below 0.036, 2^15 - 1 and 2^15, grid
    sizes 8, 13, 511 and 512, and the edge charges, one beat per cycle."""
    bench = CalcBench(dut, seed=0x5C01)
    await bench.begin()
    beats = []
    atoms = corner_atoms(bench.rng)
    for n, atom in enumerate(atoms):
        beats += atom_beats(atom, last=n == len(atoms) - 1)
    await bench.run(beats)
    await bench.drain()
    assert bench.checked == len(beats)
    dut._log.info("corner beats %d, latency %d advancing cycles", bench.checked, bench.latency())


@cocotb.test()
async def test_random_with_stalls(dut):
    """A few thousand random beats with advance low at random and idle gaps."""
    bench = CalcBench(dut, seed=0x5C02)
    await bench.begin()
    rng = bench.rng
    total = 0
    for burst in range(16):
        atoms = [random_atom(rng) for _ in range(rng.randint(20, 60))]
        beats = []
        for n, atom in enumerate(atoms):
            beats += atom_beats(atom, last=n == len(atoms) - 1)
        await bench.run(beats, stall_rate=(0.0, 0.1, 0.5, 0.9)[burst % 4])
        total += len(beats)
        for _ in range(rng.randint(0, 4)):
            await bench.step(advance=rng.getrandbits(1))
    await bench.drain(stall_rate=0.3)
    assert bench.checked == total and total >= 2000
    dut._log.info("random beats %d, latency %d advancing cycles", bench.checked, bench.latency())


@cocotb.test()
async def test_gaps_and_last(dut):
    """Idle advancing cycles between any two beats, also inside an atom, and
    any last flag on any plane: an atom's weights are formed once and held
    from its plane 0 to its plane 3."""
    bench = CalcBench(dut, seed=0x5C03)
    await bench.begin()
    rng = bench.rng
    beats = []
    for _ in range(150):
        atom = random_atom(rng, edge_rate=0.5)
        beats += [Beat(atom, plane, bool(rng.getrandbits(1))) for plane in range(4)]
    await bench.run(beats, stall_rate=0.2, gap_rate=0.3)
    await bench.drain()
    assert bench.checked == len(beats)


@cocotb.test()
async def test_flush(dut):
    """Flush pulses with beats in every stage, with advance high and low: no
    beat from before a flush leaves after it, busy falls at once, and the
    beats after it are exact."""
    bench = CalcBench(dut, seed=0x5C04)
    await bench.begin()
    rng = bench.rng
    total = 0
    for trial in range(40):
        atoms = [random_atom(rng) for _ in range(rng.randint(1, 12))]
        beats = [beat for atom in atoms for beat in atom_beats(atom)]
        cut = rng.randrange(1, len(beats) + 1)
        await bench.run(beats[:cut], stall_rate=rng.choice((0.0, 0.3)))
        in_flight = len(bench.in_flight)
        await bench.step(advance=rng.getrandbits(1), flush=1)
        await bench.step(advance=0)
        await bench.step(advance=1)
        total += cut - in_flight
        if trial % 4 == 0:
            # flushes on consecutive cycles and one on an empty pipeline
            await bench.step(flush=1)
            await bench.step(advance=0, flush=1)
    await bench.run([beat for atom in [random_atom(rng) for _ in range(20)] for beat in atom_beats(atom)],
                    stall_rate=0.2)
    await bench.drain()
    assert bench.checked == total + 80
    assert bench.flushed >= 40, f"only {bench.flushed} beats were in flight at the flushes"
    dut._log.info("beats checked %d, flushed %d", bench.checked, bench.flushed)


@cocotb.test()
async def test_flush_in_traffic(dut):
    """Random flush pulses while beats stream in with stalls."""
    bench = CalcBench(dut, seed=0x5C05)
    await bench.begin()
    rng = bench.rng
    atoms = [random_atom(rng) for _ in range(300)]
    beats = [beat for atom in atoms for beat in atom_beats(atom)]
    await bench.run(beats, stall_rate=0.2, flush_rate=0.03)
    await bench.drain()
    assert bench.flushed >= 20 and bench.checked >= 600
    dut._log.info("beats checked %d, flushed %d", bench.checked, bench.flushed)


@cocotb.test()
async def test_flush_with_input(dut):
    """A beat offered in the flush cycle does not enter, since flush clears
    every valid bit."""
    bench = CalcBench(dut, seed=0x5C06)
    await bench.begin()
    rng = bench.rng
    for _ in range(20):
        await bench.run(atom_beats(random_atom(rng)))
        await FallingEdge(dut.clk)
        bench.drive_beat(atom_beats(random_atom(rng))[0])
        dut.advance.value = 1
        dut.flush.value = 1
        await ReadOnly()
        bench.in_flight.clear()
        for _ in range(DRAIN_LIMIT // 4):
            await bench.step(advance=1)
        await bench.run(atom_beats(random_atom(rng)))
        await bench.drain()
    assert bench.checked >= 20 * 4


@cocotb.test()
async def test_reset_mid_stream(dut):
    """Reset with beats in flight empties the pipeline, and a beat in the
    first cycle after reset is exact."""
    bench = CalcBench(dut, seed=0x5C07)
    await bench.begin()
    rng = bench.rng
    for trial in range(10):
        beats = [beat for atom in [random_atom(rng) for _ in range(6)] for beat in atom_beats(atom)]
        await bench.run(beats[:rng.randrange(2, len(beats))], stall_rate=0.2)
        for _ in range(rng.randint(1, 3)):
            await bench.step(advance=rng.getrandbits(1), rst_n=0)
        await bench.run(atom_beats(random_atom(rng)))
        await bench.drain()
    assert bench.checked >= 40


@cocotb.test()
async def test_flush_then_atom(dut):
    """A flush with an atom's planes at every position of the pipeline, after
    a whole atom or a part of one, and the next atom's plane 0 offered in the
    cycle after the flush."""
    bench = CalcBench(dut, seed=0x5C08)
    await bench.begin()
    rng = bench.rng
    offered = 0
    for wait in range(18):
        for cut in range(1, 5):
            beats = atom_beats(random_atom(rng)) + atom_beats(random_atom(rng))[:cut]
            await bench.run(beats)
            for _ in range(wait):
                await bench.step(advance=1)
            await bench.step(advance=rng.getrandbits(1), flush=1)
            await bench.run(atom_beats(random_atom(rng)))
            offered += len(beats) + 4
    await bench.drain()
    assert bench.checked == offered - bench.flushed
    assert bench.flushed >= 200, f"only {bench.flushed} beats were in flight at the flushes"
    dut._log.info("beats checked %d, flushed %d", bench.checked, bench.flushed)
