# =============================================================================
# test_dma_import.py : import read streams of the memory DMA
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from test_dma import (
    BEAT_BYTES,
    BLOCK_BYTES,
    DESC,
    LIST,
    RESP_DECERR,
    RESP_OKAY,
    RESP_SLVERR,
    AxiMemory,
    Bench,
    split_bursts,
    submit_with_data,
)

# -----------------------------------------------------------------------------
# Clients
# -----------------------------------------------------------------------------
INDEX = "hidx"
RECORD = "hrec"
CLIENTS = (INDEX, RECORD)

# Read slots each client may hold: one slot is left for the index stream and
# one for descriptor prefetch, and the index client is limited like a loader.
SLOT_LIMIT = {INDEX: 4, RECORD: 16 - 2}

# Address areas by bits 63:32, apart from those of the DMA testbench
AREA = {INDEX: 0x20, RECORD: 0x30}

WORDS_PER_INDEX_BEAT = 32
RECORDS_PER_BEAT = 2
RECORDS_PER_INDEX_BEAT = WORDS_PER_INDEX_BEAT // RECORDS_PER_BEAT


# =============================================================================
# AXI memory with its latency chosen by address area
# =============================================================================
class AreaLatencyMemory(AxiMemory):
    async def read_addresses(self):
        while True:
            command = await self.ar.recv()
            rid = int(command.arid)
            addr = int(command.araddr)
            beats = int(command.arlen) + 1
            assert rid not in self.reads_open, f"read ID {rid} reused while open"
            assert addr % BLOCK_BYTES + beats * BEAT_BYTES <= BLOCK_BYTES, f"read at {addr:#x} crosses 1 KB"
            latency = self.area_latency.get(addr >> 32, self.latency)
            due = self.cycle + self.rng.randint(*latency)
            self.reads_open[rid] = {"addr": addr, "beats": beats, "sent": 0, "due": due}


# =============================================================================
# One import read client: its jobs, expected beats and slot counts
# =============================================================================
class ImportRead:
    def __init__(self, addr, beats):
        self.addr = addr
        self.beats = beats
        self.abandoned = False


class ImportClient:
    def __init__(self, name):
        self.name = name
        self.ready_probability = 0.8
        self.hold_ready = False
        self.gate = None
        self.next_addr = (AREA[name] << 32) + 0x100_0000
        self.clear()

    def clear(self):
        self.pending = deque()
        self.current = None
        self.wait = 0
        self.expect = deque()
        self.bursts_expected = deque()
        self.bursts_open = deque()
        self.ar_issued = 0
        self.r_done = 0
        self.bursts_delivered = 0
        self.delivered = 0
        self.delivered_cycles = []
        self.errors_delivered = 0
        self.ready = 0
        self.max_axi_open = 0
        self.max_held = 0

    def allocate(self, beats, offset_beats):
        addr = self.next_addr + offset_beats * BEAT_BYTES
        self.next_addr = (addr + beats * BEAT_BYTES + BLOCK_BYTES) // BLOCK_BYTES * BLOCK_BYTES + BLOCK_BYTES
        return addr

    def busy(self):
        return bool(self.pending or self.current is not None or self.expect)


