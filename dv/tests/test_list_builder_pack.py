# =============================================================================
# test_list_builder_pack.py : list packer against the model's list packing
# =============================================================================

import random
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from vmd_model import build
from vmd_model.defs import read_defs
from vmd_model.model import CAUSE_AXI_READ, CAUSE_INDEX, CAUSE_LIST_FORMAT, CAUSE_LIST_FULL, CAUSE_NONE
from vmd_model.numeric import CLASS_EXCLUDED, CLASS_HEADER, CLASS_NORMAL, CLASS_SCALED14

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
DEFS = read_defs()
ATOM_W = DEFS["ATOM_W"]
LIST_MAX = DEFS["LB_LIST_MAX"]
CREDITS = DEFS["LB_CREDITS"]
OUT_BEATS = DEFS["LB_OUT_BEATS"]
EXCL_WORDS = DEFS["EXCL_WORDS"]
TAG_I = DEFS["LB_TAG_I_LSB"]
TAG_FIRST = DEFS["LB_TAG_FIRST_BIT"]
TAG_LAST = DEFS["LB_TAG_LAST_BIT"]
TAG_END = DEFS["LB_TAG_END_BIT"]
TAG_A_START = DEFS["LB_TAG_A_START_LSB"]
TAG_A_LEN = DEFS["LB_TAG_A_LEN_LSB"]
TAG_B_START = DEFS["LB_TAG_B_START_LSB"]
TAG_B_LEN = DEFS["LB_TAG_B_LEN_LSB"]
BEAT_BYTES = 64
WORD_BYTES = 2
CLASS_SHIFT = DEFS["LW_CLASS_LSB"]
ATOM_MASK = (1 << ATOM_W) - 1
CLOCK_PS = 2500

QUIET_IN_RESET = ("row_ready", "credit_return", "bwr_req_valid", "bwr_data_valid", "done", "err_valid")

# Cycles a build may take per chunk and per written beat, past a fixed margin
CYCLES_MARGIN = 600
CYCLES_PER_CHUNK = 8
CYCLES_PER_BEAT = 16
DRAIN_IDLE_CYCLES = 64


# =============================================================================
# Build plans
# =============================================================================
@dataclass
class AtomPlan:
    """One i atom: its candidate ranges, the candidates passed and its row."""
    i: int
    ranges: list
    passed: set
    row: list = None
    row_err: bool = False
    pieces: list = None

    def sequence(self):
        return [j for start, end in self.ranges for j in range(start, end)]


@dataclass
class BuildPlan:
    """Chunk stream of a build and the outcome that the model gives for it."""
    atoms: list
    atom_count: int
    capacity: int
    excl: bool
    words: list
    nlists: int
    npairs: int
    cause: object
    walk_err: object = None
    list_addr: int = 0
    label: str = ""
    chunks: list = field(default_factory=list)


def encode_tag(i=0, first=False, last=False, end=False, a=(0, 0), b=(0, 0)):
    return ((i << TAG_I) | (int(first) << TAG_FIRST) | (int(last) << TAG_LAST) | (int(end) << TAG_END)
            | (a[0] << TAG_A_START) | (a[1] << TAG_A_LEN) | (b[0] << TAG_B_START) | (b[1] << TAG_B_LEN))


def make_chunks(plan, num_banks, rng, empty_probability=0.0):
    """(tag, pass mask, atom index, first) of every chunk, then the end chunk.

    An atom's pieces are the model's chunks unless the plan gives its own.
    An atom without candidates still gets one chunk, and empty chunks may
    stand between others, as the walker's i record reads do.
    """
    chunks = []
    for index, atom in enumerate(plan.atoms):
        pieces = atom.pieces if atom.pieces is not None else walk_pieces(atom.ranges, num_banks,
                                                                         rng.random() < 0.5)
        pieces = [list(p) for p in pieces] or [[]]
        out = []
        for piece in pieces:
            if out and rng.random() < empty_probability:
                out.append([])
            out.append(piece)
        for k, piece in enumerate(out):
            mask = 0
            lanes = set()
            for start, length in piece:
                for atom_j in range(start, start + length):
                    lane = atom_j % num_banks
                    assert lane not in lanes, "two candidates of one chunk share a lane"
                    lanes.add(lane)
                    if atom_j in atom.passed:
                        mask |= 1 << lane
            a = piece[0] if len(piece) > 0 else (0, 0)
            b = piece[1] if len(piece) > 1 else (0, 0)
            tag = encode_tag(atom.i, k == 0, k == len(out) - 1, False, a, b)
            chunks.append((tag, mask, index, k == 0))
    chunks.append((encode_tag(end=True), 0, len(plan.atoms), False))
    return chunks


def random_pieces(ranges, num_banks, rng):
    """Chunks of random lengths, with the next range's start in free lanes."""
    queue = [list(r) for r in ranges]
    pieces = []
    while queue:
        start, end = queue[0]
        a_len = min(rng.randint(1, num_banks), end - start)
        queue[0][0] += a_len
        if queue[0][0] == end:
            queue.pop(0)
        piece = [(start, a_len)]
        if queue and a_len < num_banks and queue[0][0] != start + a_len and rng.random() < 0.6:
            used = {(start + k) % num_banks for k in range(a_len)}
            b_start, b_end = queue[0]
            room = 0
            while room < b_end - b_start and (b_start + room) % num_banks not in used:
                room += 1
            if room:
                b_len = rng.randint(1, room)
                piece.append((b_start, b_len))
                queue[0][0] += b_len
                if queue[0][0] == b_end:
                    queue.pop(0)
        pieces.append(piece)
    return pieces


