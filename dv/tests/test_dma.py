# =============================================================================
# test_dma.py : memory DMA against a Python memory and client model
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiARSink,
    AxiAWBus,
    AxiAWSink,
    AxiBBus,
    AxiBSource,
    AxiBTransaction,
    AxiRBus,
    AxiRSource,
    AxiRTransaction,
    AxiWBus,
    AxiWSink,
)

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
BEAT_BYTES = 64
STRB_ALL = (1 << BEAT_BYTES) - 1
BLOCK_BYTES = 1024
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
ERROR_FILL = int.from_bytes(b"\xee" * BEAT_BYTES, "little")

DESC, LIST, ATOM, TABLE, TYPE, STORE = range(6)
LIST_TAGS = 16
CLIENT_NAMES = ("descriptors", "list", "atoms", "table", "types", "store")
REQ_PREFIX = {
    DESC: "dfetch_req",
    LIST: "list_req",
    ATOM: "aload_req",
    TABLE: "tload_req",
    TYPE: "yload_req",
    STORE: "store_req",
}
READ_CLIENTS = (DESC, LIST, ATOM, TABLE, TYPE)
LOADERS = (ATOM, TABLE, TYPE)
DONE_NAME = {ATOM: "aload_done", TABLE: "tload_done", TYPE: "yload_done"}

TABLE_SEGS = 256
TABLE_SEG_BYTES = 32
TYPE_ENTRY_BYTES = 8
RECORD_BYTES = 16

# Address areas, by bits 63:32: reads, stores, read errors and write errors
# never overlap. Stores that cross a 4 GB boundary start below 0x10.
STORE_HI = 0x8
READ_ERROR_HI = 0xE
WRITE_ERROR_HI = 0xF
STORE_WRAP_HI = 0x10
READ_HIGH_MIN = 0x100

# Every VALID and READY the block drives
QUIET_IN_RESET = (
    "m_axi_arvalid",
    "m_axi_rready",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "dfetch_req_ready",
    "list_req_ready",
    "aload_req_ready",
    "tload_req_ready",
    "yload_req_ready",
    "store_req_ready",
    "sdata_ready",
    "desc_valid",
    "list_valid",
    "atom_wr_valid",
    "table_wr_valid",
    "type_wr_valid",
)


def pause_pattern(rng, probability):
    while True:
        yield rng.random() < probability


def split_bursts(addr, beats):
    """Bursts of at most 16 beats ending on 1 KB boundaries, as the specification requires."""
    bursts = []
    while beats:
        room = (BLOCK_BYTES - addr % BLOCK_BYTES) // BEAT_BYTES
        length = min(room, beats)
        bursts.append((addr, length))
        addr += length * BEAT_BYTES
        beats -= length
    return bursts


# =============================================================================
# Memory image
# =============================================================================
class Memory:
    PAGE = 4096

    def __init__(self, seed):
        self.seed = seed
        self.pages = {}

    def page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = bytearray(random.Random(f"{self.seed}/{number}").randbytes(self.PAGE))
            self.pages[number] = page
        return page

    def read(self, addr, length):
        out = bytearray()
        while length:
            number, offset = divmod(addr, self.PAGE)
            take = min(length, self.PAGE - offset)
            out += self.page(number)[offset : offset + take]
            addr += take
            length -= take
        return bytes(out)

    def read_int(self, addr, length):
        return int.from_bytes(self.read(addr, length), "little")

    def write_beat(self, addr, data, strb):
        number, offset = divmod(addr, self.PAGE)
        page = self.page(number)
        raw = data.to_bytes(BEAT_BYTES, "little")
        for byte in range(BEAT_BYTES):
            if (strb >> byte) & 1:
                page[offset + byte] = raw[byte]