# =============================================================================
# Testbench: the DMA testbench with the two import clients added
# =============================================================================
class ImportBench(Bench):
    def __init__(self, dut, seed):
        self.clients = {name: ImportClient(name) for name in CLIENTS}
        self.check_held = False
        super().__init__(dut, seed)
        self.axi.__class__ = AreaLatencyMemory
        self.axi.area_latency = {}

    def clear_state(self):
        super().clear_state()
        self.read_owner = {}
        for client in self.clients.values():
            client.clear()

    def drive_idle(self):
        super().drive_idle()
        dut = self.dut
        for name in CLIENTS:
            getattr(dut, name + "_req_valid").value = 0
            getattr(dut, name + "_req_addr").value = 0
            getattr(dut, name + "_req_beats").value = 0
            getattr(dut, name + "_ready").value = 0

    def busy(self):
        return super().busy() or any(client.busy() for client in self.clients.values())

    def abandon_all(self):
        super().abandon_all()
        for client in self.clients.values():
            for job in client.pending:
                job.abandoned = True
            client.pending.clear()
            client.expect.clear()
            client.bursts_expected.clear()
            client.bursts_open.clear()

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------
    def make_import_read(self, name, beats=None, offset=None):
        rng = self.rng
        if beats is None:
            beats = rng.randint(1, 40) if rng.random() < 0.5 else rng.randint(40, 300)
        if offset is None:
            offset = rng.randrange(16)
        return ImportRead(self.clients[name].allocate(beats, offset), beats)

    def submit_import(self, name, job):
        self.clients[name].pending.append(job)

    def add_import_error(self, job, beat, resp, span=1):
        low = job.addr + beat * BEAT_BYTES
        self.axi.read_errors.append((low, low + span * BEAT_BYTES, resp))

    def accept_import(self, client, job):
        """Expected beats with their error flag, and the bursts the job must split into."""
        for addr, length in split_bursts(job.addr, job.beats):
            client.bursts_expected.append((addr, length))
            failed = False
            for beat in range(length):
                beat_addr = addr + beat * BEAT_BYTES
                failed = failed or self.axi.response(self.axi.read_errors, beat_addr) != RESP_OKAY
                data = None if failed else self.image.read_int(beat_addr, BEAT_BYTES)
                client.expect.append((job, beat_addr, data, failed))

    # -------------------------------------------------------------------------
    # Cycle loop additions
    # -------------------------------------------------------------------------
    def client_of(self, addr):
        for name, area in AREA.items():
            if addr >> 32 == area:
                return self.clients[name]
        return None

    def sample(self, drain_now):
        super().sample(drain_now)
        dut = self.dut

        # Read addresses and last beats, by address area
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            addr = int(dut.m_axi_araddr.value)
            client = self.client_of(addr)
            if client is not None:
                burst = (addr, int(dut.m_axi_arlen.value) + 1)
                if not drain_now:
                    assert client.bursts_expected, f"{client.name} read at {addr:#x} with no job"
                    want = client.bursts_expected.popleft()
                    assert burst == want, f"{client.name} read {burst}, expected the burst {want}"
                    client.bursts_open.append(burst[1])
                client.ar_issued += 1
                self.read_owner[int(dut.m_axi_arid.value)] = client
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
            client = self.read_owner.pop(int(dut.m_axi_rid.value), None)
            if client is not None:
                client.r_done += 1

        for client in self.clients.values():
            name = client.name

            # Beats
            if int(getattr(dut, name + "_valid").value):
                assert not drain_now, f"{name} beat offered during drain"
                if client.ready:
                    self.import_beat(client, int(getattr(dut, name + "_data").value),
                                     int(getattr(dut, name + "_err").value))

            # Jobs
            job = client.current
            if job is not None and int(getattr(dut, name + "_req_ready").value):
                client.current = None
                client.wait = self.rng.randint(0, self.request_gap)
                if drain_now:
                    job.abandoned = True
                else:
                    self.accept_import(client, job)

            # Slots: reads without their last beat never exceed the limit.
            # Counted until their last beat reaches the client, they can by
            # one only if a client buffer holds a whole burst, so that count
            # is checked only in the stall cases.
            axi_open = client.ar_issued - client.r_done
            client.max_axi_open = max(client.max_axi_open, axi_open)
            assert axi_open <= SLOT_LIMIT[name], f"{name} has {axi_open} reads open, above {SLOT_LIMIT[name]}"
            held = client.ar_issued - client.bursts_delivered
            client.max_held = max(client.max_held, held)
            assert held <= SLOT_LIMIT[name] or not self.check_held, (
                f"{name} holds {held} reads not yet delivered, above {SLOT_LIMIT[name]}"
            )

        assert not self.errors_seen, f"error reported: {self.errors_seen}"

    def import_beat(self, client, data, err):
        assert client.expect, f"{client.name} beat with no job open"
        job, addr, want, failed = client.expect.popleft()
        assert err == int(failed), f"{client.name} beat at {addr:#x} with err {err}, expected {int(failed)}"
        if not failed:
            assert data == want, f"{client.name} beat at {addr:#x} wrong"
        else:
            client.errors_delivered += 1
        client.delivered += 1
        client.delivered_cycles.append(self.cycle)
        if client.bursts_open:
            client.bursts_open[0] -= 1
            if client.bursts_open[0] == 0:
                client.bursts_open.popleft()
                client.bursts_delivered += 1

    def drive(self, drain_now):
        super().drive(drain_now)
        dut = self.dut
        for client in self.clients.values():
            name = client.name
            if client.current is None:
                if client.wait:
                    client.wait -= 1
                elif client.pending and not drain_now:
                    client.current = client.pending.popleft()
                    getattr(dut, name + "_req_addr").value = client.current.addr
                    getattr(dut, name + "_req_beats").value = client.current.beats
            getattr(dut, name + "_req_valid").value = int(client.current is not None)
            ready = not client.hold_ready and self.rng.random() < client.ready_probability
            if ready and client.gate is not None:
                ready = client.gate()
            client.ready = int(ready)
            getattr(dut, name + "_ready").value = client.ready

    def clear_drained(self):
        """Slot counts start again once a drain has ended every read."""
        for client in self.clients.values():
            client.ar_issued = client.r_done = client.bursts_delivered = 0

    async def import_drain(self):
        await self.drain()
        self.read_owner.clear()
        self.clear_drained()


