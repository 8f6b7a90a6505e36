# =============================================================================
# test_halo_import.py : halo import unit against memory and scatter models
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from vmd_model import halo, model
from vmd_model.defs import read_defs

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
DEFS = read_defs()
BEAT_BYTES = 64
BLOCK_BYTES = 1024
JOB_BEATS_MAX = 16
WORDS_PER_BEAT = DEFS["IDX_WORDS_PER_BEAT"]
RECORDS_PER_BEAT = DEFS["FRECS_PER_BEAT"]
RECORD_W = DEFS["RECORD_W"]
FORCE_W = DEFS["FORCE_W"]
FORCE_MASK = (1 << FORCE_W) - 1
ATOM_MASK = (1 << DEFS["ATOM_W"]) - 1
FLAGS_MASK = (1 << DEFS["FLAGS_W"]) - 1
CON_FIELDS = (DEFS["CON_FX_LSB"], DEFS["CON_FY_LSB"], DEFS["CON_FZ_LSB"])
CON_ATOM_LSB = DEFS["CON_ATOM_LSB"]
CON_FLAGS_LSB = DEFS["CON_FLAGS_LSB"]
MAX_ATOMS = 1 << DEFS["ATOM_W"]

# The index buffer of two 1 KB reads. The unit may already have read the
# words of the beat after the last accepted add, so one beat more is allowed
# against what the testbench sees consumed. The contract asks for a buffer of
# at least this size, so only the bound test holds the unit to it.
INDEX_BUFFER_BEATS = 2 * BLOCK_BYTES // BEAT_BYTES
INDEX_LOOKAHEAD_BEATS = 1

# Cycles from a landed beat to its add, and from the last add or the error
# position to done or err_valid, that the checks allow
LANDED_ADD_CYCLES = 8
OUTCOME_CYCLES = 16
DRAIN_IDLE_CYCLES = 32

QUIET_IN_RESET = ("idx_req_valid", "rec_req_valid", "idx_ready", "rec_ready", "add_valid", "done", "err_valid")


