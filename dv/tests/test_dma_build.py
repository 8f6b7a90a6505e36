# =============================================================================
# test_dma_build.py : list builder read and write clients of the memory DMA
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

import test_dma_import
from test_dma import (
    BEAT_BYTES,
    BLOCK_BYTES,
    DESC,
    LIST,
    RESP_DECERR,
    RESP_SLVERR,
    STORE,
    STRB_ALL,
    Bench,
    submit_with_data,
)
from test_dma_import import AreaLatencyMemory, ImportBench, ImportClient

# -----------------------------------------------------------------------------
# Clients
# -----------------------------------------------------------------------------
BUILD_READ = "brd"

# The builder reads hold every read slot but one, which stays free for the
# descriptor fetch. The client joins the import clients' tables, since its
# beats carry their response in the same way.
BUILD_READ_SLOTS = 16 - 1
test_dma_import.AREA[BUILD_READ] = 0x40
test_dma_import.SLOT_LIMIT[BUILD_READ] = BUILD_READ_SLOTS

# Builder lists, by bits 63:32, apart from the store and error areas
BUILD_WRITE_HI = 0x9

# Write errors carry the store's client code and no tag.
WRITE_ERROR = (1, 5, 0)

WORD_BYTES = 2


# =============================================================================
# AXI memory that starts clean after every reset
# =============================================================================
class CleanStartMemory(AreaLatencyMemory):
    def start(self):
        # A channel can still catch a beat on the edge that began the reset,
        # after the memory dropped its queues, so they are emptied again here.
        for channel in self.channels:
            channel.clear()
        super().start()


# =============================================================================
# One builder write job: list beats with whole-word strobes
# =============================================================================
class BuildWrite:
    client = None

    def __init__(self, addr, data):
        self.addr = addr
        self.beats = len(data)
        self.data = data
        self.first_error = None
        self.abandoned = False
        self.done = False


def word_strobes(words):
    return (1 << (WORD_BYTES * words)) - 1