async def started(dut, seed):
    bench = ImportBench(dut, seed)
    await bench.start()
    return bench


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_import_streams(dut):
    """Import jobs of both clients among random traffic, split at 1 KB and delivered in order."""
    bench = await started(dut, 21)
    bench.axi.set_backpressure(0.2)
    rng = bench.rng
    for _ in range(3):
        for _ in range(12):
            name = rng.choice(CLIENTS)
            bench.submit_import(name, bench.make_import_read(name))
            if rng.random() < 0.5:
                submit_with_data(bench, bench.make_random_job())
        for name in CLIENTS:
            bench.clients[name].ready_probability = rng.choice((0.3, 0.8, 1.0))
        await bench.run_until_done(80000)
    for client in bench.clients.values():
        assert client.delivered, f"no {client.name} beat checked"
        dut._log.info("%s: %d beats, at most %d reads open and %d undelivered", client.name, client.delivered,
                      client.max_axi_open, client.max_held)


@cocotb.test()
async def test_job_shapes(dut):
    """Jobs of 1 to 33 beats from every offset in a 1 KB block."""
    bench = await started(dut, 22)
    for offset in (0, 1, 8, 15):
        for beats in (1, 2, 15, 16, 17, 32, 33):
            for name in CLIENTS:
                bench.submit_import(name, bench.make_import_read(name, beats, offset))
    await bench.run_until_done(40000)


async def stall_one(bench, stalled, flowing):
    """One stream held off with a long job while the other must keep flowing."""
    bench.check_held = True
    bench.clients[stalled].hold_ready = True
    bench.clients[flowing].hold_ready = False
    bench.clients[flowing].ready_probability = 1.0
    bench.submit_import(stalled, bench.make_import_read(stalled, 600, 0))
    await bench.cycles(1500)
    client = bench.clients[stalled]
    held = client.ar_issued - client.bursts_delivered
    assert 0 < held <= SLOT_LIMIT[stalled], f"{stalled} stalled with {held} reads issued"

    # The other stream, then descriptors, still flow past it.
    other = bench.clients[flowing]
    job = bench.make_import_read(flowing, 200, 3)
    bench.submit_import(flowing, job)
    start = bench.cycle
    while other.busy():
        assert bench.cycle - start < 20000, f"{flowing} blocked behind a stalled {stalled} stream"
        await RisingEdge(bench.dut.clk)
    bench.ready_probability[DESC] = 1.0
    submit_with_data(bench, bench.make_read_job(DESC, size=4))
    start = bench.cycle
    while bench.stream_expect[DESC] or bench.pending[DESC] or bench.current[DESC] is not None:
        assert bench.cycle - start < 5000, f"descriptor fetch blocked behind a stalled {stalled} stream"
        await RisingEdge(bench.dut.clk)
    bench.log.info("%s stalled: %d reads issued; %s took %d beats in %d cycles", stalled, held,
                   flowing, job.beats, bench.cycle - start)

    bench.check_held = False
    bench.clients[stalled].hold_ready = False
    await bench.run_until_done(40000)