def ceil_div(value, divisor):
    return -(-value // divisor)


def decode_con(con):
    atom = (con >> CON_ATOM_LSB) & ATOM_MASK
    forces = tuple((con >> lsb) & FORCE_MASK for lsb in CON_FIELDS)
    flags = (con >> CON_FLAGS_LSB) & FLAGS_MASK
    return atom, forces, flags


def error_cause(cause):
    return cause not in (None, model.CAUSE_NONE)


# =============================================================================
# Import job: index list, records, responses and the model's outcome
# =============================================================================
class ImportJob:
    def __init__(self, count, atom_count, words, records, idx_addr, rec_addr, idx_errors=(), rec_errors=(),
                 error_data=None):
        self.count = count
        self.atom_count = atom_count
        self.idx_addr = idx_addr
        self.rec_addr = rec_addr
        self.idx_beats = ceil_div(count, WORDS_PER_BEAT)
        self.rec_beats = ceil_div(count, RECORDS_PER_BEAT)
        assert len(words) == self.idx_beats * WORDS_PER_BEAT
        assert len(records) == self.rec_beats * RECORDS_PER_BEAT
        self.idx_errors = frozenset(idx_errors)
        self.rec_errors = frozenset(rec_errors)

        # Error beats carry zero data unless told otherwise, so that a word
        # taken from one would add into atom 0.
        self.words = list(words)
        self.records = list(records)
        for beat in self.idx_errors:
            if error_data is None:
                self.words[beat * WORDS_PER_BEAT : (beat + 1) * WORDS_PER_BEAT] = [0] * WORDS_PER_BEAT
        for beat in self.rec_errors:
            if error_data is None:
                self.records[beat * RECORDS_PER_BEAT : (beat + 1) * RECORDS_PER_BEAT] = [0] * RECORDS_PER_BEAT
        self.idx_data = [
            sum(w << (16 * k) for k, w in enumerate(self.words[b * WORDS_PER_BEAT : (b + 1) * WORDS_PER_BEAT]))
            for b in range(self.idx_beats)
        ]
        self.rec_data = [
            self.records[RECORDS_PER_BEAT * b] | (self.records[RECORDS_PER_BEAT * b + 1] << RECORD_W)
            for b in range(self.rec_beats)
        ]
        self.adds, self.cause = halo.import_walk(
            self.words[:count], [record_fields(r) for r in self.records[:count]], atom_count,
            self.idx_errors, self.rec_errors
        )
        self.adds = [(int(a), tuple(int(f) & FORCE_MASK for f in forces), int(flags)) for a, forces, flags in self.adds]
        self.failed = error_cause(self.cause)


def record_fields(record):
    """x, y and z words and the flag word of a 256-bit record."""
    return tuple((record >> (64 * word)) & ((1 << 64) - 1) for word in range(4))


def random_record(rng, flag_probability=0.1):
    record = 0
    for axis in range(3):
        low = rng.getrandbits(FORCE_W)
        high = rng.getrandbits(16) if rng.random() < 0.5 else (0xFFFF if low >> (FORCE_W - 1) else 0)
        record |= (low | (high << FORCE_W)) << (64 * axis)
    if rng.random() < flag_probability:
        record |= rng.randrange(1, 8) << 192
    if rng.random() < 0.3:
        record |= rng.getrandbits(RECORD_W - 195) << 195
    return record


def make_job(rng, count, atom_count=None, words=None, records=None, idx_errors=(), rec_errors=(),
             idx_addr=None, rec_addr=None, tail_word=None, pool=None, error_data=None):
    """A job with valid words unless given, junk past count and random addresses."""
    if atom_count is None:
        atom_count = rng.randint(1, MAX_ATOMS)
    idx_beats = ceil_div(count, WORDS_PER_BEAT)
    rec_beats = ceil_div(count, RECORDS_PER_BEAT)
    if words is None:
        if pool is None:
            pool = [rng.randrange(atom_count) for _ in range(rng.choice((1, 3, 50, 4096)))]
        words = [rng.choice(pool) if rng.random() < 0.5 else rng.randrange(atom_count) for _ in range(count)]
    words = list(words)

    # Words past count are read and ignored, so they hold every bad value.
    for k in range(count, idx_beats * WORDS_PER_BEAT):
        words.append(tail_word if tail_word is not None else rng.choice((0xFFFF, 0xC000, atom_count & 0x3FFF, 0)))
    if records is None:
        records = [random_record(rng) for _ in range(count)]
    records = list(records)
    if len(records) < rec_beats * RECORDS_PER_BEAT:
        records.append(random_record(rng, 1.0))

    # Both areas start anywhere in a 1 KB block, so jobs must split.
    if idx_addr is None:
        idx_addr = (0x10 << 32) + rng.randrange(0, 1 << 20) * BLOCK_BYTES + BEAT_BYTES * rng.randrange(16)
    if rec_addr is None:
        rec_addr = (0x20 << 32) + rng.randrange(0, 1 << 20) * BLOCK_BYTES + BEAT_BYTES * rng.randrange(16)
    return ImportJob(count, atom_count, words, records, idx_addr, rec_addr, idx_errors, rec_errors, error_data)


# =============================================================================
# Read stream: jobs the unit asked for and the beats the memory returns
# =============================================================================
class Stream:
    def __init__(self, name):
        self.name = name
        self.job = None
        self.ready_driven = 0
        self.clear()

    def clear(self):
        self.next_addr = None
        self.requested = 0
        self.accepted_jobs = []
        self.landed = 0
        self.landed_cycle = []
        self.queue = deque()
        self.offered = None
        self.request = None
        self.last_due = 0

    def open(self, job, base, beats, data, errors):
        self.clear()
        self.job = job
        self.base = base
        self.beats = beats
        self.data = data
        self.errors = errors
        self.next_addr = base

    def check_request(self, addr, beats):
        name = self.name
        assert addr % BEAT_BYTES == 0, f"{name} job at {addr:#x} not 64-byte aligned"
        assert 1 <= beats <= JOB_BEATS_MAX, f"{name} job of {beats} beats"
        assert addr % BLOCK_BYTES + beats * BEAT_BYTES <= BLOCK_BYTES, f"{name} job at {addr:#x} of {beats} crosses 1 KB"
        assert self.job is not None, f"{name} job with no import running"
        assert addr == self.next_addr, f"{name} job at {addr:#x}, the list continues at {self.next_addr:#x}"
        end = self.base + self.beats * BEAT_BYTES
        assert addr + beats * BEAT_BYTES <= end, f"{name} job at {addr:#x} of {beats} beats past the end {end:#x}"

    def accept(self, addr, beats, cycle, latency, gap):
        first = (addr - self.base) // BEAT_BYTES
        self.accepted_jobs.append((first, beats, cycle))
        self.next_addr = addr + beats * BEAT_BYTES
        self.requested += beats
        due = max(cycle + latency, self.last_due)
        for beat in range(first, first + beats):
            self.queue.append((due, beat))
            due += gap()
        self.last_due = due


# =============================================================================
# Testbench: engine, DMA streams and scatter around the unit
# =============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.rst_driven = 0
        self.reset_left = 0
        self.start_after_reset = None
        self.drain_driven = 0
        self.drain_request = 0
        self.drain_since = None
        self.idx = Stream("index")
        self.rec = Stream("record")

        # Traffic settings
        self.latency = {"index": (4, 60), "record": (4, 60)}
        self.beat_gap = (0, 2)
        self.valid_probability = {"index": 0.7, "record": 0.7}
        self.req_ready_probability = 0.5
        self.add_ready_probability = 0.7
        self.check_index_bound = False

        self.clear_job()
        self.drive_idle()
        dut.rst_n.value = 0

    def clear_job(self):
        self.job = None
        self.start_pending = None
        self.start_cycle = None
        self.adds_seen = 0
        self.add_cycles = []
        self.add_held = None
        self.done_cycle = None
        self.err_cycle = None
        self.err_seen = None
        self.idx.clear()
        self.rec.clear()
        self.idx.job = None
        self.rec.job = None
        self.add_ready = 0
        self.add_ready_history = 0
        self.max_index_held = 0

    def drive_idle(self):
        dut = self.dut
        dut.drain.value = 0
        dut.start.value = 0
        dut.count.value = 0
        dut.rec_addr.value = 0
        dut.idx_addr.value = 0
        dut.atom_count.value = 0
        dut.idx_req_ready.value = 0
        dut.rec_req_ready.value = 0
        dut.idx_valid.value = 0
        dut.idx_data.value = 0
        dut.idx_err.value = 0
        dut.rec_valid.value = 0
        dut.rec_data.value = 0
        dut.rec_err.value = 0
        dut.add_ready.value = 0

    async def start_clock(self):
        Clock(self.dut.clk, 2500, unit="ps").start(start_high=False)
        cocotb.start_soon(self.run())
        await self.reset(4)

    async def drive_reset(self, value):
        # Reset moves away from the rising edge, as in the DMA testbench.
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = value

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, length, job=None):
        """Holds reset for length cycles, then starts job in the first cycle after it."""
        self.start_after_reset = job
        self.reset_left = length
        while self.reset_left or not self.rst_driven:
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not self.rst_driven:
                for name in QUIET_IN_RESET:
                    assert str(getattr(dut, name).value) == "0", f"{name} high in reset"
            else:
                self.sample()

            if self.reset_left:
                if self.rst_driven:
                    self.clear_job()
                    self.drain_request = 0
                    self.drain_driven = 0
                    self.drain_since = None
                    cocotb.start_soon(self.drive_reset(0))
                self.rst_driven = 0
                self.drive_idle()
                self.reset_left -= 1
                continue
            if not self.rst_driven:
                self.rst_driven = 1
                cocotb.start_soon(self.drive_reset(1))
                if self.start_after_reset is not None:
                    self.start_pending = self.start_after_reset
                    self.start_after_reset = None
                self.first_after_reset = True
            self.drive()

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        drain_now = self.drain_driven
        idle = int(dut.idle.value)

        if getattr(self, "first_after_reset", False):
            assert idle, "idle low in the first cycle after reset"
            self.first_after_reset = False

        # Drain: the unit sees it one cycle after it is driven
        settled_drain = drain_now and self.drain_since is not None and cycle > self.drain_since + 1
        if settled_drain:
            for name in ("add_valid", "done", "err_valid"):
                assert not int(getattr(dut, name).value), f"{name} high during drain"
            assert cycle <= self.drain_since + DRAIN_IDLE_CYCLES or idle, (
                f"not idle {DRAIN_IDLE_CYCLES} cycles into a drain"
            )

        # Requests. A record request is checked against the index jobs
        # accepted in earlier cycles, so it goes first.
        for stream, prefix in ((self.rec, "rec"), (self.idx, "idx")):
            valid = int(getattr(dut, prefix + "_req_valid").value)
            if not valid:
                assert stream.request is None or drain_now or self.drain_since is not None, (
                    f"{stream.name} request withdrawn before ready"
                )
                stream.request = None
                continue
            assert not idle or self.start_cycle == cycle, f"{stream.name} request while idle"
            addr = int(getattr(dut, prefix + "_req_addr").value)
            beats = int(getattr(dut, prefix + "_req_beats").value)
            if stream.request is None:
                if not drain_now:
                    self.check_new_request(stream, addr, beats)
                stream.request = (addr, beats)
            else:
                assert stream.request == (addr, beats) or drain_now, f"{stream.name} request changed before ready"
            if stream.ready_driven:
                stream.request = None
                if not drain_now and self.job is not None:
                    latency = self.rng.randint(*self.latency[stream.name])
                    stream.accept(addr, beats, cycle, latency, lambda: self.rng.randint(*self.beat_gap))

        # Beats
        for stream, prefix in ((self.idx, "idx"), (self.rec, "rec")):
            if stream.offered is None:
                continue
            ready = int(getattr(dut, prefix + "_ready").value)
            if stream is self.idx:
                assert ready, f"idx_ready low for beat {stream.offered} of an accepted index job"
            if ready:
                assert stream.offered == stream.landed, "beats out of order in the testbench"
                stream.landed += 1
                stream.landed_cycle.append(cycle)
                stream.offered = None

        # Adds
        add_valid = int(dut.add_valid.value)
        if add_valid:
            assert not idle, "add while idle"
            con = int(dut.add_con.value)
            if self.add_held is not None:
                assert con == self.add_held, "add_con changed before add_ready"
            self.add_held = con
            if self.add_ready:
                self.check_add(con)
                self.add_held = None
        else:
            assert self.add_held is None or self.drain_since is not None, "add_valid dropped before add_ready"
            self.add_held = None
        self.check_rate(add_valid)
        self.add_ready_history = (self.add_ready_history << 1 | self.add_ready) & ((1 << LANDED_ADD_CYCLES) - 1)

        # Outcome
        if int(dut.done.value):
            self.check_done()
        if int(dut.err_valid.value):
            self.check_err(int(dut.err_cause.value))
        self.check_outcome_due()

        # Idle
        if self.job is not None and self.drain_since is None:
            if self.start_cycle is not None and cycle > self.start_cycle and cycle != self.done_cycle:
                finished = self.done_cycle is not None and cycle > self.done_cycle
                assert idle == int(finished), (
                    f"idle high {cycle - self.start_cycle} cycles after start, {self.adds_seen} of "
                    f"{len(self.job.adds)} adds" if idle else f"idle low {cycle - self.done_cycle} cycles after done"
                )

        if drain_now:
            self.drop_traffic()

    def index_beats_consumed(self):
        return self.adds_seen // WORDS_PER_BEAT

    def check_new_request(self, stream, addr, beats):
        stream.check_request(addr, beats)
        job = self.job
        if stream is self.idx:
            held = self.idx.requested + beats - self.index_beats_consumed()
            self.max_index_held = max(self.max_index_held, held)
            assert held <= INDEX_BUFFER_BEATS + INDEX_LOOKAHEAD_BEATS or not self.check_index_bound, (
                f"index job of {beats} beats with {self.idx.requested - self.index_beats_consumed()} beats "
                f"requested and not consumed, beyond the {INDEX_BUFFER_BEATS}-beat buffer"
            )
        else:
            position = (addr - job.rec_addr) // BEAT_BYTES * RECORDS_PER_BEAT
            covered = self.idx.requested * WORDS_PER_BEAT
            assert position < covered, (
                f"record job for positions {position} and up before the index job covering it "
                f"(index words 0 to {covered - 1} requested)"
            )

    def check_add(self, con):
        job = self.job
        assert job is not None, "add with no import running"
        assert self.err_seen is None, "add after err_valid"
        assert self.adds_seen < len(job.adds), (
            f"add for position {self.adds_seen}, the model adds {len(job.adds)} (cause {job.cause})"
        )
        got = decode_con(con)
        want = job.adds[self.adds_seen]
        assert got == want, f"add {self.adds_seen}: {got}, expected {want}"
        self.adds_seen += 1
        self.add_cycles.append(self.cycle)

    def check_rate(self, add_valid):
        """No add missing once the next position has long landed and add_ready has been high."""
        job = self.job
        if job is None or add_valid or self.drain_since is not None or self.err_seen is not None:
            return
        if self.add_ready_history != (1 << LANDED_ADD_CYCLES) - 1:
            return
        position = self.adds_seen
        if position >= len(job.adds):
            return
        idx_beat = position // WORDS_PER_BEAT
        rec_beat = position // RECORDS_PER_BEAT
        if idx_beat >= self.idx.landed or rec_beat >= self.rec.landed:
            return
        landed = max(self.idx.landed_cycle[idx_beat], self.rec.landed_cycle[rec_beat])
        assert self.cycle - landed <= LANDED_ADD_CYCLES, (
            f"no add for position {position} {self.cycle - landed} cycles after its beats landed"
        )

    def check_done(self):
        job = self.job
        assert job is not None, "done with no import running"
        assert self.done_cycle is None, "second done pulse"
        assert not job.failed, f"done, expected err_valid with cause {job.cause} after {len(job.adds)} adds"
        assert self.adds_seen == len(job.adds), f"done after {self.adds_seen} of {len(job.adds)} adds"
        self.done_cycle = self.cycle
        assert not self.idx.queue and self.idx.offered is None, "done with index beats still to land"
        assert not self.rec.queue and self.rec.offered is None, "done with record beats still to land"

    def check_err(self, cause):
        job = self.job
        assert job is not None, "err_valid with no import running"
        assert self.err_seen is None, "second err_valid pulse"
        assert job.failed, f"err_valid with cause {cause} for an import that completes"
        assert cause == job.cause, f"err_valid with cause {cause}, expected {job.cause}"
        assert self.adds_seen == len(job.adds), f"err_valid after {self.adds_seen} of {len(job.adds)} adds"
        self.err_seen = cause
        self.err_cycle = self.cycle

    def check_outcome_due(self):
        """done or err_valid follows the last add within OUTCOME_CYCLES once its beats have landed."""
        job = self.job
        if job is None or self.drain_since is not None or self.done_cycle or self.err_cycle:
            return
        if self.adds_seen < len(job.adds):
            return
        last = self.add_cycles[-1] if self.add_cycles else self.start_cycle
        if last is None:
            return
        if job.failed:
            # The failing position's beats must have landed before the stop is due.
            position = len(job.adds)
            # An index beat with an error decides alone, otherwise the record
            # beat must be seen too, because its error would rank first. A
            # record beat already asked for may be waited for in either case.
            position = len(job.adds)
            idx_beat = position // WORDS_PER_BEAT
            rec_beat = position // RECORDS_PER_BEAT
            if idx_beat >= self.idx.landed:
                return
            landed = [self.idx.landed_cycle[idx_beat]]
            rec_asked = rec_beat < self.rec.requested
            if idx_beat not in job.idx_errors or rec_asked:
                if rec_beat >= self.rec.landed:
                    return
                landed.append(self.rec.landed_cycle[rec_beat])
            last = max([last] + landed)
        assert self.cycle - last <= OUTCOME_CYCLES, (
            f"{'err_valid' if job.failed else 'done'} missing {self.cycle - last} cycles after it was due"
        )

    def drop_traffic(self):
        for stream in (self.idx, self.rec):
            stream.queue.clear()
            stream.offered = None
            stream.request = None

    def drive(self):
        dut = self.dut
        rng = self.rng

        # Drain level as the engine drives it
        if self.drain_request and not self.drain_driven:
            self.drain_since = self.cycle
        self.drain_driven = self.drain_request
        dut.drain.value = self.drain_driven

        # Start pulse
        start = 0
        if self.start_pending is not None and not self.drain_driven:
            job = self.start_pending
            self.start_pending = None
            self.clear_job()
            self.job = job
            self.start_cycle = self.cycle + 1
            self.drain_since = None
            self.idx.open(job, job.idx_addr, job.idx_beats, job.idx_data, job.idx_errors)
            self.rec.open(job, job.rec_addr, job.rec_beats, job.rec_data, job.rec_errors)
            dut.count.value = job.count
            dut.rec_addr.value = job.rec_addr
            dut.idx_addr.value = job.idx_addr
            dut.atom_count.value = job.atom_count
            start = 1
        dut.start.value = start

        # Request readiness
        for stream, prefix in ((self.idx, "idx"), (self.rec, "rec")):
            stream.ready_driven = int(rng.random() < self.req_ready_probability)
            getattr(dut, prefix + "_req_ready").value = stream.ready_driven

        # Landed beats, each held until taken
        for stream, prefix in ((self.idx, "idx"), (self.rec, "rec")):
            if self.drain_driven:
                stream.offered = None
            elif stream.offered is None and stream.queue and stream.queue[0][0] <= self.cycle:
                if rng.random() < self.valid_probability[stream.name]:
                    _, beat = stream.queue.popleft()
                    stream.offered = beat
                    getattr(dut, prefix + "_data").value = stream.data[beat]
                    getattr(dut, prefix + "_err").value = int(beat in stream.errors)
            getattr(dut, prefix + "_valid").value = int(stream.offered is not None)

        # Scatter readiness
        self.add_ready = int(not self.drain_driven and rng.random() < self.add_ready_probability)
        dut.add_ready.value = self.add_ready

    # -------------------------------------------------------------------------
    # Flows
    # -------------------------------------------------------------------------
    def limit(self, job):
        # One add can take 1 / add_ready_probability cycles of backpressure
        per_add = max(12, int(2 / max(self.add_ready_probability, 0.01)) + 1)
        return 4000 + per_add * job.count

    async def run_job(self, job, wait_stop=40):
        """Starts job, waits for its outcome, then drains a stopped import."""
        await self.wait_idle()
        self.start_pending = job
        while self.start_pending is not None:
            await RisingEdge(self.dut.clk)
        limit = self.limit(job)
        begin = self.cycle
        while self.done_cycle is None and self.err_cycle is None:
            assert self.cycle - begin < limit, (
                f"import of {job.count} not finished after {limit} cycles: {self.adds_seen} of "
                f"{len(job.adds)} adds, {self.idx.landed}/{job.idx_beats} index and "
                f"{self.rec.landed}/{job.rec_beats} record beats landed"
            )
            await RisingEdge(self.dut.clk)
        if job.failed:
            # Stopped until the drain: nothing more, and not idle
            await self.cycles(wait_stop)
            assert not int(self.dut.idle.value), "idle after err_valid without a drain"
            await self.drain()
        else:
            await self.cycles(3)
        assert self.adds_seen == len(job.adds), f"{self.adds_seen} adds, expected {len(job.adds)}"
        return self.cycle - begin

    async def wait_idle(self, limit=200):
        start = self.cycle
        while not int(self.dut.idle.value) or self.start_pending is not None:
            assert self.cycle - start < limit, "unit not idle"
            await RisingEdge(self.dut.clk)

    async def drain(self):
        """Raises drain as the engine does, holds it until idle, then lowers it."""
        self.drain_request = 1
        await self.cycles(2)
        start = self.cycle
        while not int(self.dut.idle.value):
            assert self.cycle - start < DRAIN_IDLE_CYCLES, "unit not idle after drain"
            await RisingEdge(self.dut.clk)
        await self.cycles(self.rng.randint(0, 3))
        self.drain_request = 0
        await self.cycles(1)
        self.job = None
        await self.cycles(1)


