# =============================================================================
# test_reduce.py : energy, virial and group sums against 64-bit sums
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

WORD = 64
MASK64 = (1 << WORD) - 1
VIRIAL_N = 6
SUMS = 1 + VIRIAL_N
GROUP_SUMS = 20
GROUP_BEATS = 3
SUMS_PER_BEAT = 8
BEAT_BITS = 512

# Longest wait for a collection, well above one cycle per pipeline
BUSY_LIMIT = 64


def interesting_word(rng):
    kind = rng.randrange(5)
    if kind == 0:
        return rng.getrandbits(WORD)
    if kind == 1:
        return (rng.getrandbits(32) << 32) | 0xFFFFFFFF
    if kind == 2:
        return (-rng.randrange(1, 1 << 20)) & MASK64
    if kind == 3:
        return 0xFFFFFFFF
    return rng.randrange(1 << 40)


class ReduceBench:
    """Pipelines hold energy and virial partials until part_clear zeroes them,
    and twenty group sums each, which they present one cycle after the sum
    is selected and zero as the reduction unit asks. A write port takes the
    group beats with a random or held ready."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pipes = len(dut.part_energy) // WORD
        self.parts = [[0] * SUMS for _ in range(self.pipes)]
        self.totals = [0] * SUMS
        self.rst_n = 0
        self.collect = 0
        self.clear = 0
        self.part_clears = 0
        self.group_sums = [[0] * GROUP_SUMS for _ in range(self.pipes)]
        self.group_values = [0] * self.pipes
        self.groups_start = 0
        self.groups_clear = 0
        self.groups_abort = 0
        self.ready = 1
        self.ready_chance = 1.0
        self.cycle = 0
        self.beats = []
        self.held = None
        self.group_clears = 0
        self.violations = []

    def drive(self):
        dut = self.dut
        energy = 0
        virial = 0
        for pipe, part in enumerate(self.parts):
            energy |= part[0] << (WORD * pipe)
            for k in range(VIRIAL_N):
                virial |= part[1 + k] << (WORD * (pipe * VIRIAL_N + k))
        dut.part_energy.value = energy
        dut.part_virial.value = virial
        dut.rst_n.value = self.rst_n
        dut.reduce_collect.value = self.collect
        dut.reduce_clear.value = self.clear
        group = 0
        for pipe, value in enumerate(self.group_values):
            group |= value << (WORD * pipe)
        dut.part_group.value = group
        dut.groups_start.value = self.groups_start
        dut.groups_clear.value = self.groups_clear
        dut.groups_abort.value = self.groups_abort
        dut.gdata_ready.value = self.ready

    async def step(self):
        """One cycle: drive, settle, then let the pipelines react."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.drive()
        self.collect = 0
        self.clear = 0
        self.groups_start = 0
        self.groups_abort = 0
        await ReadOnly()
        if not self.rst_n:
            self.held = None
            return
        if int(dut.part_clear.value):
            self.part_clears += 1
            self.parts = [[0] * SUMS for _ in range(self.pipes)]
        self.step_groups()
        self.ready = int(self.rng.random() < self.ready_chance)

    def step_groups(self):
        """The pipelines' group ports and the write port, for the cycle now
        driven: values read now appear in the next cycle, before this
        cycle's clears."""
        dut = self.dut
        sel = int(dut.group_sel.value)
        rd_clear = int(dut.group_rd_clear.value)
        if sel >= GROUP_SUMS:
            self.violations.append(f"group_sel {sel} at cycle {self.cycle}")
            sel = 0
        self.group_values = [sums[sel] for sums in self.group_sums]
        for pipe in range(self.pipes):
            if rd_clear >> pipe & 1:
                self.group_sums[pipe][sel] = 0
        if int(dut.group_clear.value):
            self.group_clears += 1
            self.group_sums = [[0] * GROUP_SUMS for _ in range(self.pipes)]
        valid = int(dut.gdata_valid.value)
        data = int(dut.gdata_data.value) if valid else None
        if self.held is not None and (not valid or data != self.held):
            self.violations.append(f"beat changed before it was taken at cycle {self.cycle}")
        self.held = None
        if valid and self.ready:
            self.beats.append((self.cycle, data))
        elif valid:
            self.held = data

    async def start(self):
        self.drive()
        Clock(self.dut.clk, 2500, unit="ps").start()
        for _ in range(3):
            await self.step()
        self.rst_n = 1

    def fill(self):
        for part in self.parts:
            for k in range(SUMS):
                part[k] = interesting_word(self.rng)

    async def collect_all(self):
        dut = self.dut
        expected = list(self.totals)
        for part in self.parts:
            for k in range(SUMS):
                expected[k] = (expected[k] + part[k]) & MASK64
        clears = self.part_clears
        self.collect = 1
        await self.step()
        busy = 0
        while True:
            await self.step()
            if not int(dut.reduce_busy.value):
                break
            busy += 1
            assert busy < BUSY_LIMIT, "collection did not finish"
        assert busy >= 1, "reduce_busy never rose"
        assert self.part_clears == clears + 1, "part_clear did not pulse once"
        self.totals = expected
        self.check_totals()

    def check_totals(self):
        trailer = int(self.dut.trailer.value)
        for k in range(SUMS):
            got = (trailer >> (WORD * k)) & MASK64
            assert got == self.totals[k], f"total {k}: {got:#x} expected {self.totals[k]:#x}"
        assert trailer >> (WORD * SUMS) == 0, "trailer bits 511:448 not zero"
        assert int(self.dut.energy_total.value) == self.totals[0], "energy_total"

    def fill_groups(self):
        for sums in self.group_sums:
            for k in range(GROUP_SUMS):
                sums[k] = interesting_word(self.rng)

    def expected_beats(self):
        """The three beats of the group sums, added over the pipelines."""
        totals = [sum(sums[k] for sums in self.group_sums) & MASK64 for k in range(GROUP_SUMS)]
        beats = []
        for beat in range(GROUP_BEATS):
            word = 0
            for slot, total in enumerate(totals[SUMS_PER_BEAT * beat:SUMS_PER_BEAT * (beat + 1)]):
                word |= total << (WORD * slot)
            beats.append(word)
        return beats

    async def read_groups(self, clear, limit=2000):
        """One read-out from its start pulse to the cycle after its last beat.
        Returns the cycles from the start to the last beat taken."""
        dut = self.dut
        expected = self.expected_beats()
        before = [list(sums) for sums in self.group_sums]
        taken = len(self.beats)
        self.groups_start = 1
        self.groups_clear = int(clear)
        await self.step()
        start = self.cycle
        assert not int(dut.groups_busy.value), "groups_busy before the start"
        cycles = 0
        while len(self.beats) < taken + GROUP_BEATS:
            await self.step()
            assert int(dut.groups_busy.value), f"groups_busy low at cycle {self.cycle}"
            cycles += 1
            assert cycles < limit, "read-out did not finish"
        last = self.beats[-1][0]
        await self.step()
        assert not int(dut.groups_busy.value), "groups_busy high after the last beat"
        assert not int(dut.gdata_valid.value), "a fourth beat"
        got = [data for _, data in self.beats[taken:]]
        for k, (word, want) in enumerate(zip(got, expected)):
            assert word == want, f"beat {k}: {word:#x} expected {want:#x}"
        assert got[2] >> (WORD * (GROUP_SUMS - 2 * SUMS_PER_BEAT)) == 0, "beat 2 bits 511:256"
        if clear:
            assert all(value == 0 for sums in self.group_sums for value in sums), "sums not cleared"
        else:
            assert self.group_sums == before, "sums changed without clear"
        assert not self.violations, "; ".join(self.violations[:4])
        return last - start

    async def clear_totals(self):
        clears = self.part_clears
        self.clear = 1
        await self.step()
        await self.step()
        assert self.part_clears == clears + 1, "reduce_clear did not pulse part_clear"
        self.totals = [0] * SUMS
        self.check_totals()