def walk_pieces(ranges, num_banks, next_range):
    """Chunks as the walker issues them: one range, or with next_range the
    start of the next range in the lanes that the last chunk of a range left
    free."""
    queue = [list(r) for r in ranges]
    pieces = []
    while queue:
        start, end = queue[0]
        a_len = min(num_banks, end - start)
        queue[0][0] += a_len
        if queue[0][0] == end:
            queue.pop(0)
        piece = [(start, a_len)]
        if next_range and queue and a_len < num_banks and queue[0][0] != start + a_len:
            used = {(start + k) % num_banks for k in range(a_len)}
            b_start, b_end = queue[0]
            b_len = 0
            while b_len < b_end - b_start and (b_start + b_len) % num_banks not in used:
                b_len += 1
            if b_len:
                piece.append((b_start, b_len))
                queue[0][0] += b_len
                if queue[0][0] == b_end:
                    queue.pop(0)
        pieces.append(piece)
    return pieces


def check_row(row, atom_count):
    """Cause of a row that read without error: LIST_FORMAT ranks before INDEX."""
    classes = [word >> CLASS_SHIFT for word in row]
    if CLASS_HEADER in classes:
        return CAUSE_LIST_FORMAT
    if any(k != CLASS_NORMAL and (word & ATOM_MASK) >= atom_count for word, k in zip(row, classes)):
        return CAUSE_INDEX
    return None


def row_classes(row):
    """Class of each partner named by a row, from its lowest word."""
    out = {}
    for word in row:
        if word >> CLASS_SHIFT in (CLASS_EXCLUDED, CLASS_SCALED14):
            out.setdefault(word & ATOM_MASK, word >> CLASS_SHIFT)
    return out


def list_words(lists):
    words = []
    for i, part, classes in lists:
        words += [(CLASS_HEADER << CLASS_SHIFT) | i, len(part)]
        words += [(k << CLASS_SHIFT) | j for j, k in zip(part, classes)]
    return words


def decode_cell(word):
    return int(word) & 0xFFFF, int(word) >> 16


def walk_atoms(grid, cells):
    """(i atom, cell) in walk order: home cells by index, atoms in order."""
    return [(first + k, cell) for cell in grid.home_cells() for first, count in [cells[cell]] for k in range(count)]


def pack_stream(atoms, capacity, excl, atom_count):
    """Lists and cause of a chunk stream, with the model's row rules and words.

    The model packs lists from a whole walk, so for a stream of random ranges
    and pass masks the candidate sequence is packed here by the rules of the
    specification, with the model's row checks, row classes and list words.
    """
    lists = []
    used = 0
    for atom in atoms:
        classes = {}
        if excl:
            if atom.row_err:
                return lists, CAUSE_AXI_READ
            cause = check_row(atom.row, atom_count)
            if cause:
                return lists, cause
            classes = row_classes(atom.row)
        listed = [j for j in atom.sequence() if j in atom.passed]
        for start in range(0, len(listed), LIST_MAX):
            part = listed[start:start + LIST_MAX]
            if used + 2 + len(part) > capacity:
                return lists, CAUSE_LIST_FULL
            lists.append((atom.i, part, [classes.get(j, 0) for j in part]))
            used += 2 + len(part)
    return lists, None


def stream_plan(atoms, atom_count, capacity, excl, label):
    lists, cause = pack_stream(atoms, capacity, excl, atom_count)
    words = list_words(lists)
    return BuildPlan(atoms, atom_count, capacity, excl, words, len(lists), sum(len(j) for _, j, _ in lists),
                     cause, label=label)


