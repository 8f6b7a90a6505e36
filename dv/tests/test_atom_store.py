# =============================================================================
# test_atom_store.py : atom store loads and gathers against a Python model
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REC_W = 128
ROW_W = 9
RECS_PER_BEAT = 4
GATHER_LAT = 2
POS_W = 32
BANK_POS_W = 3 * POS_W


def bits_field(bits, index, width):
    """Field of a bit string (MSB first); a field with unknown bits gives None."""
    end = len(bits) - index * width
    text = bits[end - width : end]
    return int(text, 2) if set(text) <= {"0", "1"} else None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = len(dut.gather_valid)
        self.num_pipes = len(dut.pipe_rec) // REC_W
        self.pipe_w = len(dut.gather_pipe) // self.num_banks
        self.capacity = self.num_banks << ROW_W
        self.records = {}
        self.count = 0
        self.pending = deque([{} for _ in range(GATHER_LAT)])
        self.checked = 0
        self.positions_checked = 0
        self.spread_checked = 0
        self.cycle = 0

    async def start(self):
        Clock(self.dut.clk, 2500, unit="ps").start()
        self.idle_inputs()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.atom_wr_valid.value = 0
        dut.atom_wr_index.value = 0
        dut.atom_wr_mask.value = 0
        dut.atom_wr_data.value = 0
        dut.gather_valid.value = 0
        dut.gather_row.value = 0
        dut.gather_pipe.value = 0
        dut.bld_rd_valid.value = 0
        dut.bld_rd_row.value = 0
        dut.spr_rd_valid.value = 0
        dut.spr_rd_row.value = 0

    def check_records(self):
        expected = self.pending.popleft()
        bits = str(self.dut.pipe_rec.value)
        for pipe, atom in expected.items():
            got = bits_field(bits, pipe, REC_W)
            assert got == self.records[atom], (
                f"cycle {self.cycle} pipe {pipe}: atom {atom} read {got}, "
                f"expected {self.records[atom]}"
            )
            self.checked += 1

    async def cycle_once(self, write=None, grants=None, rst_n=1, builds=None, spreads=None):
        """write is (index, mask, data); grants maps bank to (row, pipe); builds and spreads map bank to row."""
        dut = self.dut
        self.check_records()
        self.idle_inputs()
        expected = {}
        if write is not None:
            index, mask, data = write
            dut.atom_wr_valid.value = 1
            dut.atom_wr_index.value = index
            dut.atom_wr_mask.value = mask
            dut.atom_wr_data.value = data
        if grants:
            valid = rows = pipes = 0
            for bank, (row, pipe) in grants.items():
                valid |= 1 << bank
                rows |= row << (bank * ROW_W)
                pipes |= pipe << (bank * self.pipe_w)
                expected[pipe] = row * self.num_banks + bank
            dut.gather_valid.value = valid
            dut.gather_row.value = rows
            dut.gather_pipe.value = pipes
        if builds:
            valid = rows = 0
            for bank, row in builds.items():
                valid |= 1 << bank
                rows |= row << (bank * ROW_W)
            dut.bld_rd_valid.value = valid
            dut.bld_rd_row.value = rows
        if spreads:
            valid = rows = 0
            for bank, row in spreads.items():
                valid |= 1 << bank
                rows |= row << (bank * ROW_W)
            dut.spr_rd_valid.value = valid
            dut.spr_rd_row.value = rows
        dut.rst_n.value = rst_n
        await RisingEdge(dut.clk)
        if write is not None:
            index, mask, data = write
            for slot in range(RECS_PER_BEAT):
                if (mask >> slot) & 1:
                    self.records[index + slot] = (data >> (slot * REC_W)) & ((1 << REC_W) - 1)
        # Reads granted in or before a reset cycle are not checked.
        if not rst_n:
            self.pending = deque([{} for _ in range(GATHER_LAT)])
        else:
            self.pending.append(expected)
        self.cycle += 1
        await FallingEdge(dut.clk)
        if builds:
            self.check_positions(builds)
        if spreads and write is None:
            self.check_spreads(spreads, grants or {}, builds or {})

    def check_positions(self, builds):
        """Builder reads give x, y and z of the record on their own bank's lane."""
        bits = str(self.dut.bank_pos.value)
        for bank, row in builds.items():
            atom = row * self.num_banks + bank
            want = self.records[atom] & ((1 << BANK_POS_W) - 1)
            got = bits_field(bits, bank, BANK_POS_W)
            assert got == want, f"cycle {self.cycle} bank {bank}: atom {atom} position {got}, expected {want}"
            self.positions_checked += 1

    def check_spreads(self, spreads, grants, builds):
        """A spread read gives its bank's record the next cycle, unless a builder or gather read took the bank."""
        bits = str(self.dut.bank_rec.value)
        for bank, row in spreads.items():
            if bank in builds:
                row = builds[bank]
            elif bank in grants:
                row = grants[bank][0]
            atom = row * self.num_banks + bank
            got = bits_field(bits, bank, REC_W)
            assert got == self.records[atom], (
                f"cycle {self.cycle} bank {bank}: atom {atom} record {got}, expected {self.records[atom]}"
            )
            self.spread_checked += 1

    def random_spreads(self, rate, banks=None):
        banks = range(self.num_banks) if banks is None else banks
        rows = self.count // self.num_banks
        return {bank: self.rng.randrange(rows) for bank in banks if self.rng.random() < rate}

    def random_builds(self, rate):
        rows = self.count // self.num_banks
        return {bank: self.rng.randrange(rows) for bank in range(self.num_banks) if self.rng.random() < rate}

    async def load(self, count, gap_rate=0.3):
        """A load of count atoms, one beat per write with random idle cycles."""
        for index in range(0, count, RECS_PER_BEAT):
            while self.rng.random() < gap_rate:
                await self.cycle_once()
            slots = min(RECS_PER_BEAT, count - index)
            mask = (1 << slots) - 1
            # Masked-off slots carry junk that must not be written.
            data = self.rng.getrandbits(RECS_PER_BEAT * REC_W)
            await self.cycle_once(write=(index, mask, data))
        self.count = count

    def random_grants(self, rate, banks=None):
        banks = list(range(self.num_banks)) if banks is None else banks
        pipes = list(range(self.num_pipes))
        self.rng.shuffle(pipes)
        grants = {}
        for bank in banks:
            if not pipes or self.rng.random() >= rate:
                continue
            rows = (self.count - bank + self.num_banks - 1) // self.num_banks
            if rows <= 0:
                continue
            grants[bank] = (self.rng.randrange(rows), pipes.pop())
        return grants

    async def drain(self):
        for _ in range(GATHER_LAT):
            await self.cycle_once()