@cocotb.test()
async def test_collect(dut):
    """Collections add every pipeline once, wrap at 2^64 and hold between."""
    bench = ReduceBench(dut, seed=0x4ED0C1)
    await bench.start()
    bench.check_totals()
    for trial in range(20):
        bench.fill()
        for _ in range(bench.rng.randint(0, 5)):
            await bench.step()
        await bench.collect_all()
        # The partials read zero after part_clear, so a second collection adds nothing
        if trial % 5 == 0:
            await bench.collect_all()
        if trial % 7 == 6:
            await bench.clear_totals()


@cocotb.test()
async def test_collect_back_to_back(dut):
    """A collection that starts in the cycle after the previous one ended."""
    bench = ReduceBench(dut, seed=0x4ED0C2)
    await bench.start()
    for _ in range(10):
        bench.fill()
        await bench.collect_all()


@cocotb.test()
async def test_reset_mid_collect(dut):
    """Reset during a collection zeroes the totals, and a collection in the
    first cycle after reset works."""
    bench = ReduceBench(dut, seed=0x4ED0C3)
    await bench.start()
    bench.fill()
    await bench.collect_all()
    for trial in range(4):
        bench.fill()
        bench.collect = 1
        for _ in range(bench.rng.randint(1, bench.pipes + 2)):
            await bench.step()
        bench.rst_n = 0
        for _ in range(2):
            await bench.step()
        assert int(dut.reduce_busy.value) == 0
        assert int(dut.trailer.value) == 0, "totals not zero after reset"
        bench.rst_n = 1
        bench.totals = [0] * SUMS
        # The pipelines reset too
        bench.parts = [[0] * SUMS for _ in range(bench.pipes)]
        bench.fill()
        await bench.collect_all()


