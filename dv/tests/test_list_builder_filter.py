# =============================================================================
# test_list_builder_filter.py : list builder filter lanes against the model
# =============================================================================

import math
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from vmd_model.build import filter_distances, filter_pass, filter_r2, filter_setup, filter_vector
from vmd_model.defs import read_defs

D = read_defs()
POS_W = D["POS_W"]
POS_MASK = (1 << POS_W) - 1
LANE_POS_W = 3 * POS_W
LB_TAG_W = D["LB_TAG_W"]
FILT_LAT = D["FILT_LAT"]
HALF = 1 << (POS_W - 1)

# The filter's setup bound: the walker's first chunk comes at least this many
# cycles after start.
SETUP_BOUND = 8

# Register stages inside a lane of the b and a shift decisions and of r2,
# counted from the chunk's own cycle. The bench reads them there for a finer
# check than the pass bit and to count the shifts its stimulus reached.
B_SHIFT_STAGE = 4
A_SHIFT_STAGE = 5
R2_STAGE = 8

# Fraction differences that meet the 16-bit truncation and the half box
EDGE_DIFFS = (0, 1, 0xFFFF, 0x10000, 0x10001, HALF - 1, HALF, HALF + 1, POS_MASK,
              POS_MASK - 0xFFFF, POS_MASK - 0x10000)


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def image32(value):
    return value & POS_MASK


def pack_pos(pos):
    return pos[0] | (pos[1] << POS_W) | (pos[2] << (2 * POS_W))


def offset_pos(pos, offsets):
    return tuple((p - o) & POS_MASK for p, o in zip(pos, offsets))


# -----------------------------------------------------------------------------
# Boxes and cutoffs
# -----------------------------------------------------------------------------
def random_length(rng, bits):
    return rng.randrange(1 << (bits - 1), 1 << bits) if bits > 0 else 0


