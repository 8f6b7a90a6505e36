# =============================================================================
# test_list_builder_walk.py : list builder walker against the walk model
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from vmd_model import build, model
from vmd_model.defs import read_defs

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
DEFS = read_defs()
BEAT_BYTES = 64
BEAT_BITS = 8 * BEAT_BYTES
CELLS_PER_BEAT = DEFS["CELLS_PER_BEAT"]
CELL_W = DEFS["CELL_W"]
ROW_W = DEFS["ROW_W"]
ATOM_W = DEFS["ATOM_W"]
LB_CREDITS = DEFS["LB_CREDITS"]
LB_LEN_W = DEFS["LB_LEN_W"]
TAG_I_LSB = DEFS["LB_TAG_I_LSB"]
TAG_FIRST_BIT = DEFS["LB_TAG_FIRST_BIT"]
TAG_LAST_BIT = DEFS["LB_TAG_LAST_BIT"]
TAG_END_BIT = DEFS["LB_TAG_END_BIT"]
TAG_A_START_LSB = DEFS["LB_TAG_A_START_LSB"]
TAG_A_LEN_LSB = DEFS["LB_TAG_A_LEN_LSB"]
TAG_B_START_LSB = DEFS["LB_TAG_B_START_LSB"]
TAG_B_LEN_LSB = DEFS["LB_TAG_B_LEN_LSB"]
FILT_LAT = DEFS["FILT_LAT"]
ATOM_MASK = (1 << ATOM_W) - 1
LEN_MASK = (1 << LB_LEN_W) - 1

# Cycles allowed from a drain to idle, and from the last beat or chunk to idle
DRAIN_IDLE_CYCLES = 4
FINISH_IDLE_CYCLES = 8

QUIET_IN_RESET = ("brd_req_valid", "brd_ready", "row_valid", "ck_valid", "walk_err_valid")