@cocotb.test()
async def test_clear_during_collect(dut):
    """reduce_clear while a collection runs ends it with zero totals."""
    bench = ReduceBench(dut, seed=0x4ED0C4)
    await bench.start()
    bench.fill()
    await bench.collect_all()
    bench.fill()
    bench.collect = 1
    await bench.step()
    await bench.step()
    await bench.clear_totals()
    assert int(dut.reduce_busy.value) == 0
    bench.parts = [[0] * SUMS for _ in range(bench.pipes)]
    bench.fill()
    await bench.collect_all()


# Read-out bound: every sum of every pipeline in one cycle each, and 64 more
def readout_bound(pipes):
    return GROUP_SUMS * pipes + 64


@cocotb.test()
async def test_group_readout(dut):
    """A read-out adds each sum over the pipelines with carries across the
    slices, without a gap between sums when the beats are taken at once, and
    clears the sums with clear set."""
    bench = ReduceBench(dut, seed=0x6E0001)
    await bench.start()
    cycles = await bench.read_groups(clear=False)
    assert bench.beats[-3:] and all(data == 0 for _, data in bench.beats[-3:]), "sums after reset"
    for trial in range(8):
        bench.fill_groups()
        if trial == 0:
            # Every low slice carries into its high slice on every add
            bench.group_sums = [[0xFFFFFFFF_FFFFFFFF] * GROUP_SUMS for _ in range(bench.pipes)]
        for _ in range(bench.rng.randint(0, 4)):
            await bench.step()
        clear = trial % 2 == 1
        cycles = await bench.read_groups(clear=clear)
        assert cycles <= readout_bound(bench.pipes), f"read-out took {cycles} cycles"
        dut._log.info("read-out of %d pipelines: last beat %d cycles after the start", bench.pipes, cycles)
        # Beats follow each other only as the sums are read, with no gap
        starts = [cycle for cycle, _ in bench.beats[-3:]]
        assert starts[1] - starts[0] == SUMS_PER_BEAT * bench.pipes
        assert starts[2] - starts[1] == (GROUP_SUMS - 2 * SUMS_PER_BEAT) * bench.pipes
    # A clear read-out followed by another reads zeros
    bench.fill_groups()
    await bench.read_groups(clear=True)
    await bench.read_groups(clear=False)
    assert all(data == 0 for _, data in bench.beats[-3:])