def random_box(rng, kind):
    """Register images (ax, by, cz, bx, cx, cy) of one box kind."""
    if kind == "raw":
        return tuple(rng.getrandbits(32) for _ in range(6))
    if kind == "tiny":
        # Half of them OR to 0 or 1, which takes the largest shift
        values = (0, 1, POS_MASK) if rng.random() < 0.5 else (0, 1, 2, 3, 7, POS_MASK)
        return tuple(rng.choice(values) if index >= 3 else rng.choice(values[:-1])
                     for index in range(6))
    if kind == "huge":
        ax, by, cz = (POS_MASK - rng.randrange(1 << 12) for _ in range(3))
        tilt = [rng.choice((HALF, HALF - 1, rng.getrandbits(32))) for _ in range(3)]
        return (ax, by, cz, *tilt)
    bits = rng.randint(2, 32)
    ax = random_length(rng, bits)
    by = random_length(rng, max(1, bits - rng.randrange(3)))
    cz = random_length(rng, max(1, bits - rng.randrange(3)))
    if kind == "ortho":
        return (ax, by, cz, 0, 0, 0)
    if kind == "limit":
        bx = rng.choice((1, -1)) * (ax // 2)
        cx = rng.choice((1, -1)) * (ax // 2)
        cy = rng.choice((1, -1)) * (by // 2)
    else:
        bx = rng.randint(-(ax // 2), ax // 2)
        cx = rng.randint(-(ax // 2), ax // 2)
        cy = rng.randint(-(by // 2), by // 2)
    return (ax, by, cz, image32(bx), image32(cx), image32(cy))


def cutoff_for(rng, box6, fraction=None):
    """LIST_CUTOFF2 whose threshold is a random fraction of the smallest box
    value in filter units, or one of the extreme register values."""
    if fraction is None and rng.random() < 0.08:
        return rng.choice((0, 1, 2, POS_MASK, rng.getrandbits(32)))
    fc = filter_setup(box6, 0)
    lengths = [value for value in fc.mag16[:3] if value > 0] or [1]
    if fraction is None:
        fraction = rng.uniform(0.02, 0.6)
    target = int((fraction * min(lengths)) ** 2)
    exponent = 2 * fc.sh - D["FILT_CUT_BIAS"]
    cutoff = target >> exponent if exponent >= 0 else target << -exponent
    return min(max(cutoff, 1), POS_MASK)


# -----------------------------------------------------------------------------
# Pairs
# -----------------------------------------------------------------------------
def random_pos_i(rng):
    kind = rng.randrange(4)
    if kind == 0:
        # Beside the periodic boundary
        return tuple(rng.choice((rng.randrange(1 << 20), POS_MASK - rng.randrange(1 << 20)))
                     for _ in range(3))
    return tuple(rng.getrandbits(32) for _ in range(3))


def near_pair(rng, fc, pos_i, reach=1.6):
    """j within about reach times the cutoff along each axis."""
    offsets = []
    scale = math.sqrt(max(fc.thr, 1))
    for axis in range(3):
        length = max(fc.mag16[axis], 1)
        span = min(reach * scale / length, 0.5)
        offsets.append(int(rng.uniform(-span, span) * (1 << 32)))
    return offset_pos(pos_i, offsets)


def edge_pair(rng, pos_i):
    return offset_pos(pos_i, [rng.choice(EDGE_DIFFS) for _ in range(3)])


def crossing_pairs(fc, pos_i, start, end, steps=1 << 20):
    """Two j positions one step apart on the segment from start to end, on
    which the model's result differs, found by bisection. None when the ends
    give the same result."""
    offsets = [signed32((s - e) & POS_MASK) for s, e in zip(start, end)]

    def pos_at(step):
        return offset_pos(start, [(value * step) // steps for value in offsets])

    low, high = 0, steps
    low_pass = filter_pass(fc, pos_i, pos_at(low))
    if filter_pass(fc, pos_i, pos_at(high)) == low_pass:
        return None
    while high - low > 1:
        middle = (low + high) // 2
        if filter_pass(fc, pos_i, pos_at(middle)) == low_pass:
            low = middle
        else:
            high = middle
    return pos_at(low), pos_at(high)


def boundary_pairs(rng, fc, pos_i):
    """Threshold crossing on a random ray from i."""
    direction = [rng.randrange(-HALF, HALF) for _ in range(3)]
    if rng.random() < 0.5:
        scale = rng.choice((0.02, 0.1, 0.3))
        direction = [int(value * scale) for value in direction]
    return crossing_pairs(fc, pos_i, pos_i, offset_pos(pos_i, direction))


def far_crossing_pairs(rng, fc, pos_i, tries=16):
    """Threshold crossing between two random far positions, one passed and
    one not, so that the crossing often lies where the shifts act."""
    ends = {}
    for _ in range(tries):
        pos_j = tuple(rng.getrandbits(32) for _ in range(3))
        ends.setdefault(filter_pass(fc, pos_i, pos_j), pos_j)
        if len(ends) == 2:
            return crossing_pairs(fc, pos_i, ends[True], ends[False])
    return None


def half_box_tie(rng, fc, pos_i, sign, tries=64):
    """A j position whose y component before the b shift is exactly sign
    times the half box, so that the strict compare keeps it, or None.

    The y term alone and the z term alone are read from the model's vector
    with the other axis at zero, where neither shift acts."""
    half_b = fc.by << 12
    unit = 1 << 16

    def y_only(steps_y, steps_z):
        pos_j = offset_pos(pos_i, (0, steps_y * unit, steps_z * unit))
        return filter_vector(fc, pos_i, pos_j)[1]

    if sign < 0 and rng.random() < 0.5:
        # The half-box difference itself: y term -half_b, z term zero
        return offset_pos(pos_i, (rng.randrange(-HALF // 4, HALF // 4), HALF, rng.randrange(unit)))
    for _ in range(tries):
        steps_y = sign * rng.randrange((HALF // unit) - 2048, HALF // unit)
        needed = sign * half_b - y_only(steps_y, 0)
        if abs(needed) > half_b:
            continue
        # z term over steps of one sign is monotonic in the step count
        for direction in (1, -1):
            low, high = 0, HALF // unit - 1
            if (y_only(0, direction * high) - needed) * (y_only(0, 0) - needed) > 0:
                continue
            rising = y_only(0, direction * high) > y_only(0, 0)
            while high - low > 1:
                middle = (low + high) // 2
                value = y_only(0, direction * middle)
                if (value < needed) == rising:
                    low = middle
                else:
                    high = middle
            for steps in (low, high):
                steps_z = direction * steps
                if y_only(0, steps_z) == needed:
                    return offset_pos(pos_i, (rng.randrange(-HALF // 4, HALF // 4),
                                              steps_y * unit, steps_z * unit))
    return None


def threshold_pair(fc, pos_i, target, x_tries=160):
    """A j position whose model r2 equals target. The x step is found by
    bisection, then for each x step below it the y step by bisection, with a
    few z steps on top. None when none was found."""
    unit = 1 << 16
    limit = HALF // unit

    def r2_at(steps_x, steps_y, steps_z):
        return filter_r2(fc, pos_i, offset_pos(pos_i, (steps_x * unit, steps_y * unit, steps_z * unit)))

    def largest_below(evaluate):
        low, high = 0, limit
        if evaluate(high) <= target:
            return high
        while high - low > 1:
            middle = (low + high) // 2
            if evaluate(middle) <= target:
                low = middle
            else:
                high = middle
        return low

    if r2_at(limit, 0, 0) < target or target < 0:
        return None
    top_x = largest_below(lambda steps: r2_at(steps, 0, 0))
    for steps_x in range(top_x, max(top_x - x_tries, -1), -1):
        steps_y = largest_below(lambda steps: r2_at(steps_x, steps, 0))
        for near_y in (steps_y, steps_y - 1, steps_y - 2):
            for steps_z in range(0, 6):
                if near_y >= 0 and r2_at(steps_x, near_y, steps_z) == target:
                    return offset_pos(pos_i, (steps_x * unit, near_y * unit, steps_z * unit))
    return None


def mixed_pairs(rng, fc, pos_i, count):
    """Candidates of one i atom: near, far, edge and threshold-crossing pairs."""
    pairs = []
    while len(pairs) < count:
        kind = rng.random()
        if kind < 0.45:
            pairs.append(near_pair(rng, fc, pos_i))
        elif kind < 0.6:
            pairs.append(tuple(rng.getrandbits(32) for _ in range(3)))
        elif kind < 0.7:
            pairs.append(edge_pair(rng, pos_i))
        else:
            found = boundary_pairs(rng, fc, pos_i)
            if found is None:
                pairs.append(near_pair(rng, fc, pos_i, reach=1.05))
            else:
                pairs.extend(found)
    return pairs[:count]


# -----------------------------------------------------------------------------
# Chunks
# -----------------------------------------------------------------------------
class Chunk:
    """One walker cycle: candidates by lane, an optional i load and i_first."""

    def __init__(self, lanes=None, load=None, first=False, tag=0):
        self.lanes = lanes or {}
        self.load = load
        self.first = first
        self.tag = tag


def atom_chunks(rng, num_banks, atoms, own_load_rate=0.3):
    """Chunks for a run of i atoms, each given as (pos_i, [pos_j, ...]).

    Every atom gets its load on an earlier chunk: on the last chunk of the atom
    before it when a bank is free there, else on a chunk of its own. Every atom
    gets at least one chunk, the first marked i_first."""
    chunks = []
    pending_load = atoms[0][0] if atoms else None
    chunks.append(Chunk(load=(rng.randrange(num_banks), pending_load), tag=rng.getrandbits(LB_TAG_W)))
    for index, (pos_i, pairs) in enumerate(atoms):
        atom_chunks_list = []
        remaining = list(pairs)
        while True:
            size = min(len(remaining), rng.randint(1, num_banks))
            banks = rng.sample(range(num_banks), size)
            lanes = {bank: remaining.pop() for bank in banks}
            atom_chunks_list.append(Chunk(lanes=lanes, tag=rng.getrandbits(LB_TAG_W)))
            if not remaining:
                break
        atom_chunks_list[0].first = True
        if index + 1 < len(atoms):
            next_pos = atoms[index + 1][0]
            last = atom_chunks_list[-1]
            free = [bank for bank in range(num_banks) if bank not in last.lanes]
            if free and rng.random() >= own_load_rate:
                last.load = (rng.choice(free), next_pos)
            else:
                atom_chunks_list.append(Chunk(load=(rng.randrange(num_banks), next_pos),
                                              tag=rng.getrandbits(LB_TAG_W)))
        chunks.extend(atom_chunks_list)
    return chunks


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class FilterBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = len(dut.in_lane_valid)
        try:
            self.filter = dut.u_filter
        except AttributeError:
            self.filter = dut
        self.pending = deque([None] * FILT_LAT)
        self.lane_history = deque([({}, None)] * R2_STAGE, maxlen=R2_STAGE)
        self.fc = None
        self.next_i = None
        self.current_i = None
        self.probe_shifts = False
        self.probe_r2 = True
        self.r2_checked = 0
        self.shifts = Counter()
        self.checked = 0
        self.passed = 0
        self.failed = 0
        self.cycle = 0

    async def begin(self):
        Clock(self.dut.clk, 2500, unit="ps").start()
        self.drive_idle()
        self.dut.rst_n.value = 0
        self.dut.start.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def drive_idle(self):
        """Idle inputs carry random values, which the filter must ignore."""
        dut = self.dut
        rng = self.rng
        dut.in_valid.value = 0
        dut.in_lane_valid.value = rng.getrandbits(self.num_banks)
        dut.in_ipos_load.value = rng.getrandbits(1)
        dut.in_ipos_bank.value = rng.randrange(self.num_banks)
        dut.in_i_first.value = rng.getrandbits(1)
        dut.in_tag.value = rng.getrandbits(LB_TAG_W)
        dut.bank_pos.value = rng.getrandbits(self.num_banks * LANE_POS_W)

    def drive_box(self, box6, cutoff):
        dut = self.dut
        for name, value in zip(("box_x", "box_y", "box_z", "box_bx", "box_cx", "box_cy"), box6):
            getattr(dut, name).value = value
        dut.list_cutoff2.value = cutoff

    def check_outputs(self):
        dut = self.dut
        expected = self.pending.popleft()
        valid = dut.out_valid.value
        passes = dut.out_pass.value
        assert valid.is_resolvable and passes.is_resolvable, (
            f"cycle {self.cycle}: unknown output valid {valid} pass {passes}"
        )
        if expected is None:
            assert int(valid) == 0 and int(passes) == 0, (
                f"cycle {self.cycle}: output valid {int(valid)} pass {int(passes):x} with no chunk"
            )
            return
        mask, tag, lanes = expected
        assert int(valid) == 1, f"cycle {self.cycle}: chunk result missing"
        got_tag = int(dut.out_tag.value)
        assert got_tag == tag, f"cycle {self.cycle}: tag {got_tag:x}, expected {tag:x}"
        got = int(passes)
        for bank in range(self.num_banks):
            got_bit = (got >> bank) & 1
            want_bit = (mask >> bank) & 1
            if got_bit != want_bit:
                pos_i, pos_j = lanes[bank] if bank in lanes else (None, None)
                detail = ""
                if pos_i is not None:
                    detail = (f" i {[hex(v) for v in pos_i]} j {[hex(v) for v in pos_j]}"
                              f" r2 {filter_r2(self.fc, pos_i, pos_j)} thr {self.fc.thr}")
                raise AssertionError(
                    f"cycle {self.cycle} lane {bank}: pass {got_bit}, expected {want_bit}{detail}"
                )
        self.checked += len(lanes)
        self.passed += bin(mask).count("1")
        self.failed += len(lanes) - bin(mask).count("1")

    def check_r2(self):
        """r2 of every valid lane against the model's filter_r2."""
        lanes, fc = self.lane_history[-R2_STAGE]
        for bank, (pos_i, pos_j) in lanes.items():
            got = self.filter.g_lane[bank].u_lane.r2_reg.value
            want = filter_r2(fc, pos_i, pos_j)
            assert got.is_resolvable and int(got) == want, (
                f"cycle {self.cycle} lane {bank}: r2 {got}, expected {want}"
                f" for i {[hex(v) for v in pos_i]} j {[hex(v) for v in pos_j]}"
            )
            self.r2_checked += 1

    def sample_shifts(self):
        """Count the b and a shifts of valid lanes, to show that the stimulus
        reached them."""
        b_lanes, fc = self.lane_history[-B_SHIFT_STAGE]
        a_lanes, _ = self.lane_history[-A_SHIFT_STAGE]
        tilt_neg = fc is not None and fc.sign[3] == 1
        for bank in range(self.num_banks):
            lane = self.filter.g_lane[bank].u_lane
            if bank in b_lanes:
                above = int(lane.b_above_reg.value)
                below = int(lane.b_below_reg.value)
                if above:
                    self.shifts["b down"] += 1
                if below:
                    self.shifts["b up"] += 1
                if (above or below) and tilt_neg:
                    self.shifts["b with negative bx"] += 1
            if bank in a_lanes:
                if int(lane.a_above_reg.value):
                    self.shifts["a down"] += 1
                if int(lane.a_below_reg.value):
                    self.shifts["a up"] += 1

    def check_setup(self):
        """Normalized box values and threshold against the model's setup."""
        fc = self.fc
        norm = int(self.filter.norm.value)
        norm_neg = int(self.filter.norm_neg.value)
        threshold = int(self.filter.threshold_reg.value)
        got = tuple((norm >> (16 * index)) & 0xFFFF for index in range(6))
        signs = tuple((norm_neg >> index) & 1 for index in range(6))
        assert got == fc.mag16, f"normalized box {got}, expected {fc.mag16}"
        assert signs == fc.sign, f"box signs {signs}, expected {fc.sign}"
        assert threshold == fc.thr, f"threshold {threshold}, expected {fc.thr}"

    async def step(self, chunk=None, rst_n=1, start=False, idle_first=None):
        """One cycle. An idle cycle may force in_i_first, which the filter
        must ignore without in_valid."""
        dut = self.dut
        self.check_outputs()
        if self.probe_r2:
            self.check_r2()
        if self.probe_shifts:
            self.sample_shifts()
        self.drive_idle()
        if idle_first is not None:
            dut.in_i_first.value = idle_first
            dut.in_ipos_load.value = idle_first
        dut.rst_n.value = rst_n
        dut.start.value = int(start)
        expected = None
        if chunk is not None:
            expected = self.drive_chunk(chunk, track=bool(rst_n))
        if not rst_n:
            # Chunks in flight and in the reset cycle are dropped.
            self.pending = deque([None] * (FILT_LAT - 1))
            self.next_i = None
            self.current_i = None
            expected = None
        self.pending.append(expected)
        self.lane_history.append((expected[2] if expected else {}, self.fc))
        self.cycle += 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    def drive_chunk(self, chunk, track=True):
        """Drive one chunk. With track the bench follows its i position and
        returns the expected result, otherwise (in reset) it only drives."""
        dut = self.dut
        rng = self.rng
        positions = [rng.getrandbits(LANE_POS_W) for _ in range(self.num_banks)]
        mask_in = 0
        pos_i = None
        if track:
            if chunk.first:
                assert self.next_i is not None, "i_first with no loaded i position"
                pos_i = self.next_i
                self.current_i = pos_i
            else:
                pos_i = self.current_i
            assert pos_i is not None or not chunk.lanes, "candidates with no i atom"
        expected_mask = 0
        lanes = {}
        for bank, pos_j in chunk.lanes.items():
            positions[bank] = pack_pos(pos_j)
            mask_in |= 1 << bank
            if track:
                lanes[bank] = (pos_i, pos_j)
                if filter_pass(self.fc, pos_i, pos_j):
                    expected_mask |= 1 << bank
        if chunk.load is not None:
            bank, pos = chunk.load
            assert bank not in chunk.lanes
            positions[bank] = pack_pos(pos)
            if track:
                self.next_i = pos
        dut.in_valid.value = 1
        dut.in_lane_valid.value = mask_in
        dut.in_ipos_load.value = int(chunk.load is not None)
        dut.in_ipos_bank.value = chunk.load[0] if chunk.load is not None else rng.randrange(self.num_banks)
        dut.in_i_first.value = int(chunk.first)
        dut.in_tag.value = chunk.tag
        dut.bank_pos.value = sum(value << (bank * LANE_POS_W) for bank, value in enumerate(positions))
        return expected_mask, chunk.tag, lanes

    async def drain(self):
        for _ in range(FILT_LAT + 1):
            await self.step()

    async def setup(self, box6, cutoff, wait=SETUP_BOUND, scramble=True):
        """Start a build on an empty filter. The box inputs are then scrambled,
        because the filter must hold the values sampled at start."""
        self.drive_box(box6, cutoff)
        self.fc = filter_setup(box6, cutoff)
        self.next_i = None
        self.current_i = None
        await self.step(start=True)
        if scramble:
            self.drive_box([self.rng.getrandbits(32) for _ in range(6)], self.rng.getrandbits(32))
        for _ in range(wait - 1):
            await self.step()
        self.check_setup()

    async def run(self, chunks, gap_rate=0.0):
        for chunk in chunks:
            while self.rng.random() < gap_rate:
                await self.step()
            await self.step(chunk)

    def random_atoms(self, count, max_pairs):
        atoms = []
        for _ in range(count):
            pos_i = random_pos_i(self.rng)
            size = self.rng.choice((0, 1, self.rng.randint(1, max_pairs)))
            atoms.append((pos_i, mixed_pairs(self.rng, self.fc, pos_i, size)))
        return atoms


BOX_KINDS = ("ortho", "skew", "limit", "huge", "tiny", "raw")


async def run_random(dut, seed, builds, atoms_per_build):
    bench = FilterBench(dut, seed)
    await bench.begin()
    kinds = Counter()
    sh_values = set()
    for build in range(builds):
        kind = BOX_KINDS[build % len(BOX_KINDS)]
        box6 = random_box(bench.rng, kind)
        cutoff = cutoff_for(bench.rng, box6)
        await bench.setup(box6, cutoff)
        kinds[kind] += 1
        sh_values.add(bench.fc.sh)
        atoms = bench.random_atoms(atoms_per_build, 3 * bench.num_banks)
        chunks = atom_chunks(bench.rng, bench.num_banks, atoms)
        await bench.run(chunks, gap_rate=bench.rng.choice((0.0, 0.1, 0.4)))
        await bench.drain()
    return bench, kinds, sh_values


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_random_builds(dut):
    """Random boxes of every kind, mixed pairs, masks, gaps and i switches."""
    bench, kinds, sh_values = await run_random(dut, seed=0xF17, builds=60, atoms_per_build=16)
    assert bench.passed > 1000 and bench.failed > 1000, (
        f"{bench.passed} passed and {bench.failed} failed lanes"
    )
    assert len(sh_values) >= 8, f"only shifts {sorted(sh_values)}"
    assert 0 in sh_values and 31 in sh_values, f"shifts {sorted(sh_values)}"
    assert bench.r2_checked == bench.checked
    dut._log.info("%d lanes checked, %d passed, shifts %s, boxes %s",
                  bench.checked, bench.passed, sorted(sh_values), dict(kinds))


@cocotb.test()
async def test_shift_range(dut):
    """Orthorhombic boxes of every shift from 0 to 31 with near pairs."""
    bench = FilterBench(dut, seed=0xF18)
    await bench.begin()
    seen = set()
    for bits in range(33, -1, -1):
        length = POS_MASK if bits == 33 else random_length(bench.rng, bits)
        box6 = (length, max(length >> 1, 1 if bits else 0), length, 0, 0, 0)
        await bench.setup(box6, cutoff_for(bench.rng, box6, fraction=0.3))
        seen.add(bench.fc.sh)
        atoms = []
        for _ in range(3):
            pos_i = random_pos_i(bench.rng)
            atoms.append((pos_i, [near_pair(bench.rng, bench.fc, pos_i) for _ in range(bench.num_banks)]))
        await bench.run(atom_chunks(bench.rng, bench.num_banks, atoms))
        await bench.drain()
    assert seen == set(range(32)), f"shifts {sorted(set(range(32)) - seen)} missing"


@cocotb.test()
async def test_threshold_exact(dut):
    """Pairs whose model r2 is exactly thr - 1, thr and thr + 1."""
    bench = FilterBench(dut, seed=0xF19)
    await bench.begin()
    found = Counter()
    for build in range(16):
        kind = ("ortho", "skew", "limit")[build % 3]
        box6 = random_box(bench.rng, kind)
        while filter_setup(box6, 0).sh > 20:
            box6 = random_box(bench.rng, kind)
        cutoff = cutoff_for(bench.rng, box6, fraction=bench.rng.uniform(0.1, 0.45))
        await bench.setup(box6, cutoff)
        atoms = []
        for _ in range(4):
            pos_i = random_pos_i(bench.rng)
            pairs = []
            for delta in (-1, 0, 1) * 3:
                pos_j = threshold_pair(bench.fc, pos_i, bench.fc.thr + delta)
                if pos_j is not None:
                    pairs.append(pos_j)
                    found[delta] += 1
            atoms.append((pos_i, pairs))
        await bench.run(atom_chunks(bench.rng, bench.num_banks, atoms), gap_rate=0.1)
        await bench.drain()
    dut._log.info("threshold pairs found: %s", dict(found))
    assert all(found[delta] >= 20 for delta in (-1, 0, 1)), f"threshold pairs {dict(found)}"


@cocotb.test()
async def test_shifts(dut):
    """Skewed boxes within and at the skew limits, and raw registers, with
    pairs that need the b shift, the a shift or both, in both directions."""
    bench = FilterBench(dut, seed=0xF1A)
    await bench.begin()
    bench.probe_shifts = True
    for build in range(24):
        kind = ("limit", "skew", "raw")[build % 3]
        box6 = random_box(bench.rng, kind)
        if build % 2 == 0:
            # Negative off-diagonals on every other build
            box6 = box6[:3] + tuple(image32(-abs(signed32(value))) for value in box6[3:])
        cutoff = cutoff_for(bench.rng, box6, fraction=bench.rng.choice((0.3, 0.5, 0.7, 0.9, 1.5)))
        await bench.setup(box6, cutoff)
        atoms = []
        for _ in range(4):
            pos_i = random_pos_i(bench.rng)
            pairs = []
            while len(pairs) < 2 * bench.num_banks:
                # Far pairs reach the half box on every axis, and crossings
                # between two far positions often lie where the shifts act.
                kind = bench.rng.random()
                crossing = None
                if kind < 0.3:
                    pairs.append(tuple(bench.rng.getrandbits(32) for _ in range(3)))
                elif kind < 0.5:
                    crossing = boundary_pairs(bench.rng, bench.fc, pos_i)
                else:
                    crossing = far_crossing_pairs(bench.rng, bench.fc, pos_i)
                if crossing is not None:
                    pairs.extend(crossing)
            atoms.append((pos_i, pairs))
        await bench.run(atom_chunks(bench.rng, bench.num_banks, atoms), gap_rate=0.05)
        await bench.drain()
    dut._log.info("shifts on valid lanes: %s", dict(bench.shifts))
    for name in ("b down", "b up", "a down", "a up", "b with negative bx"):
        assert bench.shifts[name] >= 10, f"{name} seen {bench.shifts[name]} times"


@cocotb.test()
async def test_i_switch(dut):
    """Back-to-back i atoms: loads on the chunk right before i_first, loads on
    the first chunk of the atom before, own-cycle loads and atoms without
    candidates."""
    bench = FilterBench(dut, seed=0xF1B)
    await bench.begin()
    box6 = random_box(bench.rng, "skew")
    await bench.setup(box6, cutoff_for(bench.rng, box6, fraction=0.4), wait=SETUP_BOUND)
    rng = bench.rng
    num_banks = bench.num_banks

    # One-chunk atoms, each carrying the next atom's load
    atoms = []
    for _ in range(24):
        pos_i = random_pos_i(rng)
        size = rng.randint(0, num_banks - 1)
        atoms.append((pos_i, [near_pair(rng, bench.fc, pos_i) for _ in range(size)]))
    chunks = atom_chunks(rng, num_banks, atoms, own_load_rate=0.0)
    loads_with_first = sum(1 for chunk in chunks if chunk.first and chunk.load is not None)
    assert loads_with_first >= 12
    await bench.run(chunks)

    # Own-cycle loads right before each first chunk, and atoms with no lanes
    atoms = []
    for index in range(16):
        pos_i = random_pos_i(rng)
        size = 0 if index % 4 == 0 else rng.randint(1, 3 * num_banks)
        atoms.append((pos_i, [near_pair(rng, bench.fc, pos_i) for _ in range(size)]))
    await bench.run(atom_chunks(rng, num_banks, atoms, own_load_rate=1.0))

    # A load for the next atom leaves the current position in use until the
    # next atom's first chunk, also across idle cycles that show i_first.
    pos_old = random_pos_i(rng)
    await bench.step(Chunk(load=(0, pos_old), tag=1))
    await bench.step(Chunk(lanes={1: near_pair(rng, bench.fc, pos_old)}, first=True, tag=2))
    for trial in range(8):
        pos_new = random_pos_i(rng)
        load_bank = rng.randrange(num_banks)
        others = [bank for bank in range(num_banks) if bank != load_bank]
        await bench.step(Chunk(lanes={others[0]: near_pair(rng, bench.fc, pos_old)},
                               load=(load_bank, pos_new), tag=3))
        for _ in range(rng.randint(1, 3)):
            await bench.step(idle_first=1)
        await bench.step(Chunk(lanes={bank: near_pair(rng, bench.fc, pos_old)
                                      for bank in range(num_banks)}, tag=4))
        await bench.step(idle_first=1)
        await bench.step(Chunk(lanes={bank: near_pair(rng, bench.fc, pos_new)
                                      for bank in range(num_banks)}, first=True, tag=5))
        pos_old = pos_new
    await bench.drain()
    assert bench.checked > 200


@cocotb.test()
async def test_reset_mid_stream(dut):
    """Reset in mid-stream and during setup, with a load or a start in the
    first cycle after each reset."""
    bench = FilterBench(dut, seed=0xF1C)
    await bench.begin()
    rng = bench.rng
    for trial in range(12):
        box6 = random_box(rng, BOX_KINDS[trial % len(BOX_KINDS)])
        cutoff = cutoff_for(rng, box6)
        if trial % 4 == 3:
            # Reset during the setup cycles, then a fresh start
            bench.drive_box(box6, cutoff)
            await bench.step(start=True)
            await bench.step(rst_n=0)
            bench.drive_box([rng.getrandbits(32) for _ in range(6)], rng.getrandbits(32))
        await bench.setup(box6, cutoff)
        atoms = bench.random_atoms(16, 2 * bench.num_banks)
        chunks = atom_chunks(rng, bench.num_banks, atoms)
        cut = rng.randrange(len(chunks) // 2, len(chunks))
        await bench.run(chunks[:cut], gap_rate=0.1)
        for _ in range(rng.randint(1, 3)):
            await bench.step(chunks[cut], rst_n=0)
        if trial % 2 == 0:
            # A load chunk in the first cycle after reset, whose result
            # comes out with no lane passed
            await bench.step(Chunk(load=(rng.randrange(bench.num_banks), random_pos_i(rng)),
                                   tag=rng.getrandbits(LB_TAG_W)))
            await bench.drain()
        # After the other trials the next start falls in the first cycle
        # after reset.
    await bench.drain()
    assert bench.checked > 200


@cocotb.test()
async def test_tight_setup(dut):
    """A chunk in the first cycle that the filter's own setup bound allows,
    and builds back to back with different boxes."""
    bench = FilterBench(dut, seed=0xF1D)
    await bench.begin()
    setup_cycles = int(bench.filter.SETUP_LAT.value)
    assert 1 <= setup_cycles <= SETUP_BOUND
    for build in range(10):
        box6 = random_box(bench.rng, BOX_KINDS[build % len(BOX_KINDS)])
        await bench.setup(box6, cutoff_for(bench.rng, box6), wait=setup_cycles)
        atoms = bench.random_atoms(4, 2 * bench.num_banks)
        await bench.run(atom_chunks(bench.rng, bench.num_banks, atoms, own_load_rate=1.0))
        await bench.drain()
    assert bench.checked > 50


@cocotb.test()
async def test_half_box_ties(dut):
    """Skewed boxes with pairs whose y component before the b shift is exactly
    plus or minus the half box, where the strict compare must keep it."""
    bench = FilterBench(dut, seed=0xF1E)
    await bench.begin()
    found = Counter()
    for build in range(16):
        box6 = random_box(bench.rng, ("limit", "skew")[build % 2])
        while filter_setup(box6, 0).mag16[3] < 64 or filter_setup(box6, 0).mag16[5] < 64:
            box6 = random_box(bench.rng, ("limit", "skew")[build % 2])
        await bench.setup(box6, cutoff_for(bench.rng, box6, fraction=bench.rng.uniform(0.5, 1.0)))
        half_b = bench.fc.by << 12
        atoms = []
        for _ in range(4):
            pos_i = random_pos_i(bench.rng)
            pairs = []
            for sign in (1, -1) * 4:
                pos_j = half_box_tie(bench.rng, bench.fc, pos_i, sign)
                if pos_j is None:
                    continue
                # The model keeps the tie, so its y is the half box itself.
                if filter_vector(bench.fc, pos_i, pos_j)[1] == sign * half_b:
                    found[sign] += 1
                    found[("pass", filter_pass(bench.fc, pos_i, pos_j))] += 1
                pairs.append(pos_j)
            atoms.append((pos_i, pairs))
        await bench.run(atom_chunks(bench.rng, bench.num_banks, atoms))
        await bench.drain()
    dut._log.info("half-box ties: %s", dict(found))
    assert found[1] >= 16 and found[-1] >= 16, f"ties {dict(found)}"
    assert found[("pass", True)] >= 8 and found[("pass", False)] >= 8, f"ties {dict(found)}"


@cocotb.test()
async def test_saturation(dut):
    """Off-diagonals far above the diagonal, so that components pass 2^28 and
    the distances saturate, with the threshold near one saturated square."""
    bench = FilterBench(dut, seed=0xF1F)
    await bench.begin()
    rng = bench.rng
    saturated = Counter()
    dist_max = (1 << 16) - 1
    for build in range(12):
        bits = rng.randint(20, 32)
        small = rng.randint(4, bits - 3)
        box6 = (random_length(rng, small), random_length(rng, small), random_length(rng, bits),
                *(image32(rng.choice((1, -1)) * random_length(rng, bits - rng.randrange(2)))
                  for _ in range(3)))
        fc = filter_setup(box6, 0)
        target = (dist_max * dist_max >> 2) + rng.choice((0, 1, 1 << 10, 1 << 20))
        exponent = 2 * fc.sh - D["FILT_CUT_BIAS"]
        cutoff = target >> exponent if exponent >= 0 else target << -exponent
        await bench.setup(box6, min(cutoff, POS_MASK))
        atoms = []
        for _ in range(4):
            pos_i = random_pos_i(rng)
            pairs = []
            for _ in range(3 * bench.num_banks):
                pos_j = tuple(rng.getrandbits(32) for _ in range(3))
                if rng.random() < 0.5:
                    # Small z keeps the other squares low around a saturated one
                    pos_j = (pos_j[0], pos_j[1], (pos_i[2] - rng.randrange(-(1 << 18), 1 << 18)) & POS_MASK)
                distances = filter_distances(bench.fc, pos_i, pos_j)
                if dist_max in distances:
                    saturated[("pass", filter_pass(bench.fc, pos_i, pos_j))] += 1
                    components = filter_vector(bench.fc, pos_i, pos_j)
                    if any((1 << 28) <= abs(value) < (1 << 29) for value in components):
                        saturated["just past 2^28"] += 1
                pairs.append(pos_j)
            atoms.append((pos_i, pairs))
        await bench.run(atom_chunks(rng, bench.num_banks, atoms))
        await bench.drain()
    dut._log.info("saturated lanes: %s", dict(saturated))
    assert saturated[("pass", True)] >= 20 and saturated[("pass", False)] >= 20, dict(saturated)
    assert saturated["just past 2^28"] >= 50, dict(saturated)