async def run_store(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()

    # Full load, then random gathers
    await bench.load(bench.capacity)
    for rate in (0.2, 0.6, 1.0):
        for _ in range(800):
            await bench.cycle_once(grants=bench.random_grants(rate))
    await bench.drain()

    # Every pipeline reads one bank in turn
    for _ in range(4 * bench.num_pipes):
        pipe = bench.rng.randrange(bench.num_pipes)
        row = bench.rng.randrange(bench.count // bench.num_banks)
        await bench.cycle_once(grants={0: (row, pipe)})
    await bench.drain()

    # A shorter load keeps the atoms past it, including the masked-off slots
    # of its last beat.
    kept = {atom: bench.records[atom] for atom in range(1001, 1004)}
    await bench.load(1001, gap_rate=0.0)
    assert all(bench.records[atom] == value for atom, value in kept.items())
    bench.count = bench.capacity
    for _ in range(600):
        await bench.cycle_once(grants=bench.random_grants(0.8))
    await bench.drain()

    # Loads and gathers on alternate cycles
    for index in range(0, 256, RECS_PER_BEAT):
        data = bench.rng.getrandbits(RECS_PER_BEAT * REC_W)
        mask = bench.rng.randrange(1, 1 << RECS_PER_BEAT)
        await bench.cycle_once(write=(index, mask, data))
        await bench.cycle_once(grants=bench.random_grants(0.7))
    await bench.drain()

    assert bench.checked > 4000, f"only {bench.checked} records checked"
    return bench


@cocotb.test()
async def test_load_and_gather(dut):
    """Loads, shorter reloads and random gathers, records checked at every pipeline."""
    bench = await run_store(dut, seed=0xA70)
    dut._log.info(
        "%d banks, %d pipelines, %d records checked",
        bench.num_banks,
        bench.num_pipes,
        bench.checked,
    )


@cocotb.test()
async def test_reset_mid_gather(dut):
    """Reset during gathers, then a gather in the first cycle after reset."""
    bench = Bench(dut, seed=0xA71)
    await bench.start()
    await bench.load(bench.capacity // 2)
    for trial in range(8):
        for _ in range(bench.rng.randint(5, 40)):
            await bench.cycle_once(grants=bench.random_grants(0.9))
        for _ in range(bench.rng.randint(1, 3)):
            await bench.cycle_once(grants=bench.random_grants(0.9), rst_n=0)
        # The RAMs keep their contents through reset.
        await bench.cycle_once(grants=bench.random_grants(1.0))
        await bench.drain()
        assert bench.checked > 0
    first = bench.checked
    await bench.load(64)
    await bench.cycle_once(grants=bench.random_grants(1.0))
    await bench.drain()
    assert bench.checked > first


@cocotb.test()
async def test_builder_reads(dut):
    """Builder reads of random rows, alone and between gathers, positions checked on every bank."""
    bench = Bench(dut, seed=0xA73)
    await bench.start()
    await bench.load(bench.capacity)
    for rate in (0.3, 1.0):
        for _ in range(300):
            await bench.cycle_once(builds=bench.random_builds(rate))
    for _ in range(200):
        await bench.cycle_once(builds=bench.random_builds(0.8))
        await bench.cycle_once(grants=bench.random_grants(0.8))
    await bench.drain()
    assert bench.positions_checked > 2000, f"only {bench.positions_checked} positions checked"
    assert bench.checked > 0


@cocotb.test()
async def test_spread_reads(dut):
    """Spread reads on every bank, alone and beside gathers, builder reads and loads, which take the bank first."""
    bench = Bench(dut, seed=0xA74)
    await bench.start()
    await bench.load(bench.capacity)

    # Alone, then in the banks that the gathers leave free
    for rate in (0.3, 1.0):
        for _ in range(300):
            await bench.cycle_once(spreads=bench.random_spreads(rate))
    for _ in range(400):
        grants = bench.random_grants(0.5)
        free = [bank for bank in range(bench.num_banks) if bank not in grants]
        await bench.cycle_once(grants=grants, spreads=bench.random_spreads(0.8, free))
    await bench.drain()
    alone = bench.spread_checked

    # Same bank as a gather or a builder read: that read wins, and the
    # gathered records still reach their pipelines.
    for _ in range(300):
        await bench.cycle_once(grants=bench.random_grants(0.7), spreads=bench.random_spreads(0.9))
    for _ in range(200):
        await bench.cycle_once(builds=bench.random_builds(0.6), spreads=bench.random_spreads(0.9))
    await bench.drain()
    collided = bench.spread_checked - alone

    # A load beside spread reads writes its own rows only.
    for index in range(0, 512, RECS_PER_BEAT):
        data = bench.rng.getrandbits(RECS_PER_BEAT * REC_W)
        await bench.cycle_once(write=(index, (1 << RECS_PER_BEAT) - 1, data), spreads=bench.random_spreads(1.0))
    for _ in range(200):
        await bench.cycle_once(spreads=bench.random_spreads(1.0))
    await bench.drain()

    dut._log.info("%d spread reads checked alone, %d beside other reads", alone, collided)
    assert alone > 2000, f"only {alone} spread reads checked alone"
    assert collided > 2000, f"only {collided} spread reads checked beside other reads"
    assert bench.checked > 0