# =============================================================================
# Builder write client, added to either DMA testbench
# =============================================================================
class BuildWrites:
    """Write jobs of the store and the builder in one queue.

    A builder job that continues the list where the job before it ended is
    offered while earlier builder jobs are still open, as the packer does
    within one build. Any other job is offered on an idle write path.
    """

    def clear_state(self):
        super().clear_state()
        self.write_queue = deque()
        self.build_current = None
        self.build_open = []
        self.build_open_cycle = 0
        self.build_aw_mark = 0
        self.build_beats = deque()
        self.build_data = None
        self.build_wait = 0
        self.builds_accepted = []
        self.build_beats_written = 0

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------
    def make_build_write(self, beats=None, last_words=None):
        rng = self.rng
        beats = beats or (rng.randint(1, 16) if rng.random() < 0.7 else rng.randint(17, 120))
        last_words = last_words or rng.choice((1, 2, 17, 31, 32))
        if rng.random() < 0.3 or not self.build_chain:
            addr = self.build_next + BEAT_BYTES * rng.randrange(0, 32)
        else:
            addr = self.build_chain
        self.build_chain = addr + beats * BEAT_BYTES
        self.build_next = max(self.build_next, self.build_chain + 16 * BEAT_BYTES)
        data = []
        for beat in range(beats):
            strb = STRB_ALL if beat < beats - 1 else word_strobes(last_words)
            data.append((rng.getrandbits(8 * BEAT_BYTES), strb))
        return BuildWrite(addr, data)

    def queue_write(self, job):
        self.write_queue.append(job)

    def submit(self, job):
        if isinstance(job, BuildWrite):
            self.queue_write(job)
        else:
            super().submit(job)

    def accept_build(self, job):
        self.builds_accepted.append(job)
        if not self.build_open:
            self.build_aw_mark = len(self.aw_log)
        self.build_open.append(job)
        self.build_open_cycle = self.cycle
        for beat, (data, strb) in enumerate(job.data):
            addr = job.addr + beat * BEAT_BYTES
            self.store_expect[addr] = (data, strb, job)
            if job.first_error != beat:
                self.image.write_beat(addr, data, strb)
        self.build_beats.extend(job.data)

    def finish_builds(self):
        """Every open builder job ends when the write path is idle again.

        Jobs that follow each other may be combined, so a burst ends on a 1 KB
        boundary or at the end of some job, and the bursts cover the jobs in
        order with nothing left out.
        """
        jobs = self.build_open
        self.build_open = []
        if any(job.abandoned for job in jobs):
            return
        bursts = self.aw_log[self.build_aw_mark :]
        ends = {job.addr + job.beats * BEAT_BYTES for job in jobs}
        addr = jobs[0].addr
        for burst_addr, beats in bursts:
            assert burst_addr == addr, f"builder burst at {burst_addr:#x}, expected {addr:#x}"
            addr += beats * BEAT_BYTES
            assert addr % BLOCK_BYTES == 0 or addr in ends, f"builder burst at {burst_addr:#x} ends inside a job"
        assert addr == jobs[-1].addr + jobs[-1].beats * BEAT_BYTES, f"builder bursts end at {addr:#x}"
        for job in jobs:
            left = [k for k in range(job.beats) if job.addr + k * BEAT_BYTES in self.store_expect]
            assert not left, f"builder write path idle with {len(left)} beats of {job.addr:#x} unwritten"
            job.done = True

    def write_path_free(self, job):
        store_busy = self.pending[STORE] or self.current[STORE] is not None or self.store_jobs
        if store_busy or self.build_current is not None:
            return False
        if not self.build_open:
            return True
        last = self.build_open[-1]
        return isinstance(job, BuildWrite) and job.addr == last.addr + last.beats * BEAT_BYTES

    def abandon_all(self):
        super().abandon_all()
        for job in self.write_queue:
            job.abandoned = True
        self.write_queue.clear()
        if self.build_current is not None:
            self.build_current.abandoned = True
        for job in self.build_open:
            job.abandoned = True
        self.build_current = None
        self.build_beats.clear()

    def busy(self):
        building = self.build_current is not None or self.build_open or self.build_beats
        return super().busy() or bool(self.write_queue) or bool(building)

    # -------------------------------------------------------------------------
    # Cycle loop additions
    # -------------------------------------------------------------------------
    def sample(self, drain_now):
        dut = self.dut
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and self.build_open:
            self.build_beats_written += 1
        super().sample(drain_now)

        if int(dut.store_done.value):
            assert not self.build_open, "store done during a builder write job"

        # Data, taken or dropped by a drain
        if self.build_data is not None and int(dut.bwr_data_ready.value):
            self.build_data = None

        # Job acceptance, then its end once the write path is idle again
        job = self.build_current
        if job is not None and int(dut.bwr_req_ready.value):
            self.build_current = None
            self.build_wait = self.rng.randint(0, self.request_gap)
            if drain_now:
                job.abandoned = True
            else:
                self.accept_build(job)
        elif self.build_open and self.cycle > self.build_open_cycle and self.wr_idle:
            abandoned = any(job.abandoned for job in self.build_open)
            assert not self.build_beats or abandoned, "write path idle with builder data left"
            self.finish_builds()

    def drive(self, drain_now):
        super().drive(drain_now)
        dut = self.dut
        rng = self.rng

        # Next write job once the write path can take it
        if self.build_wait:
            self.build_wait -= 1
        elif self.write_queue and not drain_now and self.write_path_free(self.write_queue[0]):
            job = self.write_queue.popleft()
            if isinstance(job, BuildWrite):
                self.build_current = job
                dut.bwr_req_addr.value = job.addr
                dut.bwr_req_beats.value = job.beats
            else:
                submit_with_data(self, job)
        dut.bwr_req_valid.value = int(self.build_current is not None)

        # Builder data, held until taken
        if drain_now:
            self.build_beats.clear()
        if self.build_data is None and self.build_beats and rng.random() < self.bwr_probability:
            self.build_data = self.build_beats.popleft()
            dut.bwr_data.value = self.build_data[0]
            dut.bwr_strb.value = self.build_data[1]
        dut.bwr_data_valid.value = int(self.build_data is not None)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_builds(self):
        checked = 0
        for job in self.builds_accepted:
            if job.abandoned:
                continue
            assert job.done, f"builder write at {job.addr:#x} never finished"
            for beat in range(job.beats):
                addr = job.addr + beat * BEAT_BYTES
                assert self.memory.read(addr, BEAT_BYTES) == self.image.read(addr, BEAT_BYTES), (
                    f"memory at {addr:#x} differs from the expected list image"
                )
                checked += 1
        return checked