def ceil_div(value, divisor):
    return -(-value // divisor)


# =============================================================================
# Grid and walk rules
# =============================================================================
class Grid:
    def __init__(self, size, reach, periodic, lo, hi):
        self.nx, self.ny, self.nz = size
        self.reach = reach
        self.periodic = tuple(bool(p) for p in periodic)
        self.lo = tuple(lo)
        self.hi = tuple(hi)

    @property
    def ncells(self):
        return self.nx * self.ny * self.nz

    def index(self, x, y, z):
        return x + self.nx * (y + self.ny * z)

    def coords(self, cell):
        return cell % self.nx, (cell // self.nx) % self.ny, cell // (self.nx * self.ny)

    def home_cells(self):
        """Home cells in increasing index, which is x-fastest order."""
        (lx, ly, lz), (hx, hy, hz) = self.lo, self.hi
        return [self.index(x, y, z) for z in range(lz, hz + 1) for y in range(ly, hy + 1) for x in range(lx, hx + 1)]

    def registers(self):
        size = self.nx | self.ny << 8 | self.nz << 16
        ctrl = self.reach | sum(int(p) << (8 + axis) for axis, p in enumerate(self.periodic))
        lo = self.lo[0] | self.lo[1] << 8 | self.lo[2] << 16
        hi = self.hi[0] | self.hi[1] << 8 | self.hi[2] << 16
        return size, ctrl, lo, hi

    def __repr__(self):
        return (f"Grid({self.nx}x{self.ny}x{self.nz}, R={self.reach}, periodic={self.periodic}, "
                f"home {self.lo}..{self.hi})")


def shell_rows(reach):
    rows = [(0, 0)] + [(dy, 0) for dy in range(1, reach + 1)]
    return rows + [(dy, dz) for dz in range(1, reach + 1) for dy in range(-reach, reach + 1)]


def wrap(coord, size, periodic):
    if 0 <= coord < size:
        return coord
    return coord % size if periodic else None


def walk_ranges(grid, cells, i_atom, i_cell):
    """Merged candidate ranges of one i atom, written from the walk rules of the
    specification, apart from the model."""
    x, y, z = grid.coords(i_cell)
    reach = grid.reach
    ranges = []
    for dy, dz in shell_rows(reach):
        yy = wrap(y + dy, grid.ny, grid.periodic[1])
        zz = wrap(z + dz, grid.nz, grid.periodic[2])
        if yy is None or zz is None:
            continue
        row = []
        own_row = (dy, dz) == (0, 0)
        for dx in range(0 if own_row else -reach, reach + 1):
            xx = wrap(x + dx, grid.nx, grid.periodic[0])
            if xx is None:
                continue
            first, count = cells[grid.index(xx, yy, zz)]
            if count == 0:
                continue
            start = i_atom + 1 if own_row and dx == 0 else first
            if row and row[-1][1] == first:
                row[-1] = (row[-1][0], first + count)
            else:
                row.append((start, first + count))
        ranges.extend(r for r in row if r[1] > r[0])
    return ranges


def model_ranges(grid, cells, i_atom, i_cell):
    """The model's ranges of one i atom."""
    model_grid = build.Grid(nx=grid.nx, ny=grid.ny, nz=grid.nz, reach=grid.reach, periodic=grid.periodic,
                            home_lo=grid.lo, home_hi=grid.hi)
    return [tuple(r) for r in build.candidate_ranges(model_grid, cells, i_atom, i_cell)]


def expand(ranges):
    return [atom for start, end in ranges for atom in range(start, end)]


def policy_step(ranges, cursor, pieces, banks):
    """Checks one chunk of an i atom against the next-range policy and moves the
    cursor (range, atoms taken) past it. Range B may be left out when the walker
    does not have the next range yet, but when taken it must be the longest
    start of that range whose banks are all free."""
    index, taken = cursor
    if not pieces:
        assert not ranges, "chunk without candidates for an atom that has some"
        return cursor
    a_start, a_len = pieces[0]
    assert index < len(ranges), f"range A at {a_start} past the atom's ranges"
    start, end = ranges[index]
    assert a_start == start + taken and a_len == min(banks, end - a_start), (
        f"range A of {a_len} at {a_start}, the current range has {end - start - taken} left at {start + taken}")
    taken += a_len
    if start + taken == end:
        index, taken = index + 1, 0
    if len(pieces) == 2:
        b_start, b_len = pieces[1]
        assert taken == 0 and index < len(ranges), f"range B at {b_start} before range A ends its range"
        start, end = ranges[index]
        free = banks - a_len
        offset = (start - (a_start + a_len)) % banks
        assert b_start == start and offset < free and b_len == min(end - start, free - offset), (
            f"range B of {b_len} at {b_start}, the next range {start}..{end} allows "
            f"{min(end - start, free - offset) if offset < free else 0}")
        taken = b_len
        if start + taken == end:
            index, taken = index + 1, 0
    return index, taken


# =============================================================================
# Job: cell table, exclusion rows, memory and the expected outcome
# =============================================================================
class Job:
    def __init__(self, rng, grid, cells, atom_count, excl, table_errors=(), row_errors=(), cell_addr=None,
                 excl_addr=None):
        self.grid = grid
        self.cells = list(cells)
        self.atom_count = atom_count
        self.excl = excl
        self.table_beats = ceil_div(grid.ncells, CELLS_PER_BEAT)
        self.table_errors = frozenset(table_errors)
        self.seed = rng.getrandbits(32)
        if cell_addr is None:
            cell_addr = (rng.randrange(1, 1 << 12) << 32) + BEAT_BYTES * rng.randrange(1 << 20)
        if excl_addr is None:
            excl_addr = ((rng.randrange(1, 1 << 12) << 32) + BEAT_BYTES * rng.randrange(1 << 20)) if excl else 0
        # Rows near the top of a 4 GB half, so that their addresses carry
        if excl and rng.random() < 0.3:
            excl_addr = (rng.randrange(1, 1 << 12) << 32) + (1 << 32) - BEAT_BYTES * rng.randrange(1, 2 * atom_count + 2)
        self.cell_addr = cell_addr
        self.excl_addr = excl_addr
        self.row_errors = frozenset(row_errors)

        # Tail entries past the last cell would all fail the index check.
        tail = [(rng.randrange(1 << 16), 0xFFFF) for _ in range(self.table_beats * CELLS_PER_BEAT - grid.ncells)]
        self.entries = self.cells + tail
        self.table_data = [
            sum(((first | count << 16) << (CELL_W * k))
                for k, (first, count) in enumerate(self.entries[b * CELLS_PER_BEAT:(b + 1) * CELLS_PER_BEAT]))
            for b in range(self.table_beats)
        ]

        # First failing entry in index order
        self.cause = None
        for index, (first, count) in enumerate(self.cells):
            if index // CELLS_PER_BEAT in self.table_errors:
                self.cause = model.CAUSE_AXI_READ
                break
            if first + count > atom_count:
                self.cause = model.CAUSE_INDEX
                break

        # Walk order and candidates
        self.home = [c for c in grid.home_cells()]
        self.atoms = []
        self.ranges = []
        self.expected = []
        self.row_jobs = []
        self.model_checked = 0
        if self.cause is None:
            for cell in self.home:
                first, count = self.cells[cell]
                if count and excl:
                    self.row_jobs.append((excl_addr + BEAT_BYTES * first, count, cell))
                for atom in range(first, first + count):
                    ranges = walk_ranges(grid, self.cells, atom, cell)
                    from_model = model_ranges(grid, self.cells, atom, cell)
                    assert from_model == ranges, (
                        f"model and walk rules differ for atom {atom} in cell {cell}: {from_model} against {ranges}")
                    self.model_checked += 1
                    self.atoms.append(atom)
                    self.ranges.append(ranges)
                    self.expected.append(expand(ranges))
        else:
            fail_beat = next(b for b in range(self.table_beats)
                             if b in self.table_errors or any(f + c > atom_count for f, c in
                                                              self.cells[b * CELLS_PER_BEAT:(b + 1) * CELLS_PER_BEAT]))
            for cell in self.home:
                first, count = self.cells[cell]
                if cell // CELLS_PER_BEAT < fail_beat and count and excl:
                    self.row_jobs.append((excl_addr + BEAT_BYTES * first, count, cell))
        self.candidates = sum(len(c) for c in self.expected)
        self.jobs = [(cell_addr, self.table_beats, None)] + self.row_jobs

    def row_data(self, atom):
        return random.Random(self.seed * 65537 + atom).getrandbits(BEAT_BITS)

    def read_beat(self, addr):
        """Data and error flag of one beat of memory."""
        table_end = self.cell_addr + BEAT_BYTES * self.table_beats
        if self.cell_addr <= addr < table_end:
            beat = (addr - self.cell_addr) // BEAT_BYTES
            return self.table_data[beat], beat in self.table_errors
        atom = (addr - self.excl_addr) // BEAT_BYTES
        assert self.excl and 0 <= atom < self.atom_count, f"read of {addr:#x} outside the table and rows"
        return self.row_data(atom), addr in self.row_errors

    def expected_row(self, k):
        addr = self.excl_addr + BEAT_BYTES * self.atoms[k]
        return self.row_data(self.atoms[k]), addr in self.row_errors


def place_cells(rng, grid, counts, order="index", gaps=0.0):
    """Atom ranges of the cells laid out in the given storage order."""
    ncells = grid.ncells
    home = grid.home_cells()
    home_set = set(home)
    if order == "index":
        storage = list(range(ncells))
    elif order == "random":
        storage = list(range(ncells))
        rng.shuffle(storage)
    elif order == "reverse":
        storage = list(range(ncells - 1, -1, -1))
    elif order == "halo_block":
        # Home cells in x-fastest order with the halo block between two halves
        halo = [c for c in range(ncells) if c not in home_set]
        half = len(home) // 2
        storage = home[:half] + halo + home[half:]
    else:
        raise ValueError(order)
    cells = [None] * ncells
    atom = 0
    for cell in storage:
        if gaps and rng.random() < gaps:
            atom += rng.randint(1, 3)
        cells[cell] = (atom, counts[cell])
        atom += counts[cell]
    # Empty cells hold any first atom within the count.
    for cell in range(ncells):
        first, count = cells[cell]
        if count == 0 and rng.random() < 0.5:
            cells[cell] = (rng.randint(0, atom), 0)
    return cells, atom


def make_job(rng, grid, counts=None, max_count=4, order="index", excl=True, gaps=0.0, atom_count=None,
             max_atoms=4096, **kwargs):
    if counts is None:
        # Gaps take up to three atoms before a cell.
        max_count = max(0, min(max_count, max_atoms // grid.ncells - (3 if gaps else 0)))
        counts = [rng.randint(0, max_count) for _ in range(grid.ncells)]
    cells, used = place_cells(rng, grid, counts, order, gaps)
    assert used <= max_atoms, f"{used} atoms past the store"
    if atom_count is None:
        atom_count = rng.randint(used, min(max_atoms, used + 5)) if used else rng.randint(0, 5)
    return Job(rng, grid, cells, atom_count, excl, **kwargs)


# =============================================================================
# Testbench: engine, DMA read client, atom store and packer around the walker
# =============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.banks = len(dut.bld_rd_valid)
        self.max_atoms = self.banks << ROW_W
        self.cycle = 0
        self.in_reset = True
        self.drain_request = 0
        self.drain_driven = 0

        # Traffic settings
        self.latency = (4, 60)
        self.beat_gap = (0, 2)
        self.valid_probability = 0.8
        self.req_ready_probability = 0.5
        self.row_ready_probability = 0.6
        self.credit_probability = 0.7

        self.start_pending = None
        self.job = None
        self.clear_traffic()
        self.clear_job()
        self.drive_idle()
        dut.rst_n.value = 0

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------
    def clear_traffic(self):
        self.beat_queue = deque()
        self.last_due = 0
        self.offered = None
        self.request = None
        self.chunk_queue = deque()
        self.req_ready = 0
        self.row_ready = 0
        self.credit_return = 0
        self.prev_reads = 0
        self.prev_rows = 0

    def clear_job(self):
        self.job = None
        self.start_cycle = None
        self.jobs_accepted = 0
        self.beats_landed = 0
        self.table_landed = 0
        self.table_last_cycle = None
        self.first_row_job_cycle = None
        self.rows_accepted = []
        self.outstanding = 0
        self.max_outstanding = 0
        self.open_atom = None
        self.open_candidates = None
        self.atoms_started = 0
        self.atoms_done = 0
        self.ipos_loaded = None
        self.ipos_loads = 0
        self.ipos_alone = 0
        self.chunks = 0
        self.model_chunks = 0
        self.lanes_used = 0
        self.first_chunk_cycle = None
        self.end_cycle = None
        self.err_cycle = None
        self.err_cause = None

    def drive_idle(self):
        dut = self.dut
        dut.start.value = 0
        dut.start_cell_addr.value = 0
        dut.start_excl_addr.value = 0
        dut.start_excl.value = 0
        dut.grid_size.value = 0
        dut.grid_ctrl.value = 0
        dut.home_lo.value = 0
        dut.home_hi.value = 0
        dut.atom_count.value = 0
        dut.drain.value = 0
        dut.brd_req_ready.value = 0
        dut.brd_valid.value = 0
        dut.brd_data.value = 0
        dut.brd_err.value = 0
        dut.row_ready.value = 0
        dut.credit_return.value = 0

    async def start_clock(self):
        Clock(self.dut.clk, 2500, unit="ps").start(start_high=False)
        cocotb.start_soon(self.run())
        await self.reset(4)

    async def drive_reset(self, value):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = value

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, length, job=None):
        """Holds reset for length cycles and starts job in the first cycle after it."""
        self.in_reset = True
        self.clear_traffic()
        self.clear_job()
        self.start_pending = None
        self.drain_request = 0
        self.drive_idle()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await self.cycles(length)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        if job is not None:
            self.begin(job)
            self.drive_start()

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                for name in QUIET_IN_RESET:
                    assert str(getattr(self.dut, name).value) == "0", f"{name} high in reset"
                assert int(self.dut.bld_rd_valid.value) == 0, "atom store read in reset"
                continue
            self.sample()
            self.drive()

    def field(self, name):
        return int(getattr(self.dut, name).value)

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        job = self.job
        draining = self.drain_driven
        idle = self.field("walk_idle")

        if draining:
            for name in QUIET_IN_RESET:
                assert not self.field(name), f"{name} high during drain"
            assert self.field("bld_rd_valid") == 0, "atom store read during drain"

        # Read job requests
        if self.field("brd_req_valid"):
            assert job is not None, "read job with no walk"
            request = (self.field("brd_req_addr"), self.field("brd_req_beats"))
            assert self.request is None or self.request == request, "read job changed before ready"
            self.request = request
            if self.req_ready:
                self.accept_job(*request)
                self.request = None
        else:
            assert self.request is None or draining, "read job withdrawn before ready"
            self.request = None

        # Landed beats and rows to the packer
        brd_ready = self.field("brd_ready")
        row_valid = self.field("row_valid")
        if row_valid:
            assert self.offered is not None, "row_valid without a landed beat"
            assert self.offered[0] >= job.table_beats, "table beat passed on as a row"
            assert self.field("row_data") == self.offered[1] and self.field("row_err") == int(self.offered[2]), (
                "row beat changed on its way to the packer")
            assert brd_ready == self.row_ready, "brd_ready does not follow row_ready for a row beat"
        if self.offered is not None and brd_ready:
            number, _, _ = self.offered
            if number < job.table_beats:
                self.table_landed += 1
                if self.table_landed == job.table_beats:
                    self.table_last_cycle = cycle
            elif row_valid:
                self.accept_row(number - job.table_beats)
            else:
                assert job.cause is not None, f"row beat {number - job.table_beats} dropped by the walker"
            self.beats_landed += 1
            self.offered = None

        # Atom store reads, then the chunk they belong to
        reads = self.field("bld_rd_valid")
        rows = self.field("bld_rd_row") if reads else 0
        ck_valid = self.field("ck_valid")
        if ck_valid:
            self.check_chunk(self.prev_reads, self.prev_rows)
        else:
            assert self.prev_reads == 0 or draining, "atom store read without its chunk"
        if reads:
            assert job is not None and job.cause is None, "atom store read with no walk"
        self.prev_reads = reads
        self.prev_rows = rows

        # Stop on a table failure
        if self.field("walk_err_valid"):
            cause = self.field("walk_err_cause")
            assert job is not None and job.cause is not None, f"walk_err_valid with cause {cause} on a good table"
            assert self.err_cycle is None, "second walk_err_valid"
            assert cause == job.cause, f"cause {cause}, expected {job.cause}"
            assert self.table_landed > 0, "walk_err_valid before any table beat"
            self.err_cycle = cycle
            self.err_cause = cause

        # Idle once finished
        if job is not None and self.start_cycle is not None and cycle > self.start_cycle + 1 and not draining:
            finished_at = self.end_cycle if job.cause is None else None
            if finished_at is not None and cycle > finished_at + FINISH_IDLE_CYCLES:
                assert idle, "walk_idle low after the end chunk"
            if job.cause is None and self.end_cycle is None:
                assert not idle, "walk_idle high before the end chunk"

    def accept_job(self, addr, beats):
        job = self.job
        number = self.jobs_accepted
        assert number < len(job.jobs), f"read job {number} at {addr:#x}, only {len(job.jobs)} expected"
        want_addr, want_beats, cell = job.jobs[number]
        assert (addr, beats) == (want_addr, want_beats), (
            f"read job {number}: {addr:#x} of {beats} beats, expected {want_addr:#x} of {want_beats}")
        if cell is not None:
            assert self.table_landed > cell // CELLS_PER_BEAT, f"row job of cell {cell} before its entry landed"
            if self.first_row_job_cycle is None:
                self.first_row_job_cycle = self.cycle
        self.jobs_accepted += 1
        due = max(self.cycle + self.rng.randint(*self.latency), self.last_due)
        for k in range(beats):
            self.beat_queue.append((due, addr + BEAT_BYTES * k))
            due += self.rng.randint(*self.beat_gap)
        self.last_due = due

    def accept_row(self, k):
        job = self.job
        assert job.cause is None, "row passed on after a table failure"
        assert k == len(self.rows_accepted), "rows out of order"
        assert k < len(job.atoms), f"row {k} of {len(job.atoms)}"
        data, err = job.expected_row(k)
        assert self.offered[1] == data and self.offered[2] == err, f"row {k} is not atom {job.atoms[k]}'s row"
        self.rows_accepted.append(self.cycle)

    def check_chunk(self, reads, rows):
        job = self.job
        dut = self.dut
        banks = self.banks
        assert job is not None and job.cause is None, "chunk with no walk"
        assert self.end_cycle is None, "chunk after the end chunk"
        tag = int(dut.ck_tag.value)
        lanes = int(dut.ck_lane_valid.value)
        ipos = self.field("ck_ipos_load")
        ipos_bank = self.field("ck_ipos_bank")
        first = (tag >> TAG_FIRST_BIT) & 1
        last = (tag >> TAG_LAST_BIT) & 1
        end = (tag >> TAG_END_BIT) & 1
        i_atom = (tag >> TAG_I_LSB) & ATOM_MASK
        a_start = (tag >> TAG_A_START_LSB) & ATOM_MASK
        a_len = (tag >> TAG_A_LEN_LSB) & LEN_MASK
        b_start = (tag >> TAG_B_START_LSB) & ATOM_MASK
        b_len = (tag >> TAG_B_LEN_LSB) & LEN_MASK
        assert self.field("ck_i_first") == first, "ck_i_first differs from the tag's first bit"

        # Credits
        self.outstanding += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        assert self.outstanding <= LB_CREDITS, f"{self.outstanding} chunks outstanding"
        self.chunk_queue.append(self.cycle)
        self.chunks += 1
        if self.first_chunk_cycle is None:
            self.first_chunk_cycle = self.cycle

        # One read per bank: the candidates' banks and the record's bank
        want_reads = lanes | ((1 << ipos_bank) if ipos else 0)
        assert reads == want_reads, f"bank reads {reads:#x} for lanes {lanes:#x} and record bank {ipos_bank}"
        assert not (ipos and lanes >> ipos_bank & 1), f"record read in bank {ipos_bank}, used by a candidate"
        lane_atoms = {((rows >> (b * ROW_W)) & ((1 << ROW_W) - 1)) * banks + b for b in range(banks) if lanes >> b & 1}
        a_atoms = list(range(a_start, a_start + a_len))
        b_atoms = list(range(b_start, b_start + b_len))
        assert a_len + b_len <= banks, f"chunk of {a_len} + {b_len} candidates"
        assert lane_atoms == set(a_atoms + b_atoms) and len(lane_atoms) == a_len + b_len, (
            f"lanes read atoms {sorted(lane_atoms)}, the tag names {a_atoms} and {b_atoms}")

        if end:
            assert not (first or last or lanes or ipos), "end chunk carries more"
            assert self.open_atom is None, f"end chunk inside atom {self.open_atom}"
            assert self.atoms_done == len(job.atoms), f"end chunk after {self.atoms_done} of {len(job.atoms)} atoms"
            self.end_cycle = self.cycle
            return
        assert first or last or lanes or ipos, "chunk carries nothing"

        if first:
            k = self.atoms_started
            assert self.open_atom is None, f"atom {i_atom} starts inside atom {self.open_atom}"
            assert k < len(job.atoms), f"atom {i_atom} started after the last one"
            assert i_atom == job.atoms[k], f"atom {i_atom} started, walk order has {job.atoms[k]}"
            assert self.ipos_loaded == i_atom, f"atom {i_atom} starts with record {self.ipos_loaded} loaded"
            if job.excl:
                assert len(self.rows_accepted) > k and self.rows_accepted[k] < self.cycle, (
                    f"first chunk of atom {i_atom} before its row reached the packer")
            self.ipos_loaded = None
            self.open_atom = i_atom
            self.open_candidates = []
            self.open_pieces = []
            self.open_cursor = (0, 0)
            self.atoms_started += 1
        if lanes or a_len or b_len:
            assert self.open_atom is not None and i_atom == self.open_atom, (
                f"candidates for atom {i_atom} with atom {self.open_atom} open")
            self.open_candidates += a_atoms + b_atoms
            self.lanes_used += a_len + b_len
        if first or lanes or last:
            pieces = [(a_start, a_len)] + ([(b_start, b_len)] if b_len else []) if a_len else []
            self.open_cursor = policy_step(job.ranges[self.atoms_started - 1], self.open_cursor, pieces, banks)
            self.open_pieces.append(pieces)
        if ipos:
            atom = ((rows >> (ipos_bank * ROW_W)) & ((1 << ROW_W) - 1)) * banks + ipos_bank
            assert self.ipos_loaded is None, f"record {atom} loaded over record {self.ipos_loaded}"
            assert not (first and atom == i_atom), "record read in its own first chunk"
            self.ipos_loaded = atom
            self.ipos_loads += 1
            if not (lanes or first or last):
                self.ipos_alone += 1
        if last:
            k = self.atoms_done
            assert self.open_atom is not None and i_atom == self.open_atom, f"atom {i_atom} ends but is not open"
            want = job.expected[k]
            assert self.open_candidates == want, (
                f"atom {i_atom} (walk position {k}): candidates {self.open_candidates[:40]} (of "
                f"{len(self.open_candidates)}), expected {want[:40]} (of {len(want)})")
            self.model_chunks += len(build.atom_chunks(job.ranges[k], banks, build.POLICY_NEXT_RANGE))
            self.open_atom = None
            self.atoms_done += 1

    def drive(self):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle

        # Drain as the engine drives it: the DMA drops landed beats.
        self.drain_driven = self.drain_request
        dut.drain.value = self.drain_driven
        if self.drain_driven:
            self.clear_traffic()
            dut.brd_valid.value = 0
            dut.brd_req_ready.value = 0
            dut.row_ready.value = 0
            dut.credit_return.value = 0
            dut.start.value = 0
            return

        self.drive_start()

        self.req_ready = int(rng.random() < self.req_ready_probability)
        dut.brd_req_ready.value = self.req_ready

        if self.offered is None and self.beat_queue and self.beat_queue[0][0] <= cycle and \
                rng.random() < self.valid_probability:
            _, addr = self.beat_queue.popleft()
            data, err = self.job.read_beat(addr)
            number = self.beats_landed
            self.offered = (number, data, err)
        if self.offered is not None:
            dut.brd_valid.value = 1
            dut.brd_data.value = self.offered[1]
            dut.brd_err.value = int(self.offered[2])
        else:
            dut.brd_valid.value = 0

        self.row_ready = int(rng.random() < self.row_ready_probability)
        dut.row_ready.value = self.row_ready

        # The packer returns a credit once the chunk has left the filter.
        self.credit_return = 0
        if self.chunk_queue and self.chunk_queue[0] + FILT_LAT <= cycle and rng.random() < self.credit_probability:
            self.chunk_queue.popleft()
            self.outstanding -= 1
            self.credit_return = 1
        dut.credit_return.value = self.credit_return

    def drive_start(self):
        dut = self.dut
        job = self.start_pending
        if job is None:
            dut.start.value = 0
            return
        size, ctrl, lo, hi = job.grid.registers()
        dut.start.value = 1
        dut.start_cell_addr.value = job.cell_addr
        dut.start_excl_addr.value = job.excl_addr
        dut.start_excl.value = int(job.excl)
        dut.grid_size.value = size
        dut.grid_ctrl.value = ctrl
        dut.home_lo.value = lo
        dut.home_hi.value = hi
        dut.atom_count.value = job.atom_count
        self.start_pending = None
        self.start_cycle = self.cycle + 1

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------
    def begin(self, job):
        self.clear_job()
        self.job = job
        self.start_pending = job

    async def wait_idle(self, limit=50):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.field("walk_idle"):
                return
        raise AssertionError("walker not idle")

    async def run_job(self, job, limit=None):
        """Runs one walk to its end chunk or its table failure and checks it all."""
        await self.wait_idle()
        self.begin(job)
        if limit is None:
            limit = 5000 + 100 * len(job.jobs) + 20 * (job.candidates // self.banks + 2 * len(job.atoms)) + \
                100 * len(job.home)
        begin = self.cycle
        while True:
            await RisingEdge(self.dut.clk)
            if job.cause is None and self.end_cycle is not None:
                break
            if job.cause is not None and self.err_cycle is not None:
                break
            assert self.cycle - begin < limit, (
                f"walk not finished after {limit} cycles: {self.atoms_done} of {len(job.atoms)} atoms, "
                f"{self.jobs_accepted} of {len(job.jobs)} jobs, {len(self.rows_accepted)} rows")
        if job.cause is not None:
            assert self.chunks == 0, "chunks after a table failure"
            # Every accepted job's beats are taken before the walker goes idle.
            await self.wait_idle(limit=2000 + 20 * sum(b for _, b, _ in job.jobs))
            assert not self.beat_queue and self.offered is None, "walker idle with beats still to land"
            assert self.request is None, "walker idle with a read job pending"
        else:
            await self.wait_idle(FINISH_IDLE_CYCLES + 2)
            assert self.jobs_accepted == len(job.jobs), f"{self.jobs_accepted} of {len(job.jobs)} read jobs"
            assert len(self.rows_accepted) == (len(job.atoms) if job.excl else 0), "rows passed on"
        # Credits come home after the end.
        for _ in range(200):
            if not self.chunk_queue:
                break
            await RisingEdge(self.dut.clk)
        return self.cycle - begin

    def lane_figures(self):
        """Lane slots carrying a candidate, per issued chunk and per walk cycle."""
        if not self.chunks:
            return 0.0, 0.0
        cycles = self.end_cycle - self.first_chunk_cycle + 1
        return self.lanes_used / (self.banks * self.chunks), self.lanes_used / (self.banks * cycles)

    async def drain(self, hold=None):
        self.drain_request = 1
        await self.cycles(2)
        for _ in range(DRAIN_IDLE_CYCLES):
            if self.field("walk_idle"):
                break
            await RisingEdge(self.dut.clk)
        assert self.field("walk_idle"), "walker not idle during drain"
        await self.cycles(hold if hold is not None else self.rng.randint(0, 3))
        self.clear_job()
        self.drain_request = 0
        await self.cycles(2)


async def started(dut, seed):
    bench = Bench(dut, seed)
    await bench.start_clock()
    return bench


# =============================================================================
# Scenarios
# =============================================================================
def full_grid(size, reach, periodic=(1, 1, 1)):
    return Grid(size, reach, periodic, (0, 0, 0), tuple(n - 1 for n in size))


def random_grid(rng, reach=None):
    reach = reach or rng.choice((1, 2))
    span = 2 * reach + 1
    periodic = tuple(rng.random() < 0.5 for _ in range(3))
    size = tuple(rng.randint(span if p else 1, span + 3) for p in periodic)
    lo, hi = [], []
    for n in size:
        a, b = sorted((rng.randrange(n), rng.randrange(n)))
        lo.append(a)
        hi.append(b)
    return Grid(size, reach, periodic, lo, hi)


def model_walk(job, banks, policy):
    """The model's chunk count for the walk, with the next-range policy."""
    model_grid = build.Grid(nx=job.grid.nx, ny=job.grid.ny, nz=job.grid.nz, reach=job.grid.reach,
                            periodic=job.grid.periodic, home_lo=job.grid.lo, home_hi=job.grid.hi)
    return build.walk_cycles(model_grid, job.cells, banks, policy)


def check_lane_slots(bench, job):
    """Chunks of a walk at full rate against the model's count, and the figures of both policies."""
    one = model_walk(job, bench.banks, build.POLICY_ONE_RANGE)
    both = model_walk(job, bench.banks, build.POLICY_NEXT_RANGE)
    per_chunk, per_cycle = bench.lane_figures()
    walk_cycles = bench.end_cycle - bench.first_chunk_cycle + 1
    bench.log.info(
        "lane slots over %d chunks in %d cycles: %.1f%% per walk cycle; model, without the table fill: "
        "%.1f%% with one range a chunk (%d chunks), %.1f%% with the next range (%d chunks)",
        bench.chunks, walk_cycles, 100 * per_cycle,
        100 * one.candidates / (bench.banks * (one.chunks + one.i_only + one.end)), one.chunks + one.i_only + one.end,
        100 * both.candidates / (bench.banks * (both.chunks + both.i_only + both.end)),
        both.chunks + both.i_only + both.end)
    assert bench.chunks == both.chunks + both.i_only + both.end, (
        f"{bench.chunks} chunks, the model's next-range walk takes {both.chunks + both.i_only + both.end}")
    return per_cycle


def log_walk(bench, name, job, cycles):
    per_chunk, per_cycle = bench.lane_figures()
    bench.log.info(
        "%s: %s, %d atoms, %d candidates, %d chunks (%d record reads alone of %d), %d cycles, "
        "lane slots %.1f%% per chunk and %.1f%% per walk cycle, most credits out %d, model ranges checked %d, "
        "candidate chunks %d against %d in the model's next-range walk",
        name, job.grid, len(job.atoms), job.candidates, bench.chunks, bench.ipos_alone, bench.ipos_loads, cycles,
        100 * per_chunk, 100 * per_cycle, bench.max_outstanding, job.model_checked,
        bench.chunks - bench.ipos_alone - 1, bench.model_chunks)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_idle_after_reset(dut):
    """Idle and silent after reset, then a walk started in the first cycle after reset."""
    bench = await started(dut, 201)
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert bench.field("walk_idle"), "walk_idle low without a job"
        for name in QUIET_IN_RESET:
            assert not bench.field(name), f"{name} high without a job"
    job = make_job(bench.rng, full_grid((3, 3, 3), 1), max_count=3)
    await bench.reset(3, job)
    while bench.end_cycle is None:
        assert bench.cycle < 20000, "walk not finished"
        await RisingEdge(dut.clk)
    await bench.wait_idle()


@cocotb.test()
async def test_minimum_grids(dut):
    """The minimum periodic grid of 2R + 1 cells for R = 1 and 2, with and without exclusions."""
    bench = await started(dut, 202)
    for reach in (1, 2):
        span = 2 * reach + 1
        for excl in (True, False):
            job = make_job(bench.rng, full_grid((span, span, span), reach), max_count=3, excl=excl)
            cycles = await bench.run_job(job)
            log_walk(bench, f"R={reach} excl={excl}", job, cycles)


@cocotb.test()
async def test_open_axes(dut):
    """Open axes clip the shell, with windows at the grid edges and inside it."""
    bench = await started(dut, 203)
    rng = bench.rng
    cases = [
        Grid((6, 5, 4), 1, (0, 0, 0), (0, 0, 0), (5, 4, 3)),
        Grid((6, 5, 4), 1, (0, 0, 0), (1, 1, 1), (4, 3, 2)),
        Grid((7, 6, 6), 2, (0, 0, 0), (2, 2, 2), (4, 3, 3)),
        Grid((7, 5, 6), 2, (1, 0, 0), (0, 1, 0), (6, 3, 5)),
        Grid((4, 7, 5), 2, (0, 1, 1), (0, 0, 0), (3, 6, 4)),
        Grid((1, 1, 1), 1, (0, 0, 0), (0, 0, 0), (0, 0, 0)),
        Grid((2, 1, 3), 2, (0, 0, 0), (0, 0, 0), (1, 0, 2)),
    ]
    for grid in cases:
        job = make_job(rng, grid, max_count=4, excl=rng.random() < 0.5)
        cycles = await bench.run_job(job)
        log_walk(bench, "open", job, cycles)


@cocotb.test()
async def test_wrapped_rows(dut):
    """Rows of home cells in index order wrap in x into two ranges, and long ranges take several chunks."""
    bench = await started(dut, 204)
    rng = bench.rng
    for reach, size in ((1, (4, 3, 3)), (2, (6, 5, 5)), (2, (9, 5, 5))):
        grid = full_grid(size, reach)
        job = make_job(rng, grid, max_count=6, excl=True)
        cycles = await bench.run_job(job)
        log_walk(bench, "wrapped", job, cycles)


@cocotb.test()
async def test_empty_cells_and_window(dut):
    """Mostly empty cells, every home cell empty, and an empty home window."""
    bench = await started(dut, 205)
    rng = bench.rng
    grid = full_grid((5, 5, 5), 2)
    counts = [rng.choice((0, 0, 0, 0, 1, 5)) for _ in range(grid.ncells)]
    job = make_job(rng, grid, counts=counts, excl=True)
    cycles = await bench.run_job(job)
    log_walk(bench, "sparse", job, cycles)

    grid = Grid((5, 4, 3), 1, (0, 0, 0), (1, 1, 1), (3, 2, 1))
    counts = [0 if c in set(grid.home_cells()) else rng.randint(0, 3) for c in range(grid.ncells)]
    job = make_job(rng, grid, counts=counts, excl=True)
    await bench.run_job(job)
    assert bench.chunks == 1, "a window of empty cells takes more than the end chunk"

    for lo, hi in (((2, 0, 0), (1, 3, 3)), ((0, 3, 0), (3, 2, 3)), ((0, 0, 1), (3, 3, 0))):
        grid = Grid((4, 4, 4), 1, (0, 0, 0), lo, hi)
        job = make_job(rng, grid, max_count=3, excl=True)
        await bench.run_job(job)
        assert bench.chunks == 1 and bench.jobs_accepted == 1, "an empty window takes more than the table and end chunk"

    # An atom with no candidates still gets its chunk.
    grid = Grid((3, 3, 3), 1, (1, 1, 1), (1, 1, 1), (1, 1, 1))
    counts = [0] * grid.ncells
    counts[grid.index(1, 1, 1)] = 1
    job = make_job(rng, grid, counts=counts, excl=False)
    await bench.run_job(job)
    assert job.expected == [[]] and bench.atoms_done == 1


@cocotb.test()
async def test_cell_order(dut):
    """Cells stored out of x-fastest order, with gaps, and a halo block between the home cells."""
    bench = await started(dut, 206)
    rng = bench.rng
    for order in ("random", "reverse", "halo_block"):
        grid = Grid((7, 6, 5), 2, (0, 0, 0), (2, 2, 1), (4, 3, 3))
        job = make_job(rng, grid, max_count=4, order=order, gaps=0.2, excl=True)
        cycles = await bench.run_job(job)
        log_walk(bench, order, job, cycles)


@cocotb.test()
async def test_large_cells(dut):
    """Cells of up to 40 atoms, so ranges take several chunks from any bank."""
    bench = await started(dut, 207)
    rng = bench.rng
    grid = Grid((4, 4, 3), 1, (1, 1, 0), (0, 0, 0), (2, 3, 2))
    job = make_job(rng, grid, max_count=40, excl=True, gaps=0.3)
    cycles = await bench.run_job(job)
    log_walk(bench, "large cells", job, cycles)


@cocotb.test()
async def test_table_errors(dut):
    """INDEX and AXI_READ at the first, a middle and the last entry, then a clean walk."""
    bench = await started(dut, 208)
    rng = bench.rng
    grid = full_grid((6, 5, 4), 1)
    ncells = grid.ncells
    last_beat = ceil_div(ncells, CELLS_PER_BEAT) - 1
    for where in (0, ncells // 2, ncells - 1):
        job = make_job(rng, grid, max_count=3, excl=True)
        cells = list(job.cells)
        first, count = cells[where]
        cells[where] = (job.atom_count - count + 1, count) if count else (job.atom_count + 1, 0)
        bad = Job(rng, grid, cells, job.atom_count, True)
        assert bad.cause == model.CAUSE_INDEX
        await bench.run_job(bad)
        bench.log.info("INDEX at entry %d: %d read jobs", where, bench.jobs_accepted)
    for beat in (0, last_beat // 2, last_beat):
        job = make_job(rng, grid, max_count=3, excl=True, table_errors=(beat,))
        assert job.cause == model.CAUSE_AXI_READ
        await bench.run_job(job)
        bench.log.info("AXI_READ in beat %d: %d read jobs", beat, bench.jobs_accepted)

    # An index error behind a read error, and the reverse, in one table
    job = make_job(rng, grid, max_count=3, excl=True)
    cells = list(job.cells)
    cells[5] = (job.atom_count, 1)
    bad = Job(rng, grid, cells, job.atom_count, True, table_errors=(1,))
    assert bad.cause == model.CAUSE_INDEX
    await bench.run_job(bad)
    cells = list(job.cells)
    cells[CELLS_PER_BEAT + 3] = (job.atom_count, 1)
    bad = Job(rng, grid, cells, job.atom_count, True, table_errors=(0,))
    assert bad.cause == model.CAUSE_AXI_READ
    await bench.run_job(bad)

    # A failing beat fails all its entries, ahead of a bad entry inside it
    cells = list(job.cells)
    cells[CELLS_PER_BEAT + 2] = (job.atom_count, 1)
    bad = Job(rng, grid, cells, job.atom_count, True, table_errors=(1,))
    assert bad.cause == model.CAUSE_AXI_READ
    await bench.run_job(bad)

    # first + count is a 17-bit sum that must not wrap
    grid = full_grid((3, 3, 3), 1)
    job = make_job(rng, grid, max_count=2, excl=False)
    cells = list(job.cells)
    cells[13] = (0xFFFF, 1)
    bad = Job(rng, grid, cells, job.atom_count, False)
    await bench.run_job(bad)

    job = make_job(rng, full_grid((5, 5, 5), 2), max_count=3, excl=True)
    await bench.run_job(job)


@cocotb.test()
async def test_row_errors(dut):
    """Row beats with read errors reach the packer with their flag, in order."""
    bench = await started(dut, 209)
    rng = bench.rng
    grid = full_grid((3, 3, 3), 1)
    job = make_job(rng, grid, max_count=3, excl=True)
    rows = [job.excl_addr + BEAT_BYTES * a for a in job.atoms]
    errors = [rows[0], rows[len(rows) // 2], rows[-1]]
    job = Job(rng, grid, job.cells, job.atom_count, True, row_errors=errors, excl_addr=job.excl_addr)
    await bench.run_job(job)


@cocotb.test()
async def test_rows_follow_entries(dut):
    """Row jobs go out as their entries land, ahead of the end of a long table."""
    bench = await started(dut, 210)
    rng = bench.rng
    bench.latency = (20, 30)
    bench.beat_gap = (1, 3)
    grid = Grid((16, 16, 16), 1, (1, 1, 1), (0, 0, 0), (1, 1, 1))
    job = make_job(rng, grid, max_count=1, excl=True)
    await bench.run_job(job)
    assert bench.first_row_job_cycle is not None and bench.first_row_job_cycle < bench.table_last_cycle, (
        "first row job only after the whole table landed")


@cocotb.test()
async def test_credits(dut):
    """A slow packer holds the walker at LB_CREDITS chunks outstanding."""
    bench = await started(dut, 211)
    rng = bench.rng
    bench.credit_probability = 0.1
    job = make_job(rng, full_grid((3, 3, 3), 1), max_count=4, excl=False)
    await bench.run_job(job, limit=200000)
    assert bench.max_outstanding == LB_CREDITS, f"at most {bench.max_outstanding} chunks outstanding"


@cocotb.test()
async def test_drain_mid_walk(dut):
    """A drain in mid-walk, in the table and in the rows, then a clean walk."""
    bench = await started(dut, 212)
    rng = bench.rng
    for wait_for in ("table", "rows", "chunks", "chunks"):
        job = make_job(rng, full_grid((5, 5, 5), 2), max_count=4, excl=True)
        bench.begin(job)
        for _ in range(100000):
            await RisingEdge(dut.clk)
            if wait_for == "table" and bench.table_landed >= 2:
                break
            if wait_for == "rows" and len(bench.rows_accepted) >= 3:
                break
            if wait_for == "chunks" and bench.chunks >= rng.randint(5, 300):
                break
        await bench.drain()
        job = make_job(rng, full_grid((3, 3, 3), 1), max_count=4, excl=True)
        await bench.run_job(job)


@cocotb.test()
async def test_reset_mid_walk(dut):
    """Reset in mid-walk, then a walk started in the first cycle after reset."""
    bench = await started(dut, 213)
    rng = bench.rng
    for _ in range(3):
        job = make_job(rng, full_grid((5, 5, 5), 2), max_count=4, excl=True)
        bench.begin(job)
        target = rng.randint(1, 200)
        for _ in range(100000):
            await RisingEdge(dut.clk)
            if bench.chunks >= target:
                break
        job = make_job(rng, full_grid((3, 3, 3), 1), max_count=4, excl=True)
        await bench.reset(rng.randint(1, 4), job)
        while bench.end_cycle is None:
            await RisingEdge(dut.clk)
            assert bench.cycle < 10 ** 6
        await bench.wait_idle()


@cocotb.test()
async def test_random_walks(dut):
    """Random grids, windows, orders and traffic."""
    bench = await started(dut, 214)
    rng = bench.rng
    for number in range(24):
        bench.req_ready_probability = rng.choice((0.2, 0.5, 1.0))
        bench.valid_probability = rng.choice((0.5, 1.0))
        bench.row_ready_probability = rng.choice((0.3, 0.7, 1.0))
        bench.credit_probability = rng.choice((0.3, 1.0))
        grid = random_grid(rng)
        job = make_job(rng, grid, max_count=rng.choice((1, 3, 8, 20)), order=rng.choice(("index", "random", "halo_block")),
                       gaps=rng.choice((0.0, 0.3)), excl=rng.random() < 0.6, max_atoms=bench.max_atoms)
        cycles = await bench.run_job(job)
        log_walk(bench, f"random {number}", job, cycles)


@cocotb.test()
async def test_lane_slots(dut):
    """Lane slots on cells of water density (R = 2, 7 cells per axis), over a home row that wraps in x."""
    bench = await started(dut, 215)
    await lane_slots(bench)


async def lane_slots(bench):
    rng = bench.rng
    bench.req_ready_probability = 1.0
    bench.valid_probability = 1.0
    bench.row_ready_probability = 1.0
    bench.credit_probability = 1.0
    bench.latency = (50, 200)
    grid = Grid((7, 7, 7), 2, (1, 1, 1), (0, 3, 3), (6, 3, 3))
    per_cell = min(12, bench.max_atoms // grid.ncells)
    counts = [rng.randint(per_cell - 1, per_cell + (per_cell < 12)) for _ in range(grid.ncells)]
    job = make_job(rng, grid, counts=counts, excl=True, max_atoms=bench.max_atoms)
    cycles = await bench.run_job(job, limit=10 ** 6)
    log_walk(bench, "water density", job, cycles)
    check_lane_slots(bench, job)