async def started(dut, seed):
    bench = Bench(dut, seed)
    await bench.start_clock()
    return bench


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_idle_after_reset(dut):
    """Idle and silent after reset and without a start, then one record in the first cycle after reset."""
    bench = await started(dut, 101)
    for _ in range(100):
        await RisingEdge(dut.clk)
        assert int(dut.idle.value), "idle low without a job"
        for name in ("idx_req_valid", "rec_req_valid", "add_valid", "done", "err_valid"):
            assert not int(getattr(dut, name).value), f"{name} high without a job"
    job = make_job(bench.rng, 1)
    await bench.reset(3, job)
    while bench.done_cycle is None:
        assert bench.cycle < 10000, "one-record import not done"
        await RisingEdge(dut.clk)
    await bench.cycles(20)
    assert bench.adds_seen == 1
    assert int(dut.idle.value), "not idle after done"


@cocotb.test()
async def test_counts(dut):
    """Counts around the beat and buffer sizes, with random latency and backpressure."""
    bench = await started(dut, 102)
    for count in (1, 2, 3, 31, 32, 33, 63, 64, 65, 999, 1000, 1025):
        job = make_job(bench.rng, count)
        await bench.run_job(job)
        dut._log.info("count %d: %d adds", count, bench.adds_seen)


@cocotb.test()
async def test_duplicates(dut):
    """One atom for every record, and a few atoms at every distance."""
    bench = await started(dut, 103)
    rng = bench.rng
    job = make_job(rng, 300, atom_count=5000, words=[4321] * 300)
    await bench.run_job(job)
    words = [rng.choice((0, 1, 7, 4999)) for _ in range(500)]
    await bench.run_job(make_job(rng, 500, atom_count=5000, words=words))
    words = [(k // 3) % 4 for k in range(257)]
    await bench.run_job(make_job(rng, 257, atom_count=4, words=words))


@cocotb.test()
async def test_tail_ignored(dut):
    """Odd counts ignore the last upper record, and words past count are never checked."""
    bench = await started(dut, 104)
    rng = bench.rng
    for count in (1, 3, 33, 65, 97):
        for tail in (0xFFFF, 0x4000, 0x3FFF):
            job = make_job(rng, count, atom_count=rng.randint(1, 200), tail_word=tail)
            await bench.run_job(job)
            assert not job.failed
    # ATOM_COUNT at both ends of its range
    await bench.run_job(make_job(rng, 40, atom_count=1))
    await bench.run_job(make_job(rng, 40, atom_count=MAX_ATOMS, pool=[MAX_ATOMS - 1, 0]))


def bad_word_case(rng, count, position, word, atom_count=1000):
    words = [rng.randrange(atom_count) for _ in range(count)]
    words[position] = word
    return make_job(rng, count, atom_count=atom_count, words=words)


@cocotb.test()
async def test_bad_index_words(dut):
    """LIST_FORMAT and INDEX at the first, a middle and the last position."""
    bench = await started(dut, 105)
    rng = bench.rng
    count = 200
    cases = []
    for position in (0, 77, count - 1):
        for word, cause in ((0x4000 | 5, model.CAUSE_LIST_FORMAT), (0x8000, model.CAUSE_LIST_FORMAT),
                            (0xFFFF, model.CAUSE_LIST_FORMAT), (1000, model.CAUSE_INDEX),
                            (0x3FFF, model.CAUSE_INDEX)):
            cases.append((position, word, cause))
    for position, word, cause in cases:
        job = bad_word_case(rng, count, position, word)
        assert job.cause == cause and len(job.adds) == position, "model disagrees with the case"
        await bench.run_job(job)
    # The last atom is in range
    job = bad_word_case(rng, 50, 25, 999)
    assert not job.failed
    await bench.run_job(job)


@cocotb.test()
async def test_read_errors(dut):
    """Error responses on either stream at the first, a middle and the last position, alone and together."""
    bench = await started(dut, 106)
    rng = bench.rng
    count = 301
    idx_last = ceil_div(count, WORDS_PER_BEAT) - 1
    rec_last = ceil_div(count, RECORDS_PER_BEAT) - 1
    cases = [
        ({0}, ()), ({4}, ()), ({idx_last}, ()),
        ((), {0}), ((), {70}), ((), {rec_last}),
        ({4}, {64}),            # same position 128
        ({4}, {80}),            # index first
        ({6}, {70}),            # record first
        ({0}, {0}), ({idx_last}, {rec_last}),
        ({2, 3, 4, 5}, {40, 41}),
    ]
    for idx_errors, rec_errors in cases:
        job = make_job(rng, count, atom_count=2000, idx_errors=idx_errors, rec_errors=rec_errors)
        assert job.cause == model.CAUSE_AXI_READ, "model disagrees with the case"
        await bench.run_job(job)
        dut._log.info("errors %s/%s: stopped after %d adds", sorted(idx_errors), sorted(rec_errors),
                      bench.adds_seen)

    # An error response ranks above a bad word at its position, and a bad word
    # before the error position wins.
    job = bad_word_case(rng, count, 64, 0xFFFF, atom_count=2000)
    job = make_job(rng, count, atom_count=2000, words=job.words[:count], idx_errors={2}, error_data=True)
    assert job.cause == model.CAUSE_AXI_READ and len(job.adds) == 64
    await bench.run_job(job)
    words = [rng.randrange(2000) for _ in range(count)]
    words[63] = 2000
    job = make_job(rng, count, atom_count=2000, words=words, idx_errors={2}, rec_errors={40})
    assert job.cause == model.CAUSE_INDEX and len(job.adds) == 63
    await bench.run_job(job)

    # Errors from a beat to the end of its 1 KB read, as the DMA flags them
    rec_addr = (0x21 << 32) + 3 * BEAT_BYTES
    idx_addr = (0x11 << 32) + 9 * BEAT_BYTES
    job = make_job(rng, count, atom_count=2000, idx_addr=idx_addr, rec_addr=rec_addr,
                   idx_errors=range(5, 7), rec_errors=range(75, 77))
    assert job.cause == model.CAUSE_AXI_READ and len(job.adds) == 150
    await bench.run_job(job)
    job = make_job(rng, count, atom_count=2000, idx_addr=idx_addr, rec_addr=rec_addr,
                   idx_errors=range(7, 10), rec_errors=range(29, 45))
    assert job.cause == model.CAUSE_AXI_READ and len(job.adds) == 58
    await bench.run_job(job)

    # Error beats with real data instead of zeros
    job = make_job(rng, count, atom_count=2000, idx_errors={3}, error_data=True)
    await bench.run_job(job)


@cocotb.test()
async def test_drain_mid_job(dut):
    """Drain at random points of an import, then a clean import."""
    bench = await started(dut, 107)
    rng = bench.rng
    for number in range(8):
        job = make_job(rng, rng.choice((40, 1000, 3000)))
        if number % 4 == 3:
            bench.add_ready_probability = 0.0
        else:
            bench.add_ready_probability = 0.7
        bench.start_pending = job
        await bench.cycles(rng.choice((1, 2, 5, 30, 200, 1500)))
        await bench.drain()
        assert bench.drain_since is not None
        bench.add_ready_probability = 0.7
        await bench.run_job(make_job(rng, rng.choice((33, 500))))


@cocotb.test()
async def test_reset_mid_job(dut):
    """Reset at random points of an import, with an import started in the first cycle after it."""
    bench = await started(dut, 108)
    rng = bench.rng
    for _ in range(5):
        bench.start_pending = make_job(rng, 2000)
        await bench.cycles(rng.randint(1, 1500))
        job = make_job(rng, rng.choice((1, 65, 700)))
        await bench.reset(rng.randint(1, 6), job)
        limit = bench.cycle + bench.limit(job)
        while bench.done_cycle is None:
            assert bench.cycle < limit, "import after reset not done"
            await RisingEdge(dut.clk)
        await bench.cycles(3)
        assert bench.adds_seen == len(job.adds)


@cocotb.test()
async def test_random_jobs(dut):
    """Random jobs, errors and traffic settings back to back."""
    bench = await started(dut, 109)
    rng = bench.rng
    for _ in range(16):
        bench.latency = {"index": (rng.randint(1, 100), rng.randint(100, 200)),
                         "record": (rng.randint(1, 100), rng.randint(100, 200))}
        bench.valid_probability = {"index": rng.choice((0.2, 0.7, 1.0)), "record": rng.choice((0.3, 0.8, 1.0))}
        bench.req_ready_probability = rng.choice((0.1, 0.5, 1.0))
        bench.add_ready_probability = rng.choice((0.3, 0.8, 1.0))
        count = rng.choice((rng.randint(1, 70), rng.randint(70, 2500)))
        idx_beats = ceil_div(count, WORDS_PER_BEAT)
        rec_beats = ceil_div(count, RECORDS_PER_BEAT)
        idx_errors = {rng.randrange(idx_beats)} if rng.random() < 0.25 else ()
        rec_errors = {rng.randrange(rec_beats)} if rng.random() < 0.25 else ()
        atom_count = rng.randint(1, MAX_ATOMS)
        words = None
        if rng.random() < 0.25:
            words = [rng.randrange(atom_count) for _ in range(count)]
            words[rng.randrange(count)] = rng.choice((0xFFFF, 0x4000, atom_count & 0x3FFF | 0x0))
        job = make_job(rng, count, atom_count=atom_count, words=words, idx_errors=idx_errors,
                       rec_errors=rec_errors)
        await bench.run_job(job)


@cocotb.test()
async def test_index_buffer_bound(dut):
    """Index beats requested and not yet consumed stay within two 1 KB reads."""
    bench = await started(dut, 112)
    bench.check_index_bound = True
    rng = bench.rng
    for add_ready in (0.05, 0.5, 1.0):
        bench.add_ready_probability = add_ready
        bench.req_ready_probability = 1.0
        bench.latency = {"index": (1, 30), "record": (1, 30)}
        await bench.run_job(make_job(rng, 3000))
        dut._log.info("add_ready %.2f: at most %d index beats requested and not consumed", add_ready,
                      bench.max_index_held)


@cocotb.test()
async def test_throughput(dut):
    """With every beat landing at once and add_ready high, one add per cycle."""
    bench = await started(dut, 110)
    bench.latency = {"index": (1, 1), "record": (1, 1)}
    bench.beat_gap = (0, 0)
    bench.valid_probability = {"index": 1.0, "record": 1.0}
    bench.req_ready_probability = 1.0
    bench.add_ready_probability = 1.0
    count = 8192
    job = make_job(bench.rng, count, atom_count=MAX_ATOMS)
    await bench.run_job(job)
    span = bench.add_cycles[-1] - bench.add_cycles[0]
    first = bench.add_cycles[0] - bench.start_cycle
    gaps = span - (count - 1)
    dut._log.info("throughput: %d adds over %d cycles (%d without an add), first add %d cycles after start",
                  count, span + 1, gaps, first)
    # At most 16 cycles without an add between the first and the last of 8,192
    assert gaps <= 16, f"{gaps} cycles without an add in a run of {count} records"


@cocotb.test()
async def test_long_import(dut):
    """The largest count, 65,536 records, under random traffic."""
    bench = await started(dut, 111)
    bench.latency = {"index": (20, 200), "record": (20, 200)}
    bench.valid_probability = {"index": 0.8, "record": 0.95}
    bench.req_ready_probability = 0.7
    bench.add_ready_probability = 0.95
    job = make_job(bench.rng, 65536, atom_count=MAX_ATOMS)
    cycles = await bench.run_job(job)
    dut._log.info("65,536 records in %d cycles, index buffer peak %d beats", cycles, bench.max_index_held)