class WriteBench(BuildWrites, Bench):
    def __init__(self, dut, seed):
        self.build_next = BUILD_WRITE_HI << 32
        self.build_chain = None
        self.bwr_probability = 0.8
        super().__init__(dut, seed)
        self.axi.__class__ = CleanStartMemory
        self.axi.area_latency = {}


class BuildBench(BuildWrites, ImportBench):
    def __init__(self, dut, seed):
        self.build_next = BUILD_WRITE_HI << 32
        self.build_chain = None
        self.bwr_probability = 0.8
        super().__init__(dut, seed)
        self.axi.__class__ = CleanStartMemory
        self.clients[BUILD_READ] = ImportClient(BUILD_READ)


async def started(bench_class, dut, seed):
    bench = bench_class(dut, seed)
    await bench.start()
    return bench


def queue_mixed_writes(bench, count):
    for _ in range(count):
        if bench.rng.random() < 0.6:
            bench.queue_write(bench.make_build_write())
        else:
            bench.queue_write(bench.make_store_job())


def submit_random(bench, count):
    """Random jobs of every client, with the stores queued between the builder's writes."""
    for _ in range(count):
        job = bench.make_random_job()
        if job.client == STORE:
            bench.queue_write(job)
        else:
            submit_with_data(bench, job)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_build_reads(dut):
    """Builder reads among import and list traffic, split at 1 KB and delivered in order."""
    bench = await started(BuildBench, dut, 31)
    bench.axi.set_backpressure(0.2)
    rng = bench.rng
    client = bench.clients[BUILD_READ]
    for _ in range(3):
        for _ in range(10):
            bench.submit_import(BUILD_READ, bench.make_import_read(BUILD_READ))
            if rng.random() < 0.5:
                submit_with_data(bench, bench.make_read_job(rng.choice((DESC, LIST))))
        client.ready_probability = rng.choice((0.3, 0.8, 1.0))
        await bench.run_until_done(80000)
    assert client.delivered, "no builder beat checked"
    dut._log.info("builder reads: %d beats, at most %d reads open", client.delivered, client.max_axi_open)


@cocotb.test()
async def test_build_read_shapes(dut):
    """Jobs of 1 to 33 beats from every offset in a 1 KB block."""
    bench = await started(BuildBench, dut, 32)
    for offset in (0, 1, 8, 15):
        for beats in (1, 2, 15, 16, 17, 32, 33):
            bench.submit_import(BUILD_READ, bench.make_import_read(BUILD_READ, beats, offset))
    await bench.run_until_done(40000)


@cocotb.test()
async def test_build_read_slots(dut):
    """A stalled builder stream holds all read slots but one, and descriptors still flow."""
    bench = await started(BuildBench, dut, 33)
    bench.axi.latency = (30, 120)
    client = bench.clients[BUILD_READ]
    for offset in (0, 7):
        bench.check_held = True
        client.hold_ready = True
        bench.submit_import(BUILD_READ, bench.make_import_read(BUILD_READ, 600, offset))
        await bench.cycles(1500)
        held = client.ar_issued - client.bursts_delivered
        assert held == BUILD_READ_SLOTS, f"stalled builder stream holds {held} reads, expected {BUILD_READ_SLOTS}"

        # The one slot left serves descriptor fetches.
        bench.ready_probability[DESC] = 1.0
        for _ in range(3):
            submit_with_data(bench, bench.make_read_job(DESC, size=4))
        start = bench.cycle
        while bench.stream_expect[DESC] or bench.pending[DESC] or bench.current[DESC] is not None:
            assert bench.cycle - start < 5000, "descriptor fetch blocked behind a stalled builder stream"
            await RisingEdge(bench.dut.clk)
        bench.log.info("builder stalled with %d reads, descriptors fetched in %d cycles", held, bench.cycle - start)

        bench.check_held = False
        client.hold_ready = False
        await bench.run_until_done(40000)