@cocotb.test()
async def test_group_backpressure(dut):
    """Beats held on a random or long-low ready keep their data, the read-out
    stalls behind them, and every sum is still read and cleared once."""
    bench = ReduceBench(dut, seed=0x6E0002)
    await bench.start()
    for chance in (0.5, 0.1, 0.9, 0.02):
        bench.ready_chance = chance
        for clear in (False, True):
            bench.fill_groups()
            await bench.read_groups(clear=clear, limit=20000)
    # Ready low until the read-out has stalled, then high
    bench.ready_chance = 0.0
    bench.ready = 0
    bench.fill_groups()
    expected = bench.expected_beats()
    bench.groups_start = 1
    bench.groups_clear = 1
    await bench.step()
    sels = set()
    for cycle in range(400):
        await bench.step()
        # The select keeps the last sum of the previous read-out until the first
        if cycle > 2:
            sels.add(int(dut.group_sel.value))
    assert int(dut.gdata_valid.value) and int(dut.groups_busy.value)
    assert max(sels) < 2 * SUMS_PER_BEAT, "read-out ran past the beat after the held one"
    bench.ready_chance = 1.0
    taken = len(bench.beats)
    for _ in range(200):
        await bench.step()
    assert [data for _, data in bench.beats[taken:]] == expected
    assert not int(dut.groups_busy.value)
    assert all(value == 0 for sums in bench.group_sums for value in sums)
    assert not bench.violations, "; ".join(bench.violations[:4])


@cocotb.test()
async def test_group_abort(dut):
    """An abort in a read-out ends it at once, with its beat dropped, and
    clears every group sum; the next read-out reads zeros, and later sums."""
    bench = ReduceBench(dut, seed=0x6E0003)
    await bench.start()
    for wait in (1, 5, 4 * bench.pipes + 3, 9 * bench.pipes, 20 * bench.pipes + 3):
        bench.ready_chance = 0.7
        bench.fill_groups()
        bench.groups_start = 1
        bench.groups_clear = wait % 2
        await bench.step()
        for _ in range(wait):
            await bench.step()
        clears = bench.group_clears
        bench.groups_abort = 1
        await bench.step()
        await bench.step()
        assert not int(dut.groups_busy.value), "busy after the abort"
        assert not int(dut.gdata_valid.value), "beat after the abort"
        assert bench.group_clears == clears + 1, "group_clear did not pulse once"
        await bench.step()
        assert bench.group_clears == clears + 1
        assert all(value == 0 for sums in bench.group_sums for value in sums)
        bench.held = None
        bench.ready_chance = 1.0
        await bench.read_groups(clear=False)
        assert all(data == 0 for _, data in bench.beats[-3:])
        bench.fill_groups()
        await bench.read_groups(clear=True)


@cocotb.test()
async def test_group_reset(dut):
    """Reset in a read-out ends it, and a read-out started in the first cycle
    after reset runs in full."""
    bench = ReduceBench(dut, seed=0x6E0004)
    await bench.start()
    for wait in (2, 3 * bench.pipes, 17 * bench.pipes):
        bench.fill_groups()
        bench.groups_start = 1
        await bench.step()
        for _ in range(wait):
            await bench.step()
        bench.rst_n = 0
        for _ in range(2):
            await bench.step()
        assert not int(dut.groups_busy.value) and not int(dut.gdata_valid.value)
        assert not int(dut.group_rd_clear.value) and not int(dut.group_clear.value)
        bench.rst_n = 1
        # The pipelines reset their sums too
        bench.group_sums = [[0] * GROUP_SUMS for _ in range(bench.pipes)]
        bench.group_values = [0] * bench.pipes
        bench.fill_groups()
        await bench.read_groups(clear=True)


@cocotb.test()
async def test_group_apart_from_totals(dut):
    """Collections and clears of the energy and virial totals never touch the
    group sums, and a read-out leaves the totals alone."""
    bench = ReduceBench(dut, seed=0x6E0005)
    await bench.start()
    bench.fill_groups()
    saved = [list(sums) for sums in bench.group_sums]
    for _ in range(3):
        bench.fill()
        await bench.collect_all()
    await bench.clear_totals()
    assert bench.group_sums == saved and bench.group_clears == 0
    bench.fill()
    await bench.collect_all()
    await bench.read_groups(clear=True)
    bench.check_totals()