# =============================================================================
# AXI memory with random latency, interleaving and backpressure
# =============================================================================
class AxiMemory:
    def __init__(self, dut, memory, rng):
        self.dut = dut
        self.memory = memory
        self.rng = rng
        self.latency = (50, 200)
        self.b_latency = (4, 60)
        self.interleave = 0.5
        self.reorder = True
        self.read_errors = []
        self.write_errors = []
        self.cycle = 0
        self.reads_open = {}
        self.b_pending = deque()
        self.tasks = []

        clock = dut.clk
        options = {"reset": dut.rst_n, "reset_active_level": False}
        self.ar = AxiARSink(AxiARBus.from_prefix(dut, "m_axi"), clock, **options)
        self.r = AxiRSource(AxiRBus.from_prefix(dut, "m_axi"), clock, **options)
        self.aw = AxiAWSink(AxiAWBus.from_prefix(dut, "m_axi"), clock, **options)
        self.w = AxiWSink(AxiWBus.from_prefix(dut, "m_axi"), clock, **options)
        self.b = AxiBSource(AxiBBus.from_prefix(dut, "m_axi"), clock, **options)
        self.channels = (self.ar, self.r, self.aw, self.w, self.b)
        cocotb.start_soon(self.count_cycles())

    def start(self):
        self.tasks = [
            cocotb.start_soon(self.read_addresses()),
            cocotb.start_soon(self.read_data()),
            cocotb.start_soon(self.write_bursts()),
            cocotb.start_soon(self.write_responses()),
        ]

    def reset(self):
        """Abandon every transaction, as an interconnect in reset does."""
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self.reads_open.clear()
        self.b_pending.clear()
        for channel in self.channels:
            channel.clear()

    def set_backpressure(self, probability):
        for channel in self.channels:
            if probability:
                channel.set_pause_generator(pause_pattern(self.rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def response(self, ranges, addr):
        for low, high, resp in ranges:
            if low <= addr < high:
                return resp
        return RESP_OKAY

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    # Reads
    async def read_addresses(self):
        while True:
            command = await self.ar.recv()
            rid = int(command.arid)
            addr = int(command.araddr)
            beats = int(command.arlen) + 1
            assert rid not in self.reads_open, f"read ID {rid} reused while open"
            assert addr % BLOCK_BYTES + beats * BEAT_BYTES <= BLOCK_BYTES, f"read at {addr:#x} crosses 1 KB"
            due = self.cycle + self.rng.randint(*self.latency)
            self.reads_open[rid] = {"addr": addr, "beats": beats, "sent": 0, "due": due}

    async def read_data(self):
        current = None
        while True:
            await RisingEdge(self.dut.clk)
            if self.r.count() >= 2:
                continue
            ready = [rid for rid, read in self.reads_open.items() if read["due"] <= self.cycle]
            if not ready:
                continue
            if current not in ready or self.rng.random() < self.interleave:
                current = self.rng.choice(ready) if self.reorder else ready[0]
            read = self.reads_open[current]
            addr = read["addr"] + BEAT_BYTES * read["sent"]
            resp = self.response(self.read_errors, addr)
            data = self.memory.read_int(addr, BEAT_BYTES) if resp == RESP_OKAY else ERROR_FILL
            read["sent"] += 1
            last = read["sent"] == read["beats"]
            if last:
                del self.reads_open[current]
            self.r.send_nowait(AxiRTransaction(rid=current, rdata=data, rresp=resp, rlast=int(last)))

    # Writes
    async def write_bursts(self):
        while True:
            command = await self.aw.recv()
            addr = int(command.awaddr)
            beats = int(command.awlen) + 1
            resp = RESP_OKAY
            for beat in range(beats):
                data = await self.w.recv()
                beat_addr = addr + beat * BEAT_BYTES
                assert int(data.wlast) == int(beat == beats - 1), f"WLAST wrong at {beat_addr:#x}"
                beat_resp = self.response(self.write_errors, beat_addr)
                if beat_resp != RESP_OKAY:
                    resp = beat_resp
                else:
                    self.memory.write_beat(beat_addr, int(data.wdata), int(data.wstrb))
            self.b_pending.append((self.cycle + self.rng.randint(*self.b_latency), resp))

    async def write_responses(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.b_pending and self.b_pending[0][0] <= self.cycle and self.b.count() == 0:
                _, resp = self.b_pending.popleft()
                self.b.send_nowait(AxiBTransaction(bid=0, bresp=resp))


# =============================================================================
# Jobs and their expected results
# =============================================================================
class Job:
    def __init__(self, client, addr, beats, **fields):
        self.client = client
        self.addr = addr
        self.beats = beats
        self.tag = fields.get("tag", 0)
        self.count = fields.get("count", 0)
        self.slot = fields.get("slot", 0)
        self.ntypes = fields.get("ntypes", 0)
        self.data = fields.get("data", [])
        self.first_error = None
        self.abandoned = False
        self.done = False

    def request_fields(self):
        fields = {"addr": self.addr}
        if self.client in (DESC, LIST, STORE):
            fields["beats"] = self.beats
        if self.client == LIST:
            fields["tag"] = self.tag
        if self.client == ATOM:
            fields["count"] = self.count
        if self.client == TABLE:
            fields["slot"] = self.slot
        if self.client == TYPE:
            fields["ntypes"] = self.ntypes
        return fields


def type_entries(ntypes):
    return ntypes * (ntypes + 1) // 2


def expected_writes(job, image):
    """Load writes in order, up to the first beat with an error response."""
    limit = job.beats if job.first_error is None else job.first_error
    writes = []
    if job.client == ATOM:
        for beat in range(limit):
            records = min(4, job.count - 4 * beat)
            data = image.read_int(job.addr + beat * BEAT_BYTES, BEAT_BYTES)
            writes.append((4 * beat, (1 << records) - 1, data))
    elif job.client == TABLE:
        for seg in range(2 * limit):
            data = image.read_int(job.addr + seg * TABLE_SEG_BYTES, TABLE_SEG_BYTES)
            writes.append((job.slot, seg, data))
    elif job.client == TYPE:
        for entry in range(min(type_entries(job.ntypes), 8 * limit)):
            writes.append((entry, image.read_int(job.addr + entry * TYPE_ENTRY_BYTES, TYPE_ENTRY_BYTES)))
    return writes


# =============================================================================
# Testbench: engine, list streamer, loaders and scatter around the DMA
# =============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.memory = Memory(seed)
        self.image = Memory(seed)
        self.axi = AxiMemory(dut, self.memory, random.Random(seed + 1))
        self.cycle = 0
        self.rst_driven = 0
        self.drain_driven = 0
        self.drain_request = 0
        self.reset_left = 0
        self.after_reset = []
        self.request_gap = 8
        self.ready_probability = {DESC: 0.7, LIST: 0.8}
        self.sdata_probability = 0.8
        self.store_next = STORE_HI << 32
        self.store_wrap_next = STORE_WRAP_HI
        self.error_next = READ_ERROR_HI << 32
        self.write_error_next = WRITE_ERROR_HI << 32
        self.log = dut._log
        self.clear_state()
        self.drive_idle()
        dut.rst_n.value = 0

    # State
    def clear_state(self):
        self.pending = {client: deque() for client in REQ_PREFIX}
        self.current = {client: None for client in REQ_PREFIX}
        self.wait = {client: 0 for client in REQ_PREFIX}
        self.stream_expect = {DESC: deque(), LIST: deque()}
        self.loader_job = {client: None for client in LOADERS}
        self.loader_expect = {client: deque() for client in LOADERS}
        self.loader_last_write = {client: -1 for client in LOADERS}
        self.store_jobs = deque()
        self.store_expect = {}
        self.store_beats = deque()
        self.sdata_current = None
        self.aw_open = deque()
        self.aw_log = []
        self.aw_mark = 0
        self.aw_count = 0
        self.b_count = 0
        self.accepted = []
        self.errors_seen = []
        self.desc_ready = 0
        self.list_ready = 0
        self.drain_epoch = 0
        self.drain_seen = 0
        self.real_strobes_after_drain = 0
        self.delivered = {client: 0 for client in REQ_PREFIX}
        self.list_cycles = []
        self.w_cycles = []
        self.idle = 0
        self.wr_idle = 0

    def drive_idle(self):
        dut = self.dut
        for prefix in REQ_PREFIX.values():
            getattr(dut, prefix + "_valid").value = 0
            getattr(dut, prefix + "_addr").value = 0
        dut.dfetch_req_beats.value = 0
        dut.list_req_beats.value = 0
        dut.list_req_tag.value = 0
        dut.aload_req_count.value = 0
        dut.tload_req_slot.value = 0
        dut.yload_req_ntypes.value = 0
        dut.store_req_beats.value = 0
        dut.desc_ready.value = 0
        dut.list_ready.value = 0
        dut.sdata_valid.value = 0
        dut.sdata_data.value = 0
        dut.sdata_strb.value = 0
        for prefix in ("hidx", "hrec", "brd"):
            getattr(dut, prefix + "_req_valid").value = 0
            getattr(dut, prefix + "_req_addr").value = 0
            getattr(dut, prefix + "_req_beats").value = 0
            getattr(dut, prefix + "_ready").value = 0
        dut.bwr_req_valid.value = 0
        dut.bwr_req_addr.value = 0
        dut.bwr_req_beats.value = 0
        dut.bwr_data_valid.value = 0
        dut.bwr_data.value = 0
        dut.bwr_strb.value = 0
        dut.drain.value = 0

    async def start(self):
        Clock(self.dut.clk, 2500, unit="ps").start(start_high=False)
        cocotb.start_soon(self.run())
        await self.reset(4)

    async def drive_reset(self, value):
        # Reset moves away from the rising edge, because a disable condition
        # changed in the time step of the edge is seen by that edge's checks.
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = value

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, length, jobs=()):
        """Holds reset for length cycles, then offers jobs in the first cycle after it."""
        self.after_reset = list(jobs)
        self.reset_left = length
        while self.reset_left or not self.rst_driven:
            await RisingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # Job construction
    # -------------------------------------------------------------------------
    def read_addr(self, beats):
        kind = self.rng.random()
        if kind < 0.15:
            high = self.rng.randrange(READ_HIGH_MIN, 1 << 32)
            return (high << 32) | (self.rng.randrange(0, 1 << 26) << 6)
        if kind < 0.25:
            return (1 << 32) - BEAT_BYTES * self.rng.randrange(1, beats + 2)
        return 0x1000_0000 + BEAT_BYTES * self.rng.randrange(0, 1 << 20)

    def make_read_job(self, client, addr=None, size=None):
        rng = self.rng
        if client == DESC:
            beats = size or rng.randint(1, 4)
            job = Job(DESC, 0, beats)
        elif client == LIST:
            beats = size or (rng.randint(1, 40) if rng.random() < 0.5 else rng.randint(40, 400))
            job = Job(LIST, 0, beats, tag=rng.randrange(LIST_TAGS))
        elif client == ATOM:
            count = size or (rng.randint(1, 64) if rng.random() < 0.5 else rng.randint(64, 1200))
            job = Job(ATOM, 0, (count + 3) // 4, count=count)
        elif client == TABLE:
            job = Job(TABLE, 0, TABLE_SEGS // 2, slot=rng.randint(0, 7))
        else:
            ntypes = size or rng.randint(1, 64)
            job = Job(TYPE, 0, (type_entries(ntypes) + 7) // 8, ntypes=ntypes)
        job.addr = self.read_addr(job.beats) if addr is None else addr
        return job

    def make_store_job(self, beats=None, addr=None):
        rng = self.rng
        beats = beats or (rng.randint(1, 24) if rng.random() < 0.4 else rng.randint(24, 200))
        if addr is None:
            if rng.random() < 0.1:
                addr = (self.store_wrap_next << 32) - BEAT_BYTES * rng.randrange(1, beats + 1)
                self.store_wrap_next += 1
            else:
                addr = self.store_next + BEAT_BYTES * rng.randrange(0, 32)
                self.store_next = addr + beats * BEAT_BYTES + BLOCK_BYTES
        data = []
        for _ in range(beats):
            pick = rng.random()
            if pick < 0.75:
                strb = STRB_ALL
            elif pick < 0.85:
                strb = (1 << 32) - 1
            else:
                strb = rng.getrandbits(BEAT_BYTES) | 1
            data.append((rng.getrandbits(8 * BEAT_BYTES), strb))
        return Job(STORE, addr, beats, data=data)

    def make_random_job(self):
        client = self.rng.choices(
            [DESC, LIST, ATOM, TABLE, TYPE, STORE], weights=[3, 5, 2, 1, 2, 3]
        )[0]
        if client == STORE:
            return self.make_store_job()
        return self.make_read_job(client)

    def submit(self, job):
        if job.client == STORE:
            # The scatter stream carries the data whenever the job is requested.
            overlap = any(
                (job.addr + k * BEAT_BYTES) in self.store_expect for k in range(job.beats)
            )
            assert not overlap, "store jobs of one test must not overlap"
        self.pending[job.client].append(job)

    def submit_random(self, count):
        for _ in range(count):
            self.submit(self.make_random_job())

    def add_read_error(self, job, first_error, resp):
        """Moves a read job so that its beats from first_error on answer with an error."""
        offset = BLOCK_BYTES * self.rng.randrange(0, 4) + BEAT_BYTES * self.rng.randrange(0, 16)
        job.addr = self.error_next + offset
        low = job.addr + first_error * BEAT_BYTES
        high = low + self.rng.randint(1, 20) * BEAT_BYTES
        self.axi.read_errors.append((low, high, resp))
        self.error_next += 1 << 24
        job.first_error = first_error

    def add_write_error(self, job, first_error, resp):
        job.addr = self.write_error_next + BEAT_BYTES * self.rng.randrange(0, 16)
        low = job.addr + first_error * BEAT_BYTES
        self.axi.write_errors.append((low, low + BEAT_BYTES, resp))
        self.write_error_next += 1 << 24
        job.first_error = first_error

    # -------------------------------------------------------------------------
    # Acceptance
    # -------------------------------------------------------------------------
    def accept(self, job):
        self.accepted.append(job)
        client = job.client
        if client in (DESC, LIST):
            limit = job.beats if job.first_error is None else job.first_error
            for beat in range(limit):
                data = self.image.read_int(job.addr + beat * BEAT_BYTES, BEAT_BYTES)
                self.stream_expect[client].append((job, beat, data))
            if job.first_error is not None:
                self.stream_expect[client].append((job, None, None))
        elif client in LOADERS:
            assert self.loader_job[client] is None, f"{CLIENT_NAMES[client]} job accepted while one is open"
            self.loader_job[client] = job
            self.loader_expect[client] = deque(expected_writes(job, self.image))
            self.loader_last_write[client] = -1
        else:
            # One store job runs at a time, so every burst from here on is its own.
            self.store_jobs.append(job)
            self.aw_mark = len(self.aw_log)
            for beat, (data, strb) in enumerate(job.data):
                addr = job.addr + beat * BEAT_BYTES
                error = job.first_error is not None and beat == job.first_error
                self.store_expect[addr] = (data, strb, job)
                if not error:
                    self.image.write_beat(addr, data, strb)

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
                drain_now = self.drain_driven
                if drain_now and not self.drain_seen:
                    self.drain_epoch += 1
                    self.real_strobes_after_drain = 0
                self.drain_seen = drain_now
                self.sample(drain_now)

            # Reset, with the memory abandoning its transactions
            if self.reset_left:
                if self.rst_driven:
                    self.axi.reset()
                    self.clear_state()
                    self.drain_request = 0
                    self.drain_driven = 0
                    cocotb.start_soon(self.drive_reset(0))
                self.rst_driven = 0
                self.drive_idle()
                self.reset_left -= 1
                continue
            if not self.rst_driven:
                self.axi.start()
                self.rst_driven = 1
                cocotb.start_soon(self.drive_reset(1))
                for job in self.after_reset:
                    submit_with_data(self, job)
                self.after_reset = []

            # Drain level as the engine drives it
            if self.drain_driven and not self.drain_request:
                self.store_beats.clear()
                self.sdata_current = None
            self.drain_driven = self.drain_request
            dut.drain.value = self.drain_driven
            self.drive(self.drain_driven)

    def sample(self, drain_now):
        dut = self.dut

        # Descriptor and list streams
        for client, name, ready in ((DESC, "desc", self.desc_ready), (LIST, "list", self.list_ready)):
            if int(getattr(dut, name + "_valid").value):
                assert not drain_now, f"{name} beat offered during drain"
                if ready:
                    self.stream_beat(client, int(getattr(dut, name + "_data").value))

        # Load writes
        if int(dut.atom_wr_valid.value):
            assert not drain_now, "atom write during drain"
            self.load_write(
                ATOM,
                (int(dut.atom_wr_index.value), int(dut.atom_wr_mask.value), int(dut.atom_wr_data.value)),
            )
        if int(dut.table_wr_valid.value):
            assert not drain_now, "table write during drain"
            self.load_write(
                TABLE,
                (int(dut.table_wr_slot.value), int(dut.table_wr_seg.value), int(dut.table_wr_data.value)),
            )
        if int(dut.type_wr_valid.value):
            assert not drain_now, "type write during drain"
            self.load_write(TYPE, (int(dut.type_wr_index.value), int(dut.type_wr_data.value)))
        for client in LOADERS:
            if int(getattr(dut, DONE_NAME[client]).value):
                self.load_done(client)

        # Write channels
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            burst = (int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1)
            self.aw_open.append([*burst, 0, self.drain_epoch, drain_now])
            self.aw_log.append(burst)
            self.aw_count += 1
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            self.write_beat(int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value), drain_now)
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            self.b_count += 1
            assert self.b_count <= self.aw_count, "write response without a burst"
        if int(dut.store_done.value):
            self.store_finished()

        # Store data
        if self.sdata_current is not None and int(dut.sdata_ready.value):
            self.sdata_current = None

        # Requests, after completions since a loader takes its next job in the
        # cycle of its done pulse
        for client, prefix in REQ_PREFIX.items():
            job = self.current[client]
            if job is not None and int(getattr(dut, prefix + "_ready").value):
                self.current[client] = None
                self.wait[client] = self.rng.randint(0, self.request_gap)
                if drain_now:
                    job.abandoned = True
                else:
                    self.accept(job)

        # Errors and status
        if int(dut.dma_err_valid.value):
            error = (int(dut.dma_err_write.value), int(dut.dma_err_client.value), int(dut.dma_err_tag.value))
            self.errors_seen.append(error)
        self.idle = int(dut.dma_idle.value)
        self.wr_idle = int(dut.dma_wr_idle.value)
        if self.wr_idle:
            assert self.aw_count == self.b_count and not self.aw_open, "write idle with a burst open"

        # Drain empties every expectation, since the engine drops the jobs.
        if drain_now:
            self.abandon_all()

    def drive(self, drain_now):
        dut = self.dut
        rng = self.rng

        # Requests
        for client, prefix in REQ_PREFIX.items():
            if self.current[client] is None:
                if self.wait[client]:
                    self.wait[client] -= 1
                elif self.pending[client] and not drain_now:
                    self.current[client] = self.pending[client].popleft()
                    for field, value in self.current[client].request_fields().items():
                        getattr(dut, f"{prefix}_{field}").value = value
            getattr(dut, prefix + "_valid").value = int(self.current[client] is not None)

        # Stream readiness
        self.desc_ready = int(rng.random() < self.ready_probability[DESC])
        self.list_ready = int(rng.random() < self.ready_probability[LIST])
        dut.desc_ready.value = self.desc_ready
        dut.list_ready.value = self.list_ready

        # Store data from the scatter unit, held until taken
        if self.sdata_current is None and self.store_beats and rng.random() < self.sdata_probability:
            self.sdata_current = self.store_beats.popleft()
            dut.sdata_data.value = self.sdata_current[0]
            dut.sdata_strb.value = self.sdata_current[1]
        dut.sdata_valid.value = int(self.sdata_current is not None)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def stream_beat(self, client, data):
        expect = self.stream_expect[client]
        assert expect, f"{CLIENT_NAMES[client]} beat with no job open"
        job, beat, value = expect.popleft()
        assert beat is not None, f"{CLIENT_NAMES[client]} beat delivered at or past a read error"
        assert data == value, f"{CLIENT_NAMES[client]} beat {beat} of job at {job.addr:#x} wrong"
        self.delivered[client] += 1
        if client == LIST:
            self.list_cycles.append(self.cycle)

    def load_write(self, client, write):
        job = self.loader_job[client]
        assert job is not None, f"{CLIENT_NAMES[client]} write with no job open"
        expect = self.loader_expect[client]
        assert expect, f"{CLIENT_NAMES[client]} write past the end of the job at {job.addr:#x}"
        want = expect.popleft()
        if client == ATOM:
            index, mask, data = write
            assert (index, mask) == want[:2], f"atom write {index}/{mask:#x}, expected {want[0]}/{want[1]:#x}"
            for record in range(4):
                if (mask >> record) & 1:
                    shift = record * 8 * RECORD_BYTES
                    field = (1 << (8 * RECORD_BYTES)) - 1
                    got = (data >> shift) & field
                    assert got == (want[2] >> shift) & field, f"atom {index + record} wrong"
        else:
            assert write == want, f"{CLIENT_NAMES[client]} write {write[:-1]} wrong, expected {want[:-1]}"
        self.loader_last_write[client] = self.cycle
        self.delivered[client] += 1

    def load_done(self, client):
        job = self.loader_job[client]
        assert job is not None, f"{CLIENT_NAMES[client]} done with no job open"
        assert job.first_error is None, f"{CLIENT_NAMES[client]} done for a job with a read error"
        assert not self.loader_expect[client], f"{CLIENT_NAMES[client]} done before its last write"
        assert self.loader_last_write[client] < self.cycle or job.beats == 0, "done with the last write"
        job.done = True
        self.loader_job[client] = None

    def write_beat(self, data, strb, drain_now):
        assert self.aw_open, "write data before its address"
        burst = self.aw_open[0]
        addr = burst[0] + burst[2] * BEAT_BYTES
        burst[2] += 1
        if burst[2] == burst[1]:
            self.aw_open.popleft()
        drained = burst[4] or self.drain_epoch > burst[3]
        self.w_cycles.append(self.cycle)
        if strb == 0:
            assert drained, f"write at {addr:#x} with strobes low outside a drain"
            return
        if drained:
            self.real_strobes_after_drain += 1
            assert self.real_strobes_after_drain <= 1, "drained burst sent more than one held beat"
        assert addr in self.store_expect, f"write to {addr:#x} outside every store job"
        want_data, want_strb, job = self.store_expect.pop(addr)
        assert strb == want_strb, f"write at {addr:#x} strobes {strb:#x}, expected {want_strb:#x}"
        byte_mask = sum(0xFF << (8 * byte) for byte in range(BEAT_BYTES) if (strb >> byte) & 1)
        assert data & byte_mask == want_data & byte_mask, f"write at {addr:#x} wrong"
        self.delivered[STORE] += 1

    def store_finished(self):
        assert self.store_jobs, "store done with no job open"
        job = self.store_jobs.popleft()
        assert not job.abandoned, "store done for a dropped job"
        assert self.b_count == self.aw_count, "store done before every response"
        bursts = self.aw_log[self.aw_mark :]
        assert bursts == split_bursts(job.addr, job.beats), f"store at {job.addr:#x} split as {bursts}"
        left = [k for k in range(job.beats) if job.addr + k * BEAT_BYTES in self.store_expect]
        assert not left, f"store done with {len(left)} beats unwritten"
        job.done = True

    def abandon_all(self):
        for client in (DESC, LIST):
            for job, _, _ in self.stream_expect[client]:
                job.abandoned = True
            self.stream_expect[client].clear()
        for client in LOADERS:
            if self.loader_job[client] is not None:
                self.loader_job[client].abandoned = True
            self.loader_job[client] = None
            self.loader_expect[client].clear()
        for job in self.store_jobs:
            job.abandoned = True
        self.store_jobs.clear()
        for client in REQ_PREFIX:
            for job in self.pending[client]:
                job.abandoned = True
            self.pending[client].clear()

    # -------------------------------------------------------------------------
    # Flows
    # -------------------------------------------------------------------------
    def queue_store_data(self, job):
        self.store_beats.extend(job.data)

    def busy(self):
        if any(self.pending[c] or self.current[c] is not None for c in REQ_PREFIX):
            return True
        if any(self.stream_expect[c] for c in (DESC, LIST)):
            return True
        if any(self.loader_job[c] is not None for c in LOADERS):
            return True
        return bool(self.store_jobs)

    async def run_until_done(self, limit):
        start = self.cycle
        while self.busy() or not self.idle:
            assert self.cycle - start < limit, f"traffic not done after {limit} cycles"
            await RisingEdge(self.dut.clk)
        unfinished = [
            job for job in self.accepted if job.client in LOADERS and not job.abandoned and not job.done
        ]
        assert not unfinished, f"{len(unfinished)} loads never finished"
        self.check_stores()

    def check_stores(self):
        for job in self.accepted:
            if job.client != STORE or job.abandoned:
                continue
            assert job.done, f"store at {job.addr:#x} never finished"
            for beat in range(job.beats):
                addr = job.addr + beat * BEAT_BYTES
                assert self.memory.read(addr, BEAT_BYTES) == self.image.read(addr, BEAT_BYTES), (
                    f"memory at {addr:#x} differs from the expected image"
                )

    async def drain(self, limit=5000):
        """Raise drain as the engine does, hold it until the DMA is idle, then lower it."""
        self.drain_request = 1
        await self.cycles(3)
        start = self.cycle
        while not self.idle:
            assert self.cycle - start < limit, "DMA not idle after drain"
            await RisingEdge(self.dut.clk)
        await self.cycles(self.rng.randint(0, 3))
        self.drain_request = 0
        await self.cycles(2)

    async def wait_error(self, limit):
        start = self.cycle
        count = len(self.errors_seen)
        while len(self.errors_seen) == count:
            assert self.cycle - start < limit, "no error reported"
            await RisingEdge(self.dut.clk)
        return self.errors_seen[count]


def submit_with_data(bench, job):
    bench.submit(job)
    if job.client == STORE:
        bench.queue_store_data(job)


async def random_traffic(bench, jobs, limit):
    for _ in range(jobs):
        submit_with_data(bench, bench.make_random_job())
    await bench.run_until_done(limit)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_random_traffic(dut):
    """Random jobs of every client under random latency and backpressure."""
    bench = Bench(dut, 11)
    await bench.start()
    bench.axi.set_backpressure(0.2)
    await random_traffic(bench, 60, 60000)
    for client in REQ_PREFIX:
        assert bench.delivered[client], f"no {CLIENT_NAMES[client]} traffic checked"
    dut._log.info("beats and writes checked: %s", {CLIENT_NAMES[c]: n for c, n in bench.delivered.items()})


@cocotb.test()
async def test_boundaries(dut):
    """Jobs that start inside a 1 KB block, cross 4 KB and 4 GB, and partial last beats."""
    bench = Bench(dut, 12)
    await bench.start()
    for offset in (0, 1, 15):
        for beats in (1, 15, 16, 17, 33):
            base = 0x2000_0000 + 3 * 4096 - BEAT_BYTES * offset
            submit_with_data(bench, bench.make_read_job(LIST, addr=base, size=beats))
            wrap = (1 << 32) - BEAT_BYTES * (offset + 1)
            submit_with_data(bench, bench.make_read_job(DESC, addr=wrap, size=min(beats, 4)))
            store = bench.store_next + 4096 - BEAT_BYTES * offset
            submit_with_data(bench, bench.make_store_job(beats=beats, addr=store))
            bench.store_next += 16 * 4096
    for count in (1, 2, 3, 4, 5, 63, 4096):
        submit_with_data(bench, bench.make_read_job(ATOM, size=count))
    for ntypes in (1, 2, 3, 15, 64):
        submit_with_data(bench, bench.make_read_job(TYPE, size=ntypes))
    submit_with_data(bench, bench.make_read_job(TABLE, addr=(1 << 32) - 4096))
    await bench.run_until_done(80000)


async def measure_list(bench, beats, latency, backpressure, interleave):
    bench.axi.latency = latency
    bench.axi.interleave = interleave
    bench.axi.reorder = interleave > 0
    bench.axi.set_backpressure(backpressure)
    bench.ready_probability[LIST] = 1.0
    bench.list_cycles = []
    job = bench.make_read_job(LIST, addr=0x3000_0000, size=beats)
    bench.submit(job)
    start = bench.cycle
    await bench.run_until_done(beats * 4 + 2000)
    cycles = bench.list_cycles
    steady = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    overall = len(cycles) / (cycles[-1] - start)
    bench.log.info(
        "list, latency %d-%d, interleave %.1f, backpressure %.1f: %.3f beats/cycle streaming, "
        "%.3f from the request",
        *latency, interleave, backpressure, steady, overall,
    )
    return steady


@cocotb.test()
async def test_list_throughput(dut):
    """List streaming rate with 200 cycles of read latency."""
    bench = Bench(dut, 13)
    await bench.start()

    # The datapath itself streams one beat per cycle.
    steady = await measure_list(bench, 4096, (200, 200), 0.0, 0.0)
    assert steady >= 0.95, f"list streaming at {steady:.3f} beats per cycle with in-order data"

    # Interleaved data holds slots longer, and the list needs 32 bytes per cycle.
    for latency, backpressure in (((200, 200), 0.0), ((50, 200), 0.2)):
        steady = await measure_list(bench, 4096, latency, backpressure, 0.5)
        assert steady >= 0.5, f"list streaming at {steady:.3f} beats per cycle, below 32 bytes per cycle"


@cocotb.test()
async def test_store_throughput(dut):
    """Write data rate with the scatter stream always valid."""
    bench = Bench(dut, 14)
    await bench.start()
    bench.sdata_probability = 1.0
    job = bench.make_store_job(beats=2048)
    submit_with_data(bench, job)
    await bench.run_until_done(20000)
    cycles = bench.w_cycles
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    dut._log.info("store: %.3f beats/cycle", rate)
    assert rate >= 0.95, f"store data at {rate:.3f} beats per cycle"


@cocotb.test()
async def test_store_write_latency(dut):
    """Store data rate with 100 and 200 cycles of write response latency."""
    bench = Bench(dut, 18)
    await bench.start()
    bench.sdata_probability = 1.0
    for latency in (100, 200):
        bench.axi.b_latency = (latency, latency)
        start = len(bench.w_cycles)
        submit_with_data(bench, bench.make_store_job(beats=2048))
        await bench.run_until_done(20000)
        cycles = bench.w_cycles[start:]
        rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
        dut._log.info("store, write latency %d: %.3f beats/cycle", latency, rate)
        assert rate >= 0.95, f"store data at {rate:.3f} beats per cycle with write latency {latency}"


@cocotb.test()
async def test_store_random_latency(dut):
    """Stores among reads under random write response latency, memory compared after each setting."""
    bench = Bench(dut, 19)
    await bench.start()
    for latency, backpressure in (((1, 300), 0.0), ((100, 200), 0.2), ((1, 10), 0.4)):
        bench.axi.b_latency = latency
        bench.axi.set_backpressure(backpressure)
        for _ in range(6):
            submit_with_data(bench, bench.make_store_job())
        await random_traffic(bench, 10, 60000)
    assert bench.delivered[STORE], "no store beat checked"


@cocotb.test()
async def test_errors(dut):
    """SLVERR and DECERR on every client map to client and list tag, then drain and recover."""
    bench = Bench(dut, 15)
    await bench.start()
    bench.axi.set_backpressure(0.1)
    cases = [(DESC, 0), (LIST, 0), (LIST, 1), (LIST, 9), (LIST, 15), (ATOM, 0), (TABLE, 0), (TYPE, 0),
             (STORE, 0)]
    for number, (client, tag) in enumerate(cases):
        resp = RESP_SLVERR if number % 2 else RESP_DECERR

        # Clean traffic around the failing job. A list job goes first with
        # the next tag, so that its reads are in flight with the failing ones.
        if client == LIST:
            ahead = bench.make_read_job(LIST)
            ahead.tag = (tag + 1) % LIST_TAGS
            submit_with_data(bench, ahead)
        submit_with_data(bench, bench.make_read_job(LIST if client != LIST else DESC))
        submit_with_data(bench, bench.make_store_job() if client != STORE else bench.make_read_job(ATOM))
        if client == STORE:
            job = bench.make_store_job(beats=bench.rng.randint(2, 40))
            bench.add_write_error(job, bench.rng.randrange(0, job.beats), resp)
        else:
            job = bench.make_read_job(client)
            if client == LIST:
                job.tag = tag
            bench.add_read_error(job, bench.rng.randrange(0, min(job.beats, 40)), resp)
        submit_with_data(bench, job)

        expected = (int(client == STORE), client, tag)
        error = await bench.wait_error(20000)
        assert error == expected, f"error reported as {error} for {CLIENT_NAMES[client]}, expected {expected}"
        await bench.cycles(bench.rng.randint(0, 30))
        await bench.drain()
        others = [error for error in bench.errors_seen if error != expected]
        assert not others, f"errors of another job: {others}"
        bench.errors_seen.clear()

        # Recovery
        await random_traffic(bench, 6, 30000)
        assert not bench.errors_seen, "error reported for clean traffic"


@cocotb.test()
async def test_drain_mid_traffic(dut):
    """Drain at random points of random traffic, then normal jobs again."""
    bench = Bench(dut, 16)
    await bench.start()
    bench.axi.set_backpressure(0.2)
    for _ in range(6):
        for _ in range(25):
            submit_with_data(bench, bench.make_random_job())
        await bench.cycles(bench.rng.randint(100, 1500))
        await bench.drain()
        await random_traffic(bench, 8, 40000)
    assert not bench.errors_seen, "error reported without an error response"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset at random points of random traffic, with the memory reset too."""
    bench = Bench(dut, 17)
    await bench.start()
    bench.axi.set_backpressure(0.2)
    for _ in range(6):
        for _ in range(25):
            submit_with_data(bench, bench.make_random_job())
        await bench.cycles(bench.rng.randint(50, 1500))
        # Jobs offered in the first cycle after reset
        first = [bench.make_read_job(LIST), bench.make_read_job(ATOM), bench.make_store_job()]
        await bench.reset(bench.rng.randint(1, 8), first)
        await random_traffic(bench, 8, 40000)
    assert not bench.errors_seen, "error reported without an error response"