@cocotb.test()
async def test_build_read_errors(dut):
    """Read errors reach the builder as flagged beats to the end of their burst, with no DMA error."""
    bench = await started(BuildBench, dut, 34)
    rng = bench.rng
    bench.axi.set_backpressure(0.1)
    client = bench.clients[BUILD_READ]
    for number in range(10):
        resp = RESP_SLVERR if number % 2 else RESP_DECERR
        job = bench.make_import_read(BUILD_READ, rng.randint(20, 70))
        beat = rng.choice((0, 1, rng.randrange(job.beats), job.beats - 1))
        bench.add_import_error(job, beat, resp, span=rng.choice((1, 1, 3)))
        bench.submit_import(BUILD_READ, job)
        bench.submit_import(BUILD_READ, bench.make_import_read(BUILD_READ))
        submit_with_data(bench, bench.make_read_job(LIST))
        await bench.run_until_done(40000)
    assert client.errors_delivered, "no builder error beat checked"
    dut._log.info("builder: %d beats delivered with err", client.errors_delivered)


@cocotb.test()
async def test_build_writes(dut):
    """Builder and store write jobs in turn, partial last beats, memory image compared."""
    bench = await started(BuildBench, dut, 35)
    bench.axi.set_backpressure(0.2)
    for probability in (1.0, 0.5, 0.9):
        bench.bwr_probability = probability
        bench.sdata_probability = probability
        queue_mixed_writes(bench, 16)
        submit_random(bench, 6)
        await bench.run_until_done(80000)
    checked = bench.check_builds()
    assert checked, "no builder beat checked"
    assert bench.delivered[STORE], "no store beat checked between the builder jobs"
    dut._log.info("builder writes: %d beats checked in memory", checked)


@cocotb.test()
async def test_build_write_rate(dut):
    """Builder write data at one beat per cycle with the data always valid."""
    bench = await started(WriteBench, dut, 36)
    bench.bwr_probability = 1.0
    bench.queue_write(bench.make_build_write(beats=1024, last_words=32))
    start = len(bench.w_cycles)
    await bench.run_until_done(20000)
    cycles = bench.w_cycles[start:]
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    dut._log.info("builder writes: %.3f beats/cycle", rate)
    assert rate >= 0.95, f"builder write data at {rate:.3f} beats per cycle"
    bench.check_builds()


def queue_job_stream(bench, base, jobs, beats):
    """Back-to-back builder jobs over one contiguous list, as the packer hands them over."""
    addr = base
    for _ in range(jobs):
        data = [(bench.rng.getrandbits(8 * BEAT_BYTES), STRB_ALL) for _ in range(beats)]
        bench.queue_write(BuildWrite(addr, data))
        addr += beats * BEAT_BYTES


@cocotb.test()
async def test_build_write_latency_rate(dut):
    """Back-to-back 16-beat builder jobs keep one beat every two cycles at 100 and 200 cycles of write latency."""
    bench = await started(WriteBench, dut, 40)
    bench.bwr_probability = 1.0
    bench.request_gap = 0
    base = BUILD_WRITE_HI << 32
    for latency in (100, 200):
        # A base 5 beats into a 1 KB block splits every job in two bursts.
        for offset in (0, 5):
            bench.axi.b_latency = (latency, latency)
            start = len(bench.w_cycles)
            queue_job_stream(bench, base + offset * BEAT_BYTES, 64, 16)
            base += 1 << 24
            await bench.run_until_done(40000)
            cycles = bench.w_cycles[start:]
            assert len(cycles) == 64 * 16, f"{len(cycles)} beats written for {64 * 16}"
            rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
            dut._log.info(
                "builder jobs of 16 beats, write latency %d, offset %d: %.3f beats/cycle", latency, offset, rate
            )
            assert rate >= 0.5, f"builder jobs written at {rate:.3f} beats per cycle with write latency {latency}"
    assert bench.check_builds() == 4 * 64 * 16, "builder beats missing from the memory check"