@cocotb.test()
async def test_streams_independent(dut):
    """A stalled record stream never blocks the index stream, and the reverse."""
    bench = await started(dut, 23)
    bench.axi.latency = (30, 120)
    await stall_one(bench, RECORD, INDEX)
    await stall_one(bench, INDEX, RECORD)


@cocotb.test()
async def test_import_errors(dut):
    """Error responses reach the client as flagged beats to the end of their burst, with no DMA error."""
    bench = await started(dut, 24)
    rng = bench.rng
    bench.axi.set_backpressure(0.1)
    for number in range(12):
        name = CLIENTS[number % 2]
        resp = RESP_SLVERR if number % 4 < 2 else RESP_DECERR
        job = bench.make_import_read(name, rng.randint(20, 70))
        beat = rng.choice((0, 1, rng.randrange(job.beats), job.beats - 1))
        bench.add_import_error(job, beat, resp, span=rng.choice((1, 1, 3)))
        bench.submit_import(name, job)
        submit_with_data(bench, bench.make_read_job(LIST))
        bench.submit_import(CLIENTS[1 - number % 2], bench.make_import_read(CLIENTS[1 - number % 2]))
        await bench.run_until_done(40000)
    for client in bench.clients.values():
        assert client.errors_delivered, f"no {client.name} error beat checked"
        dut._log.info("%s: %d beats delivered with err", client.name, client.errors_delivered)


@cocotb.test()
async def test_import_drain(dut):
    """Drain in mid-transfer drops both streams, then new jobs run clean."""
    bench = await started(dut, 25)
    rng = bench.rng
    bench.axi.set_backpressure(0.2)
    for _ in range(5):
        for name in CLIENTS:
            bench.submit_import(name, bench.make_import_read(name, rng.randint(50, 400)))
            bench.clients[name].ready_probability = rng.choice((0.2, 0.9))
        submit_with_data(bench, bench.make_random_job())
        await bench.cycles(rng.randint(50, 1200))
        await bench.import_drain()
        for name in CLIENTS:
            bench.submit_import(name, bench.make_import_read(name))
        await bench.run_until_done(40000)


async def paired_walk(bench, records, index_latency, record_latency):
    """Records taken only behind their index beat, as the import unit takes them."""
    bench.axi.area_latency = {AREA[INDEX]: index_latency, AREA[RECORD]: record_latency}
    index = bench.clients[INDEX]
    record = bench.clients[RECORD]
    base_index = index.delivered
    base_record = record.delivered
    index_beats = -(-records // WORDS_PER_INDEX_BEAT)
    record_beats = -(-records // RECORDS_PER_BEAT)

    # The index stream runs at most two 1 KB reads ahead of the records.
    def index_gate():
        return index.delivered - base_index < (record.delivered - base_record) // RECORDS_PER_INDEX_BEAT + 32

    def record_gate():
        beat = record.delivered - base_record
        return index.delivered - base_index > beat // RECORDS_PER_INDEX_BEAT

    index.gate = index_gate
    record.gate = record_gate
    index.ready_probability = record.ready_probability = 0.9
    bench.submit_import(RECORD, bench.make_import_read(RECORD, record_beats, 5))
    bench.submit_import(INDEX, bench.make_import_read(INDEX, index_beats, 9))
    start = bench.cycle
    await bench.run_until_done(40 * record_beats + 5000)
    index.gate = record.gate = None
    bench.log.info("%d records, index latency %s, record latency %s: %d cycles", records, index_latency,
                   record_latency, bench.cycle - start)


@cocotb.test()
async def test_paired_streams(dut):
    """4,096 records with index latency 200 and record latency 50, and the reverse, with no hang."""
    bench = await started(dut, 26)
    await paired_walk(bench, 4096, (200, 200), (50, 50))
    await paired_walk(bench, 4096, (50, 50), (200, 200))
    await paired_walk(bench, 4097, (100, 250), (20, 250))