def random_ranges(rng, atom_count, total, pieces=None):
    """Disjoint ascending-free ranges holding about total candidates."""
    pieces = pieces or rng.randint(1, 5)
    sizes = [total // pieces] * pieces
    sizes[-1] += total - sum(sizes)
    ranges = []
    taken = []
    for size in sizes:
        if size <= 0:
            continue
        for _ in range(100):
            start = rng.randrange(0, atom_count - size + 1)
            if all(start + size <= s or start >= e for s, e in taken):
                break
        else:
            raise ValueError("no room for a range")
        taken.append((start, start + size))
        ranges.append((start, start + size))
    return ranges


def random_row(rng, atom_count, sequence, fill=0.5):
    """Row words naming some candidates, others and junk in class-0 words."""
    row = []
    for _ in range(EXCL_WORDS):
        pick = rng.random()
        if pick < 1.0 - fill:
            row.append(rng.getrandbits(CLASS_SHIFT))
        elif pick < 1.0 - fill / 3 and sequence:
            row.append((rng.choice((1, 2)) << CLASS_SHIFT) | rng.choice(sequence))
        else:
            row.append((rng.choice((1, 2)) << CLASS_SHIFT) | rng.randrange(atom_count))
    return row


def random_atoms(rng, count, atom_count, excl, sizes=None, pass_probability=None, row_fill=0.5):
    atoms = []
    first = rng.randrange(0, max(1, atom_count - count))
    for k in range(count):
        size = sizes[k] if sizes is not None else rng.choice((0, 1, rng.randint(2, 40), rng.randint(40, 120)))
        ranges = random_ranges(rng, atom_count, size) if size else []
        seq = [j for s, e in ranges for j in range(s, e)]
        p = pass_probability if pass_probability is not None else rng.choice((0.1, 0.3, 0.6, 1.0))
        passed = {j for j in seq if rng.random() < p}
        row = random_row(rng, atom_count, seq, row_fill) if excl else None
        atoms.append(AtomPlan(first + k, ranges, passed, row))
    return atoms


# -----------------------------------------------------------------------------
# Plans from the model's walk
# -----------------------------------------------------------------------------
def model_plan(grid, cell_words, frac, fc, capacity, rows=None, row_errors=frozenset(), cell_errors=frozenset(),
               label=""):
    """The model's build of a grid, with the walk as chunks.

    Candidates come from the model's walk and pass bits from its filter, so
    the expected words, counts and cause are the model's build_list.
    """
    frac = np.asarray(frac, dtype=np.int64)
    atom_count = len(frac)
    excl_row = (lambda atom: rows[atom]) if rows is not None else None
    result = build.build_list(grid, cell_words, frac, fc, capacity, excl_row, cell_errors, row_errors)
    cells = [decode_cell(w) for w in cell_words]
    walk_err = None
    atoms = []
    table_fails = bool(cell_errors) or any(first + count > atom_count for first, count in cells)
    if table_fails:
        walk_err = result.cause
    else:
        for i_atom, i_cell in walk_atoms(grid, cells):
            ranges = build.candidate_ranges(grid, cells, i_atom, i_cell)
            seq = [j for s, e in ranges for j in range(s, e)]
            pos_i = tuple(int(v) for v in frac[i_atom])
            passed = {j for j in seq if build.filter_pass(fc, pos_i, tuple(int(v) for v in frac[j]))}
            row = [int(w) for w in rows[i_atom]] if rows is not None else None
            atoms.append(AtomPlan(i_atom, ranges, passed, row, i_atom in row_errors))
    return BuildPlan(atoms, atom_count, capacity, rows is not None, [int(w) for w in result.words], result.nlists,
                     result.npairs, result.cause, walk_err=walk_err, label=label)


def box_filter(rng, cutoff_nm=1.0, box_nm=3.0):
    side = int(box_nm * 2 ** 24)
    return build.filter_setup((side, side, side, 0, 0, 0), int(round(cutoff_nm * cutoff_nm * 2 ** 24)))


def grid_scenario(rng, dims, reach=1, periodic=(True, True, True), max_per_cell=5, clustered=False):
    """Cells of random sizes over a grid, atoms loaded in cell order."""
    grid = build.Grid(*dims, reach, periodic, (0, 0, 0), tuple(n - 1 for n in dims))
    counts = [rng.randint(0, max_per_cell) for _ in range(grid.ncells)]
    cell_words = np.zeros(grid.ncells, dtype=np.uint32)
    frac = []
    loaded = 0
    for cell in range(grid.ncells):
        cell_words[cell] = loaded | (counts[cell] << 16)
        x, y, z = grid.coords(cell)
        for _ in range(counts[cell]):
            if clustered:
                frac.append((0, 0, 0))
            else:
                frac.append(tuple(int((v + rng.random()) / n * 2 ** 32) & 0xFFFFFFFF
                                  for v, n in zip((x, y, z), dims)))
        loaded += counts[cell]
    return grid, cell_words, np.asarray(frac if frac else np.zeros((0, 3)), dtype=np.int64).reshape(-1, 3)


def one_cell(count):
    """A single open cell of coincident atoms: atom k lists count - 1 - k partners."""
    grid = build.Grid(1, 1, 1, 1, (False, False, False), (0, 0, 0), (0, 0, 0))
    cell_words = np.asarray([count << 16], dtype=np.uint32)
    return grid, cell_words, np.zeros((count, 3), dtype=np.int64)


def model_rows(rng, grid, cell_words, frac, fill=0.5):
    """Random rows naming candidates, non-candidates and junk."""
    cells = [decode_cell(w) for w in cell_words]
    rows = []
    order = {atom: cell for atom, cell in walk_atoms(grid, cells)}
    for atom in range(len(frac)):
        seq = []
        if atom in order:
            seq = [j for s, e in build.candidate_ranges(grid, cells, atom, order[atom]) for j in range(s, e)]
        rows.append(random_row(rng, len(frac), seq, fill))
    return rows


# =============================================================================
# Testbench
# =============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = len(dut.in_pass)
        self.cycle = 0
        self.rst_n = 0
        self.drain = 0
        self.start = 0
        self.plan = None
        self.memory = {}
        self.req_ready_probability = 0.5
        self.data_ready_probability = 0.7
        self.issue_probability = 0.9
        self.row_probability = 0.7
        self.response_latency = (1, 40)
        self.filter_latency = 6
        self.dma_like = True
        self.clear_traffic()

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------
    def clear_traffic(self):
        self.credits = CREDITS
        self.chunk_next = 0
        self.chunks = []
        self.in_flight = deque()
        self.rows_offered = None
        self.rows_accepted = 0
        self.walk_err_at = None
        self.walk_err_cause = 0
        self.jobs = deque()
        self.responses = []
        self.accepted_beats = 0
        self.sent_beats = 0
        self.req_ready = 0
        self.data_ready = 0
        self.req_seen = None
        self.beat_seen = None
        self.outcome = None
        self.outcome_count = 0
        self.credit_returns = 0
        self.first_return = None
        self.last_return = None

    def error(self, text):
        raise AssertionError(f"cycle {self.cycle}: {text}")

    def wr_idle(self):
        return not self.jobs and not self.responses

    def owed_beats(self):
        return sum(beats - sent for _, beats, sent in self.jobs)

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.rst_n.value = self.rst_n
        dut.drain.value = self.drain
        dut.start.value = self.start
        plan = self.plan
        if plan is not None:
            dut.start_list_addr.value = plan.list_addr
            dut.start_capacity.value = plan.capacity
            dut.start_excl.value = int(plan.excl)
            dut.atom_count.value = plan.atom_count

        # Rows in walk order
        row_valid = 0
        if self.rst_n and plan is not None and plan.excl and not self.drain and self.chunks:
            if self.rows_offered is None and self.rows_accepted < len(plan.atoms) and rng.random() < self.row_probability:
                self.rows_offered = self.rows_accepted
            if self.rows_offered is not None:
                atom = plan.atoms[self.rows_offered]
                row_valid = 1
                dut.row_data.value = sum(w << (16 * k) for k, w in enumerate(atom.row))
                dut.row_err.value = int(atom.row_err)
        if not row_valid:
            self.rows_offered = None
            dut.row_err.value = 0
        dut.row_valid.value = row_valid

        # Walker: a chunk leaves on a credit, after its atom's row
        if self.rst_n and self.chunk_next < len(self.chunks) and self.credits > 0 and not self.drain:
            tag, mask, index, first = self.chunks[self.chunk_next]
            row_ok = not (plan.excl and first) or self.rows_accepted > index
            if row_ok and rng.random() < self.issue_probability:
                self.credits -= 1
                self.chunk_next += 1
                self.in_flight.append((self.cycle + self.filter_latency, tag, mask))
        if self.in_flight and self.in_flight[0][0] <= self.cycle:
            _, tag, mask = self.in_flight.popleft()
            dut.in_valid.value = 1
            dut.in_tag.value = tag
            dut.in_pass.value = mask
        else:
            dut.in_valid.value = 0
            dut.in_tag.value = 0
            dut.in_pass.value = 0

        walk_err = self.rst_n and self.walk_err_at is not None and self.walk_err_at == self.cycle
        dut.walk_err_valid.value = int(bool(walk_err))
        dut.walk_err_cause.value = self.walk_err_cause if walk_err else 0

        # Write client. Like the DMA, a job is taken only with the write path
        # idle, unless the bench takes jobs freely, and beats always go during
        # a drain.
        ready = rng.random() < self.req_ready_probability
        if self.dma_like:
            ready = ready and self.wr_idle()
        else:
            ready = ready and len(self.jobs) < 3
        self.req_ready = int(ready or bool(self.drain))
        self.data_ready = int(bool(self.drain) or rng.random() < self.data_ready_probability)
        dut.bwr_req_ready.value = self.req_ready
        dut.bwr_data_ready.value = self.data_ready
        dut.wr_idle.value = int(self.wr_idle())

    def sample(self):
        dut = self.dut
        if not self.rst_n:
            for name in QUIET_IN_RESET:
                if str(getattr(dut, name).value) != "0":
                    self.error(f"{name} high in reset")
            return

        # Rows and credits
        if self.rows_offered is not None and int(dut.row_ready.value):
            self.rows_accepted += 1
            self.rows_offered = None
        if int(dut.credit_return.value):
            self.credits += 1
            self.credit_returns += 1
            self.last_return = self.cycle
            if self.first_return is None:
                self.first_return = self.cycle
            if self.credits > CREDITS:
                self.error("more credits returned than chunks issued")

        # Jobs
        if int(dut.bwr_req_valid.value):
            job = (int(dut.bwr_req_addr.value), int(dut.bwr_req_beats.value))
            if self.req_seen is not None and self.req_seen != job:
                self.error(f"job changed before ready: {self.req_seen} then {job}")
            self.req_seen = job
            if self.req_ready and not self.drain:
                addr, beats = job
                expect = self.plan.list_addr + BEAT_BYTES * self.accepted_beats
                if addr != expect:
                    self.error(f"job at {addr:#x}, expected {expect:#x}")
                if not 1 <= beats <= OUT_BEATS:
                    self.error(f"job of {beats} beats")
                self.jobs.append([addr, beats, 0])
                self.accepted_beats += beats
                self.req_seen = None
        else:
            if self.req_seen is not None and not self.drain:
                self.error("job withdrawn before ready")
            self.req_seen = None

        # Beats
        if int(dut.bwr_data_valid.value):
            beat = (int(dut.bwr_data.value), int(dut.bwr_strb.value))
            if self.beat_seen is not None and self.beat_seen != beat:
                self.error("beat changed before ready")
            self.beat_seen = beat
            if self.data_ready:
                self.take_beat(*beat)
                self.beat_seen = None
        else:
            if self.beat_seen is not None:
                self.error("beat withdrawn before ready")
            self.beat_seen = None

        # Responses
        self.responses = [due for due in self.responses if due > self.cycle]

        # Outcome
        done = int(dut.done.value)
        err = int(dut.err_valid.value)
        if done or err:
            if done and err:
                self.error("done and err_valid together")
            if self.jobs or self.responses:
                self.error("outcome before every write response")
            self.outcome_count += 1
            self.outcome = (self.cycle, int(dut.err_cause.value) if err else CAUSE_NONE,
                            int(dut.nlists.value), int(dut.npairs.value))

    def take_beat(self, data, strb):
        if not self.jobs:
            self.error("beat without an accepted job")
        job = self.jobs[0]
        addr = job[0] + BEAT_BYTES * job[2]
        if not self.drain:
            for byte in range(BEAT_BYTES):
                if (strb >> byte) & 1:
                    if addr + byte in self.memory:
                        self.error(f"byte {addr + byte:#x} written twice")
                    self.memory[addr + byte] = (data >> (8 * byte)) & 0xFF
        job[2] += 1
        self.sent_beats += 1
        if job[2] == job[1]:
            self.jobs.popleft()
            self.responses.append(self.cycle + self.rng.randint(*self.response_latency))

    # -------------------------------------------------------------------------
    # Control
    # -------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, length=4):
        self.rst_n = 0
        self.drain = 0
        self.start = 0
        self.clear_traffic()
        await self.cycles(length)
        self.rst_n = 1

    async def begin(self, plan, empty_probability=0.1):
        """Starts a build of plan in the next cycle."""
        self.clear_traffic()
        self.plan = plan
        self.memory = {}
        if plan.walk_err is None:
            self.chunks = make_chunks(plan, self.num_banks, self.rng, empty_probability)
        else:
            self.chunks = []
            self.walk_err_at = self.cycle + 2 + self.rng.randint(0, 20)
            self.walk_err_cause = plan.walk_err
        self.start = 1
        await RisingEdge(self.dut.clk)
        self.start = 0

    def expected_memory(self, plan):
        data = np.asarray(plan.words, dtype="<u2").tobytes()
        return {plan.list_addr + k: b for k, b in enumerate(data)}

    def limit(self, plan):
        chunks = sum(len(a.sequence()) // self.num_banks + 3 for a in plan.atoms)
        beats = len(plan.words) // 32 + 2
        return CYCLES_MARGIN + CYCLES_PER_CHUNK * chunks + CYCLES_PER_BEAT * beats

    async def finish(self, plan):
        """Waits for the outcome of plan and checks it against the model."""
        limit = self.cycle + self.limit(plan)
        while self.outcome is None:
            if self.cycle > limit:
                self.error(f"{plan.label}: no outcome within {self.limit(plan)} cycles")
            await RisingEdge(self.dut.clk)
        _, cause, nlists, npairs = self.outcome
        expect_cause = plan.cause if plan.cause is not None else CAUSE_NONE
        if cause != expect_cause:
            self.error(f"{plan.label}: cause {cause}, model {expect_cause}")
        if plan.cause is None and (nlists, npairs) != (plan.nlists, plan.npairs):
            self.error(f"{plan.label}: {nlists} lists {npairs} pairs, model {plan.nlists} and {plan.npairs}")
        self.check_memory(plan)
        if plan.cause is None:
            # The next build starts in the cycle after done
            if self.credits != CREDITS or self.chunk_next != len(self.chunks):
                self.error(f"{plan.label}: {CREDITS - self.credits} credits held after done")
            if not int(self.dut.pack_idle.value):
                self.error(f"{plan.label}: not idle after done")
        else:
            await self.drain_all()
        if self.outcome_count != 1:
            self.error(f"{plan.label}: {self.outcome_count} outcome pulses")

    def check_memory(self, plan, prefix=False):
        expect = self.expected_memory(plan)
        for addr, value in self.memory.items():
            if addr not in expect:
                self.error(f"{plan.label}: byte {addr:#x} written past the lists")
            if expect[addr] != value:
                word = (addr - plan.list_addr) // WORD_BYTES
                self.error(f"{plan.label}: word {word} is {self.word_at(addr):#06x}, model "
                           f"{plan.words[word]:#06x}")
        if not prefix and len(self.memory) != len(expect):
            missing = min(set(expect) - set(self.memory))
            self.error(f"{plan.label}: {len(self.memory)} bytes written, model {len(expect)}, first missing "
                       f"word {(missing - plan.list_addr) // WORD_BYTES}")

    def word_at(self, addr):
        addr &= ~1
        return self.memory.get(addr, 0) | (self.memory.get(addr + 1, 0) << 8)

    async def drain_all(self, least=4):
        """Drain as the engine does: held until the packer is idle."""
        self.drain = 1
        self.rows_offered = None
        since = self.cycle
        await self.cycles(1)
        while self.cycle < since + least or not int(self.dut.pack_idle.value) or self.in_flight:
            if self.cycle > since + DRAIN_IDLE_CYCLES + self.filter_latency:
                self.error("not idle within a drain")
            await RisingEdge(self.dut.clk)
        self.drain = 0
        self.chunks = []
        self.chunk_next = 0
        await self.cycles(1)
        if self.jobs:
            self.error("a drained job kept beats")


async def start_bench(dut, seed):
    bench = Bench(dut, seed)
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False)
    cocotb.start_soon(bench.run())
    await bench.reset(4)
    return bench


async def run_plan(bench, plan, list_addr=None, **settings):
    for name, value in settings.items():
        setattr(bench, name, value)
    plan.list_addr = list_addr if list_addr is not None else BEAT_BYTES * bench.rng.randrange(0, 1 << 20)
    await bench.begin(plan)
    await bench.finish(plan)
    bench.dut._log.info(f"{plan.label}: cause {plan.cause}, {plan.nlists} lists, {plan.npairs} pairs, "
                        f"{len(plan.words)} words")


def random_traffic(bench):
    rng = bench.rng
    return dict(req_ready_probability=rng.choice((0.2, 0.6, 1.0)),
                data_ready_probability=rng.choice((0.3, 0.7, 1.0)),
                issue_probability=rng.choice((0.5, 0.9, 1.0)),
                filter_latency=rng.randint(1, 12),
                dma_like=rng.random() < 0.6)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_list_sizes(dut):
    """Lists of 0 to 513 entries from one cell of coincident atoms."""
    bench = await start_bench(dut, 0x1B01)
    fc = box_filter(bench.rng)
    grid, cell_words, frac = one_cell(515)
    plan = model_plan(grid, cell_words, frac, fc, 1 << 20, label="sizes")
    sizes = [len(a.passed) for a in plan.atoms]
    for size in (0, 1, 255, 256, 257, 512, 513):
        assert size in sizes, f"no list of {size} entries"

    # The whole walk is too long to simulate, so the stream packing is held to
    # the model's build of it, and the atoms of the sizes wanted are run.
    whole = stream_plan(plan.atoms, plan.atom_count, 1 << 20, False, "sizes")
    assert whole.words == plan.words and (whole.nlists, whole.npairs) == (plan.nlists, plan.npairs)
    keep = [a for a in plan.atoms if len(a.passed) in (0, 1, 2, 255, 256, 257, 512, 513)]

    # Chunks of random lengths put the 256th entry anywhere in a chunk, so
    # that lists also close and start within one chunk.
    for atom in keep[::2]:
        atom.pieces = random_pieces(atom.ranges, bench.num_banks, bench.rng)
    small = stream_plan(keep, plan.atom_count, 1 << 20, False, "sizes")
    await run_plan(bench, small, **random_traffic(bench))


@cocotb.test()
async def test_model_walk(dut):
    """Whole builds of the model's walk and filter on random grids."""
    bench = await start_bench(dut, 0x1B02)
    rng = bench.rng
    for run in range(6):
        dims = (rng.randint(3, 4), rng.randint(3, 4), rng.randint(3, 4))
        grid, cell_words, frac = grid_scenario(rng, dims, max_per_cell=rng.choice((2, 4, 6)))
        fc = box_filter(rng, cutoff_nm=rng.choice((0.6, 1.0, 1.4)))
        rows = model_rows(rng, grid, cell_words, frac) if run % 2 else None
        plan = model_plan(grid, cell_words, frac, fc, 1 << 24, rows=rows, label=f"walk {run}")
        await run_plan(bench, plan, **random_traffic(bench))


@cocotb.test()
async def test_random_streams(dut):
    """Random ranges and pass masks, short and long lists, mid-beat starts."""
    bench = await start_bench(dut, 0x1B03)
    rng = bench.rng
    for run in range(10):
        atom_count = rng.choice((300, 4096, 16384))
        excl = rng.random() < 0.5
        atoms = random_atoms(rng, rng.randint(1, 30), atom_count, excl)
        for atom in atoms:
            atom.pieces = random_pieces(atom.ranges, bench.num_banks, rng)
        plan = stream_plan(atoms, atom_count, 1 << 24, excl, f"stream {run}")
        await run_plan(bench, plan, **random_traffic(bench))


@cocotb.test()
async def test_short_lists(dut):
    """Many lists of one to three entries, each starting mid-beat."""
    bench = await start_bench(dut, 0x1B04)
    rng = bench.rng
    atoms = random_atoms(rng, 120, 4096, False, sizes=[rng.randint(1, 3) for _ in range(120)], pass_probability=1.0)
    plan = stream_plan(atoms, 4096, 1 << 24, False, "short lists")
    await run_plan(bench, plan, req_ready_probability=1.0, data_ready_probability=1.0, issue_probability=1.0,
                   filter_latency=3, dma_like=False)
    atoms = random_atoms(rng, 80, 4096, False, sizes=[rng.randint(0, 3) for _ in range(80)])
    plan = stream_plan(atoms, 4096, 1 << 24, False, "short lists, slow writes")
    await run_plan(bench, plan, req_ready_probability=0.3, data_ready_probability=0.3, dma_like=True)


@cocotb.test()
async def test_exclusions(dut):
    """Own-cell partners, a partner named twice, class-0 words and non-candidates."""
    bench = await start_bench(dut, 0x1B05)
    rng = bench.rng
    grid, cell_words, frac = one_cell(40)
    fc = box_filter(rng)
    rows = []
    for atom in range(40):
        others = [j for j in range(40) if j != atom]
        partners = rng.sample(others, 6)
        words = [(1 << CLASS_SHIFT) | partners[0], (2 << CLASS_SHIFT) | partners[0],
                 (2 << CLASS_SHIFT) | partners[1], (1 << CLASS_SHIFT) | partners[1],
                 partners[2], (0 << CLASS_SHIFT) | partners[3],
                 (1 << CLASS_SHIFT) | partners[4], (2 << CLASS_SHIFT) | partners[5]]
        words += [rng.getrandbits(CLASS_SHIFT) for _ in range(EXCL_WORDS - len(words))]
        rows.append(words)
    plan = model_plan(grid, cell_words, frac, fc, 1 << 20, rows=rows, label="own cell")
    await run_plan(bench, plan, **random_traffic(bench))

    # Rows naming atoms beyond the candidates and past a list split
    atoms = random_atoms(rng, 12, 2000, True, sizes=[rng.randint(200, 300) for _ in range(12)],
                         pass_probability=0.9, row_fill=0.9)
    for atom in atoms:
        atom.pieces = random_pieces(atom.ranges, bench.num_banks, rng)
    plan = stream_plan(atoms, 2000, 1 << 24, True, "rows with splits")
    await run_plan(bench, plan, **random_traffic(bench))


@cocotb.test()
async def test_row_errors(dut):
    """Every row error at the first, a middle and the last i atom."""
    bench = await start_bench(dut, 0x1B06)
    rng = bench.rng
    for kind in ("axi_read", "list_format", "index", "format_and_index"):
        for where in ("first", "middle", "last"):
            atom_count = 3000
            atoms = random_atoms(rng, 9, atom_count, True, sizes=[rng.randint(0, 60) for _ in range(9)])
            index = {"first": 0, "middle": 4, "last": 8}[where]
            row = atoms[index].row
            slot = rng.randrange(EXCL_WORDS)
            if kind == "axi_read":
                atoms[index].row_err = True
                row[slot] = (3 << CLASS_SHIFT) | 5
            elif kind == "list_format":
                row[slot] = (3 << CLASS_SHIFT) | rng.randrange(atom_count)
            elif kind == "index":
                row[slot] = (rng.choice((1, 2)) << CLASS_SHIFT) | rng.randrange(atom_count, 1 << ATOM_W)
            else:
                row[slot] = (1 << CLASS_SHIFT) | (atom_count + 1)
                row[(slot + 7) % EXCL_WORDS] = 3 << CLASS_SHIFT
            # A partner past the count in a class-0 word is no error
            row[(slot + 3) % EXCL_WORDS] = (0 << CLASS_SHIFT) | ((1 << ATOM_W) - 1)
            plan = stream_plan(atoms, atom_count, 1 << 24, True, f"row {kind} at {where}")
            assert plan.cause is not None
            await run_plan(bench, plan, **random_traffic(bench))


@cocotb.test()
async def test_capacity(dut):
    """Capacity met exactly, passed by one word, and zero."""
    bench = await start_bench(dut, 0x1B07)
    rng = bench.rng
    for run in range(3):
        atoms = random_atoms(rng, 10, 4096, False, sizes=[rng.randint(0, 300) for _ in range(10)])
        full = stream_plan(atoms, 4096, 1 << 24, False, "capacity")
        assert full.cause is None and full.nlists >= 3
        # Words of all lists, then short by one word at a list in the middle
        exact = stream_plan(atoms, 4096, len(full.words), False, f"capacity exact {run}")
        assert exact.cause is None and exact.words == full.words
        await run_plan(bench, exact, **random_traffic(bench))
        cut = rng.randrange(1, full.nlists)
        ends = list(np.cumsum([2 + n for n in list_sizes(full.words)]))
        short = stream_plan(atoms, 4096, int(ends[cut]) - 1, False, f"capacity short {run}")
        assert short.cause == CAUSE_LIST_FULL and short.nlists == cut
        await run_plan(bench, short, **random_traffic(bench))
    # A chunk that closes a list at 256 entries and the atom's next list at
    # its last chunk, with the capacity ending in either list or after both
    nb = bench.num_banks
    start = 500
    lengths = [nb] * ((LIST_MAX - 1) // nb) + [(LIST_MAX - 1) % nb or nb] + [5]
    lengths = [n for n in lengths if n]
    pieces = []
    at = start
    for n in lengths:
        pieces.append([(at, n)])
        at += n
    words = 5 + (LIST_MAX + 2) + (2 + at - start - LIST_MAX)
    for short in (0, 1, 6, 7):
        lead = AtomPlan(100, [(40, 43)], {40, 41, 42})
        split = AtomPlan(101, [(start, at)], set(range(start, at)), pieces=pieces)
        plan = stream_plan([lead, split], 4096, words - short, False, f"capacity at a split, {short} short")
        assert plan.nlists == {0: 3, 1: 2, 6: 2, 7: 1}[short]
        await run_plan(bench, plan, **random_traffic(bench))

    atoms = random_atoms(rng, 6, 4096, False, sizes=[0, 5, 0, 9, 1, 0])
    plan = stream_plan(atoms, 4096, 0, False, "capacity 0")
    await run_plan(bench, plan, **random_traffic(bench))
    atoms = random_atoms(rng, 4, 4096, False, sizes=[0, 3, 0, 2], pass_probability=0.0)
    plan = stream_plan(atoms, 4096, 0, False, "capacity 0, nothing listed")
    assert plan.cause is None
    await run_plan(bench, plan, **random_traffic(bench))


def list_sizes(words):
    sizes = []
    k = 0
    while k < len(words):
        sizes.append(words[k + 1])
        k += 2 + words[k + 1]
    return sizes


@cocotb.test()
async def test_walk_errors(dut):
    """A cell table failure before any chunk, and a build with no i atoms."""
    bench = await start_bench(dut, 0x1B08)
    rng = bench.rng
    grid, cell_words, frac = grid_scenario(rng, (3, 3, 3))
    fc = box_filter(rng)
    cell_words[5] = (len(frac) - 1) | (4 << 16)
    plan = model_plan(grid, cell_words, frac, fc, 1 << 20, label="cell table INDEX")
    assert plan.walk_err == CAUSE_INDEX
    await run_plan(bench, plan)
    grid, cell_words, frac = grid_scenario(rng, (3, 3, 3))
    plan = model_plan(grid, cell_words, frac, fc, 1 << 20, cell_errors={0}, label="cell table AXI_READ")
    assert plan.walk_err == CAUSE_AXI_READ
    await run_plan(bench, plan)
    plan = stream_plan([], 100, 1 << 20, False, "empty window")
    await run_plan(bench, plan)


@cocotb.test()
async def test_drain_and_reset(dut):
    """A drain mid-list and mid-job, a reset mid-list, each followed by a clean build."""
    bench = await start_bench(dut, 0x1B09)
    rng = bench.rng
    for run in range(6):
        atoms = random_atoms(rng, 20, 4096, run % 2 == 1, sizes=[rng.randint(20, 300) for _ in range(20)])
        plan = stream_plan(atoms, 4096, 1 << 24, run % 2 == 1, f"cut {run}")
        settings = random_traffic(bench)
        mid_job = run < 2
        if mid_job:
            settings.update(dma_like=False, data_ready_probability=0.3)
        for name, value in settings.items():
            setattr(bench, name, value)
        plan.list_addr = BEAT_BYTES * rng.randrange(0, 1 << 20)
        await bench.begin(plan)

        # Cut while beats of an accepted job are owed, or at a random point
        waited = 0
        target = rng.randint(20, 400)
        while (bench.owed_beats() == 0 or bench.sent_beats == 0) if mid_job else waited < target:
            if bench.outcome is not None:
                break
            await RisingEdge(dut.clk)
            waited += 1
        if bench.outcome is not None:
            if mid_job:
                bench.error(f"{plan.label}: finished before the cut")
            await bench.finish(plan)
            continue
        if mid_job:
            bench.dut._log.info(f"{bench.owed_beats()} beats owed at the cut")
        if run % 3 == 2:
            await bench.reset(rng.randint(1, 4))
            bench.dut._log.info(f"reset after {waited} cycles")
        else:
            await bench.drain_all(least=rng.randint(1, 8))
            bench.check_memory(plan, prefix=True)
            bench.dut._log.info(f"drain after {waited} cycles, {len(bench.memory)} bytes written")
            if bench.outcome is not None:
                bench.error("outcome pulse after a drain")

        # A clean build in the first cycle after the cut
        atoms = random_atoms(rng, 8, 4096, True)
        plan = stream_plan(atoms, 4096, 1 << 24, True, f"after cut {run}")
        await run_plan(bench, plan, **random_traffic(bench))


@cocotb.test()
async def test_rate(dut):
    """One chunk a cycle with about five entries each, the write port always ready."""
    bench = await start_bench(dut, 0x1B0A)
    rng = bench.rng
    nb = bench.num_banks
    atoms = []
    for k in range(24):
        start = rng.randrange(0, 4096 - 30 * nb)
        seq = list(range(start, start + 30 * nb))
        passed = set()
        for chunk in range(30):
            passed |= set(rng.sample(seq[chunk * nb:(chunk + 1) * nb], 5))
        atoms.append(AtomPlan(1000 + k, [(start, start + 30 * nb)], passed,
                              pieces=[[(start + chunk * nb, nb)] for chunk in range(30)]))
    plan = stream_plan(atoms, 4096, 1 << 24, False, "rate")
    plan.list_addr = BEAT_BYTES * 1024
    for name, value in dict(req_ready_probability=1.0, data_ready_probability=1.0, issue_probability=1.0,
                            filter_latency=4, dma_like=False, response_latency=(1, 4)).items():
        setattr(bench, name, value)
    await bench.begin(plan, empty_probability=0.0)
    while bench.outcome is None:
        await RisingEdge(dut.clk)
        if bench.cycle > 4 * len(bench.chunks) + CYCLES_MARGIN:
            bench.error("rate: no outcome")
    first, last = bench.first_return, bench.last_return
    rate = bench.credit_returns / (last - first + 1)
    dut._log.info(f"rate: {bench.credit_returns} chunks popped in {last - first + 1} cycles ({rate:.3f} a cycle)")
    if rate < 0.95:
        bench.error(f"rate: {rate:.3f} chunks a cycle")
    await bench.finish(plan)