# =============================================================================
# Packer model: list words at a fixed rate into a 16-beat buffer
# =============================================================================
PACK_BUFFER_BEATS = 16
BEAT_WORDS = BEAT_BYTES // WORD_BYTES


async def packer_stream(bench, base, beats, words_per_cycle):
    """Offers every beat written and not yet offered as one job, and returns the cycles the list words waited."""
    rng = bench.rng
    addr = base
    words = 0
    made = 0
    unassigned = []
    stalls = 0
    while made < beats or unassigned or bench.busy():
        await RisingEdge(bench.dut.clk)

        # Beats of jobs not yet written all stay in the buffer.
        held = len(unassigned) + len(bench.build_beats) + int(bench.build_data is not None)
        held += sum(job.beats for job in bench.write_queue)
        if bench.build_current is not None:
            held += bench.build_current.beats
        if made < beats:
            if held >= PACK_BUFFER_BEATS:
                stalls += 1
            else:
                words += words_per_cycle
                if words >= BEAT_WORDS:
                    words -= BEAT_WORDS
                    unassigned.append((rng.getrandbits(8 * BEAT_BYTES), STRB_ALL))
                    made += 1

        if unassigned and not bench.write_queue and bench.build_current is None:
            bench.queue_write(BuildWrite(addr, unassigned))
            addr += len(unassigned) * BEAT_BYTES
            unassigned = []
    return stalls


@cocotb.test()
async def test_build_write_packer_rate(dut):
    """Packer jobs at five list words a cycle never fill its buffer at 100 or 200 cycles of write latency."""
    bench = await started(WriteBench, dut, 42)
    bench.bwr_probability = 1.0
    bench.request_gap = 0
    base = (BUILD_WRITE_HI << 32) + (1 << 28)
    beats = 600
    for latency in (100, 200):
        for offset in (0, 5):
            bench.axi.b_latency = (latency, latency)
            start = bench.cycle
            stalls = await packer_stream(bench, base + offset * BEAT_BYTES, beats, 5)
            await bench.run_until_done(20000)
            base += 1 << 24
            jobs = len(bench.builds_accepted)
            dut._log.info(
                "packer at 5 words/cycle, write latency %d, offset %d: %d beats in %d cycles, "
                "%d stall cycles, %d jobs so far",
                latency, offset, beats, bench.cycle - start, stalls, jobs,
            )
            assert stalls == 0, f"list words held back for {stalls} cycles with write latency {latency}"
    assert bench.check_builds() == 4 * beats, "builder beats missing from the memory check"


@cocotb.test()
async def test_build_write_random_latency(dut):
    """Builder jobs overlapping their responses under random write latency, stores between, memory compared."""
    bench = await started(BuildBench, dut, 41)
    rng = bench.rng
    bench.request_gap = 2
    for latency, backpressure in (((1, 300), 0.0), ((50, 250), 0.3), ((1, 20), 0.5), ((150, 400), 0.1)):
        bench.axi.b_latency = latency
        bench.axi.set_backpressure(backpressure)
        bench.bwr_probability = rng.choice((0.3, 0.8, 1.0))
        queue_job_stream(bench, bench.build_next, rng.randint(10, 40), rng.randint(1, 16))
        bench.build_next += 1 << 20
        bench.build_chain = None
        queue_mixed_writes(bench, 12)
        submit_random(bench, 4)
        await bench.run_until_done(100000)
    checked = bench.check_builds()
    assert checked, "no builder beat checked"
    assert bench.delivered[STORE], "no store beat checked between the builder jobs"
    dut._log.info("builder writes under random latency: %d beats checked in memory", checked)


@cocotb.test()
async def test_build_write_error(dut):
    """A write error in a builder job is reported as a write error, then drain and recover."""
    bench = await started(WriteBench, dut, 37)
    bench.axi.set_backpressure(0.1)
    rng = bench.rng
    for number in range(6):
        resp = RESP_SLVERR if number % 2 else RESP_DECERR
        job = bench.make_build_write(beats=rng.randint(2, 40))
        bench.add_write_error(job, rng.randrange(0, job.beats), resp)
        bench.queue_write(bench.make_build_write())
        bench.queue_write(job)
        error = await bench.wait_error(20000)
        assert error == WRITE_ERROR, f"error reported as {error}, expected {WRITE_ERROR}"
        await bench.cycles(rng.randint(0, 30))
        await bench.drain()
        others = [seen for seen in bench.errors_seen if seen != WRITE_ERROR]
        assert not others, f"errors of another job: {others}"
        bench.errors_seen.clear()

        # Recovery with both write clients
        queue_mixed_writes(bench, 4)
        await bench.run_until_done(30000)
        assert not bench.errors_seen, "error reported for clean writes"
        bench.check_builds()


@cocotb.test()
async def test_build_drain(dut):
    """Drain in mid-build drops both builder streams, then new jobs run clean."""
    bench = await started(BuildBench, dut, 38)
    rng = bench.rng
    bench.axi.set_backpressure(0.2)
    for _ in range(5):
        bench.submit_import(BUILD_READ, bench.make_import_read(BUILD_READ, rng.randint(50, 400)))
        bench.clients[BUILD_READ].ready_probability = rng.choice((0.2, 0.9))
        queue_mixed_writes(bench, 3)
        await bench.cycles(rng.randint(50, 1200))
        await bench.import_drain()
        bench.submit_import(BUILD_READ, bench.make_import_read(BUILD_READ))
        queue_mixed_writes(bench, 3)
        await bench.run_until_done(40000)
    bench.check_builds()
    assert bench.build_beats_written, "no builder beat written"


@cocotb.test()
async def test_build_drain_in_burst(dut):
    """Drain while a builder burst is sending its beats: the accepted bursts are completed, and new jobs of
    both write clients run clean after it."""
    bench = await started(WriteBench, dut, 40)
    bench.axi.set_backpressure(0.5)
    rng = bench.rng
    for _ in range(4):
        bench.queue_write(bench.make_build_write(beats=rng.randint(100, 200)))
        for _ in range(rng.randint(1, 4)):
            start = bench.cycle
            while not dut.m_axi_wvalid.value:
                assert bench.cycle - start < 5000, "no builder beat on the write channel"
                await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
        while not dut.m_axi_wvalid.value:
            await RisingEdge(dut.clk)
        await bench.drain()
        assert not bench.errors_seen, "error reported for a drained builder job"

        queue_mixed_writes(bench, 3)
        await bench.run_until_done(30000)
        assert not bench.errors_seen, "error reported for clean writes"
        bench.check_builds()
    assert bench.build_beats_written, "no builder beat written"


@cocotb.test()
async def test_build_reset(dut):
    """Reset in mid-build, with builder jobs offered in the first cycle after it."""
    bench = await started(WriteBench, dut, 39)
    bench.axi.set_backpressure(0.2)
    rng = bench.rng
    for _ in range(4):
        queue_mixed_writes(bench, 6)
        await bench.cycles(rng.randint(50, 1500))
        job = bench.make_build_write()
        await bench.reset(rng.randint(1, 8), [job])
        assert bench.build_current is job or job in bench.build_open, "builder job not offered after reset"
        queue_mixed_writes(bench, 3)
        await bench.run_until_done(40000)
        assert job.done, "builder job offered after reset never finished"
    bench.check_builds()
    assert not bench.errors_seen, "error reported without an error response"
