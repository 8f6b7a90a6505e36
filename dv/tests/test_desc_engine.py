# =============================================================================
# test_desc_engine.py : descriptor engine against modelled neighbours
# =============================================================================

import random
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from vmd_model.defs import read_defs
from vmd_model import build as builder, image, model, numeric
from vmd_model.model import VmdModel


# Must match the parameters of tb_desc_engine
NUM_PIPES = 4
MAX_ATOMS = 4096

PIPE_LAT = read_defs()["PIPE_LAT"]
GROUP_BEATS = read_defs()["GROUP_BEATS"]
TAG_HOLD = PIPE_LAT + 4
LIST_TAGS = 16
SWEEP_CYCLES = 512
GRID_SIZE_RESET = 0x00010101
GRID_CTRL_RESET = 0x00000001
SPREAD_GRID_RESET = 0x02008020
SPREAD_GRID_MASK = (1 << 30) - 1
RING_BASE = 0x0000_0012_3456_7000

CAUSE_NONE = 0
CAUSE_RESERVED = 2
CAUSE_RANGE = 4
CAUSE_NOT_LOADED = 5
CAUSE_INDEX = 6
CAUSE_LIST_FORMAT = 7
CAUSE_LIST_COUNT = 8
CAUSE_AXI_READ = 9
CAUSE_AXI_WRITE = 10
CAUSE_MISALIGNED = 3
CAUSE_LIST_FULL = 11
LOADED_LIST = 1 << 2

CLIENT_DESC, CLIENT_LIST, CLIENT_ATOM, CLIENT_TABLE, CLIENT_TYPE, CLIENT_STORE = range(6)
LOAD_CLIENT = {
    image.OP_LOAD_ATOMS: CLIENT_ATOM,
    image.OP_LOAD_TABLE: CLIENT_TABLE,
    image.OP_LOAD_TYPES: CLIENT_TYPE,
}

RUN_FIELDS = (  # name, lsb, width of a run register set
    ("box_x", 0, 32),
    ("box_y", 32, 32),
    ("box_z", 64, 32),
    ("cutoff2", 96, 32),
    ("floor", 128, 32),
    ("class_map", 160, 24),
    ("energy", 184, 1),
    ("virial", 185, 1),
    ("top", 186, 6),
    ("ntypes", 192, 7),
)
RUN_GROUPS_BIT = 295
TILT_FIELDS = (  # off-diagonals appended to the set
    ("box_bx", 199, 32),
    ("box_cx", 231, 32),
    ("box_cy", 263, 32),
)


def table_floor(cutoff2, floor2):
    """Effective table floor F of the segment index rules."""
    top = (cutoff2 - 1).bit_length()
    return max(min(floor2, (1 << top) - 1), 1 << max(top - 8, 0))


def list_beats(nlists, npairs):
    return -(-(2 * nlists + npairs) // 32)


def unpack_run_set(value):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in RUN_FIELDS}


def unpack_tilt(value):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, lsb, width in TILT_FIELDS}


# -----------------------------------------------------------------------------
# Modelled neighbours: DMA, streamer and scheduler, scatter, reduction
# -----------------------------------------------------------------------------
@dataclass
class Run:
    tag: int
    nlists: int
    npairs: int
    start: int
    length: int
    list_job: object = None
    issue_from: int = None
    issue_end: int = None
    fail_cause: int = 0
    fail_at: int = None


@dataclass
class ListJob:
    addr: int
    beats: int
    tag: int
    accepted: int
    data_at: int
    failed: bool = False


@dataclass
class Outcome:
    loads: list = field(default_factory=list)
    runs: list = field(default_factory=list)
    stores: list = field(default_factory=list)
    fences: list = field(default_factory=list)
    builds: list = field(default_factory=list)
    spreads: list = field(default_factory=list)
    groups: list = field(default_factory=list)
    run_groups: list = field(default_factory=list)


@dataclass
class SpreadJob:
    first: int
    count: int
    grid: int
    accepted: int
    end: int = None
    aborted: bool = False


@dataclass
class BuildPlan:
    """What the modelled list builder reports for one build: done with its
    counts, a stop with a cause, or a write error response, which the DMA
    reports while the builder waits for its other responses."""
    outcome: str = "done"
    nlists: int = 0
    npairs: int = 0
    cause: int = 0
    cycles: int = 40


class Harness:
    """Cycle model of every neighbour of the engine. Each falling edge it
    drives the outputs computed in the previous cycle, samples the engine,
    answers handshakes and advances the models, so every neighbour answers
    from registers as the real units do."""

    def __init__(self, dut, seed=1, latency=(4, 40), ready=0.7, load_cycles=(20, 60)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.latency = latency
        self.ready = ready
        self.load_cycles = load_cycles
        self.cycle = 0
        self.memory = {}
        self.fail_fetch = set()
        self.fail_list = set()
        self.fail_load = set()
        self.fail_store = set()
        self.list_errors = {}
        self.list_error_delay = 3
        self.list_latency = {}
        self.build_plans = {}
        self.chained = []
        self.run_length = None
        # Cycles the spread unit needs for a job once it sends it, four beats
        # an atom, and a hold that keeps it from finishing, as tready held low
        self.spread_cycles = lambda count: 4 * count + 6
        self.spread_hold = False
        # Cycles of a group read-out, which no drain cuts short
        self.groups_cycles = 20 * NUM_PIPES + 6
        self.reset_state()
        self.regs = dict(box_x=0, box_y=0, box_z=0, box_bx=0, box_cx=0, box_cy=0, cutoff2=0x00A3D70A, floor2=0,
                         class_map=0x5F3015, grid_size=GRID_SIZE_RESET, grid_ctrl=GRID_CTRL_RESET, home_lo=0,
                         home_hi=0, spread_grid=SPREAD_GRID_RESET)

    def reset_state(self):
        self.fetch_jobs = deque()
        self.late_beat = None
        self.fetch_reads = []
        self.list_jobs = deque()
        self.list_log = []
        self.load = None
        self.store = None
        self.scatter_store = False
        self.pending_pulses = []
        self.runs = deque()
        self.run_log = []
        self.run_number = 0
        self.tag_busy = [0, 0]
        self.tag_done = [1, 1]
        self.tag_release = [None, None]
        self.last_issue = -1000
        self.issue_cycles = []
        self.sweep_until = -1
        self.sweep_starts = []
        self.reduce_until = -1
        self.collects = []
        self.reduce_clears = []
        self.store_starts = []
        self.drain_seen = None
        self.drain_log = []
        self.drain_fall = None
        self.errors = []
        self.err_clears = []
        self.irq_fence = []
        self.irq_abort = []
        self.outcome = Outcome()
        self.violations = []
        self.wr_outstanding = 0
        self.build = None
        self.build_log = []
        self.load_starts = []
        self.load_dones = []
        self.store_dones = []
        self.spread_jobs = deque()
        self.spread_log = []
        self.spread_dones = []
        self.spread_closes = []
        self.spread_aborts = []
        self.spread_ready = 1
        self.abort_seen = False
        self.groups_until = -1
        self.groups_starts = []
        self.groups_ends = []
        self.groups_aborts = []
        self.drive = {}

    # ---------------------------------------------------------------------
    # Memory and ring
    # ---------------------------------------------------------------------
    def place_ring(self, descriptors, base=RING_BASE, size=None):
        self.base = base
        # Room for a tail one past the last descriptor
        self.size = size or 2 * (len(descriptors) // 2 + 1)
        for index, desc in enumerate(descriptors):
            self.memory[base + 32 * index] = desc
        self.descriptors = list(descriptors)
        self.dut.ring_base.value = base
        self.dut.ring_size.value = self.size

    def set_tail(self, tail):
        self.dut.ring_tail.value = tail

    def set_regs(self, **values):
        for name, value in values.items():
            self.regs[name] = value
            getattr(self.dut, name).value = value

    # ---------------------------------------------------------------------
    # Start
    # ---------------------------------------------------------------------
    async def start(self, reset_cycles=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        for name in ("ring_base", "ring_size", "ring_tail", "ring_tail_write", "abort_req",
                     "dfetch_req_ready", "desc_valid", "desc_data", "list_req_ready",
                     "aload_req_ready", "aload_done", "tload_req_ready", "tload_done",
                     "yload_req_ready", "yload_done", "store_req_ready", "store_done",
                     "dma_err_valid", "dma_err_write", "dma_err_client", "dma_err_tag",
                     "run_ready", "list_err_valid", "list_err_cause", "list_err_tag",
                     "tag_busy", "tag_issue_done", "sweep_busy", "store_busy",
                     "reduce_busy", "lb_done", "lb_err_valid", "lb_err_cause", "lb_nlists",
                     "lb_npairs", "spr_done", "groups_busy"):
            getattr(dut, name).value = 0
        for name in ("dma_idle", "dma_wr_idle", "stream_idle", "sched_idle", "scatter_idle",
                     "lb_idle", "spr_job_ready", "spr_idle"):
            getattr(dut, name).value = 1
        dut.tag_issue_done.value = 3
        dut.ring_size.value = 2
        for name, value in self.regs.items():
            getattr(dut, name).value = value
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_state()
        self.loop = cocotb.start_soon(self.run())
        self.abort_watch = cocotb.start_soon(self.watch_abort())

    async def reset(self, cycles=3):
        """Reset in the middle of traffic: the neighbours reset as well."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.loop.cancel()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check_reset_outputs()
        self.reset_state()
        for name in ("desc_valid", "dma_err_valid", "list_err_valid", "aload_done", "tload_done",
                     "yload_done", "store_done", "sweep_busy", "store_busy", "reduce_busy",
                     "tag_busy", "ring_tail_write", "abort_req", "lb_done", "lb_err_valid",
                     "spr_done", "groups_busy"):
            getattr(dut, name).value = 0
        for name in ("dma_idle", "dma_wr_idle", "stream_idle", "sched_idle", "scatter_idle",
                     "lb_idle", "spr_job_ready", "spr_idle"):
            getattr(dut, name).value = 1
        dut.tag_issue_done.value = 3
        dut.ring_tail.value = 0
        dut.rst_n.value = 1
        self.loop = cocotb.start_soon(self.run())

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("dfetch_req_valid", "list_req_valid", "aload_req_valid", "tload_req_valid",
                     "yload_req_valid", "store_req_valid", "run_valid", "err_set",
                     "irq_fence_set", "irq_abort_set", "spr_job_valid", "groups_start",
                     "groups_abort"):
            if int(getattr(dut, name).value):
                self.violations.append(f"{name} high in reset")

    async def abort(self):
        await FallingEdge(self.dut.clk)
        self.dut.abort_req.value = 1
        self.dut.ring_tail.value = 0
        self.abort_cycle = self.cycle
        await FallingEdge(self.dut.clk)
        self.dut.abort_req.value = 0
        self.run_number = 0

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def until(self, condition, limit=20000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what} at cycle {self.cycle}")

    def idle(self):
        dut = self.dut
        return (int(dut.status_busy.value) == 0 and int(dut.status_sweep.value) == 0
                and int(dut.status_abort_busy.value) == 0 and not self.runs and self.build is None
                and not self.spread_jobs)

    async def watch_abort(self):
        """The spread abort is a pulse in the cycle the abort is taken, before
        the abort busy flag rises, so it is sampled at the rising edge."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value == 1 and dut.spr_abort.value == 1:
                self.abort_seen = True
                self.spread_aborts.append(self.cycle)
                if dut.spr_job_valid.value == 1:
                    self.violations.append(f"spread job offered with the abort at {self.cycle}")

    # ---------------------------------------------------------------------
    # Per-cycle behaviour
    # ---------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.apply_drive()
            self.step()

    def apply_drive(self):
        dut = self.dut
        for name, value in self.drive.items():
            getattr(dut, name).value = value

    # Readies are driven in the cycle they answer, every other input one
    # cycle after the event that changes it.
    def chance(self, probability):
        return self.rng.random() < probability

    def delay(self):
        return self.rng.randint(*self.latency)

    def step(self):
        dut = self.dut
        now = self.cycle
        value = lambda name: int(getattr(dut, name).value)
        drain = value("drain")
        nxt = {}

        # Drain: every neighbour drops its work after a few cycles
        if drain and self.drain_seen is None:
            self.drain_seen = now
            self.drain_log.append(now)
        if not drain and self.drain_seen is not None:
            self.drain_seen = None
            self.drain_fall = now
        draining = self.drain_seen is not None and now - self.drain_seen >= 2
        if draining:
            self.fetch_jobs.clear()
            self.late_beat = None
            self.list_jobs.clear()
            self.load = None
            self.store = None
            self.scatter_store = False
            self.runs.clear()
            # Responses of reads already issued still report their errors
            self.pending_pulses = [p for p in self.pending_pulses if p[1] == "dma"]
            self.wr_outstanding = 0
            self.build = None

        # Pulses from the engine
        if value("sweep_start"):
            self.sweep_starts.append(now)
            self.sweep_until = now + SWEEP_CYCLES
        if value("reduce_collect"):
            self.collects.append(now)
            self.reduce_until = now + NUM_PIPES + 2
            if self.runs_active():
                self.violations.append(f"reduce_collect with a run in flight at {now}")
        if value("reduce_clear"):
            self.reduce_clears.append(now)
        if value("store_start"):
            self.store_starts.append(
                (now, int(dut.store_count.value), int(dut.store_clear.value)))
            self.scatter_store = True
        if value("groups_start"):
            clear = value("groups_clear")
            self.groups_starts.append((now, clear))
            self.outcome.groups.append(clear)
            if now < self.groups_until:
                self.violations.append(f"group read-out started while busy at {now}")
            if self.runs_active() or now - self.last_issue <= PIPE_LAT:
                self.violations.append(f"group read-out with a pair in flight at {now}")
            if self.scatter_store or now < self.reduce_until:
                self.violations.append(f"group read-out beside a store read-out at {now}")
            self.groups_until = now + self.groups_cycles
            self.groups_ends.append(self.groups_until)
        if value("groups_abort"):
            self.groups_aborts.append(now)
            if now < self.groups_until:
                self.violations.append(f"group sums cleared in a read-out at {now}")
        if value("err_set"):
            self.errors.append((now, value("err_cause"), int(dut.err_addr.value)))
        if value("err_clear"):
            self.err_clears.append(now)
        if value("irq_fence_set"):
            self.irq_fence.append(now)
        if value("irq_abort_set"):
            self.irq_abort.append(now)
        if value("irq_fence_set") and self.runs_active():
            self.violations.append(f"FENCE completed with a run in flight at {now}")

        # Descriptor fetch
        ready = int(self.chance(self.ready))
        getattr(dut, "dfetch_req_ready").value = ready
        if value("dfetch_req_valid") and ready and not drain:
            addr = int(dut.dfetch_req_addr.value)
            beats = int(dut.dfetch_req_beats.value)
            if addr % 64 or beats < 1 or beats > 16 or addr // 1024 != (addr + 64 * beats - 1) // 1024:
                self.violations.append(f"bad fetch job 0x{addr:x} x{beats}")
            failing = [k for k in range(beats) if addr + 64 * k in self.fail_fetch]
            self.fetch_jobs.append([addr, beats, now + self.delay(), failing[0] if failing else None])
        desc_valid = 0
        if self.late_beat and now >= self.late_beat[0] and not drain:
            nxt["desc_data"] = self.beat_data(self.late_beat[1])
            desc_valid = 1
            self.fetch_reads.append(self.late_beat[1])
            self.late_beat = None
        elif self.fetch_jobs and not drain:
            job = self.fetch_jobs[0]
            if now >= job[2] and self.chance(0.8):
                if job[3] == 0:
                    self.fetch_jobs.popleft()
                    self.pending_pulses.append((now + 1, "dma", (0, CLIENT_DESC, 0)))
                elif job[3] == 1:
                    # The last good beat is still on its way when the error shows
                    self.fetch_jobs.popleft()
                    self.pending_pulses.append((now + 1, "dma", (0, CLIENT_DESC, 0)))
                    self.late_beat = (now + 3, job[0])
                else:
                    nxt["desc_data"] = self.beat_data(job[0])
                    desc_valid = 1
                    self.fetch_reads.append(job[0])
                    job[0] += 64
                    job[1] -= 1
                    if job[3] is not None:
                        job[3] -= 1
                    if job[1] == 0:
                        self.fetch_jobs.popleft()
        nxt["desc_valid"] = desc_valid

        # List jobs
        ready = int(self.chance(self.ready))
        getattr(dut, "list_req_ready").value = ready
        if value("list_req_valid") and ready and not drain:
            addr = int(dut.list_req_addr.value)
            job = ListJob(addr, int(dut.list_req_beats.value), value("list_req_tag"), now,
                          now + self.list_latency.get(addr, self.delay() + 3))
            job.failed = job.addr in self.fail_list
            self.list_jobs.append(job)
            self.list_log.append(job)
            if job.failed:
                self.pending_pulses.append((job.data_at, "dma", (0, CLIENT_LIST, job.tag)))

        # Loads
        for op, client in LOAD_CLIENT.items():
            prefix = {CLIENT_ATOM: "aload", CLIENT_TABLE: "tload", CLIENT_TYPE: "yload"}[client]
            ready = int(self.chance(self.ready))
            getattr(dut, f"{prefix}_req_ready").value = ready
            if value(f"{prefix}_req_valid") and ready and not drain:
                if self.runs_active():
                    self.violations.append(f"{prefix} with a run in flight at {now}")
                addr = int(getattr(dut, f"{prefix}_req_addr").value)
                arg = {
                    "aload": lambda: int(dut.aload_req_count.value),
                    "tload": lambda: int(dut.tload_req_slot.value),
                    "yload": lambda: int(dut.yload_req_ntypes.value),
                }[prefix]()
                self.outcome.loads.append((op, addr, arg))
                self.load_starts.append((now, prefix))
                if prefix == "aload" and self.spread_jobs:
                    self.violations.append(f"LOAD_ATOMS with a spread held at {now}")
                done_at = now + self.rng.randint(*self.load_cycles)
                if addr in self.fail_load:
                    self.pending_pulses.append((done_at, "dma", (0, client, 0)))
                    self.load = ("failed", done_at)
                else:
                    self.load = (prefix, done_at)
        for prefix in ("aload", "tload", "yload"):
            nxt[f"{prefix}_done"] = 0
        if self.load and self.load[0] != "failed" and now >= self.load[1]:
            nxt[f"{self.load[0]}_done"] = 1
            self.load_dones.append((now + 1, self.load[0]))
            self.load = None

        # Store: responses arrive some time after the job
        ready = int(self.chance(self.ready))
        getattr(dut, "store_req_ready").value = ready
        if value("store_req_valid") and ready and not drain:
            if self.runs_active():
                self.violations.append(f"store with a run in flight at {now}")
            addr = int(dut.store_req_addr.value)
            beats = int(dut.store_req_beats.value)
            done_at = now + self.rng.randint(*self.load_cycles)
            self.outcome.stores.append((addr, beats))
            if addr in self.fail_store:
                self.pending_pulses.append((done_at, "dma", (1, CLIENT_STORE, 0)))
                self.store = ("failed", done_at)
            else:
                self.store = ("ok", done_at)
            self.wr_outstanding += 1
        nxt["store_done"] = 0
        if self.store and self.store[0] == "ok" and now >= self.store[1]:
            nxt["store_done"] = 1
            self.store_dones.append(now + 1)
            self.store = None
            self.wr_outstanding -= 1
            self.scatter_store = False

        # Streamer and scheduler
        self.step_runs(now, nxt, value, drain)

        # List builder and spread unit
        self.step_build(now, nxt, value)
        self.step_spread(now, nxt, value)

        # Error pulses due now
        nxt["dma_err_valid"] = 0
        nxt["list_err_valid"] = 0
        due = [p for p in self.pending_pulses if p[0] <= now]
        self.pending_pulses = [p for p in self.pending_pulses if p[0] > now]
        if due and self.chained:
            delay, kind, args = self.chained.pop(0)
            self.pending_pulses.append((now + delay, kind, args))
        for _, kind, args in due[:1]:
            if kind == "dma":
                nxt["dma_err_valid"] = 1
                nxt["dma_err_write"], nxt["dma_err_client"], nxt["dma_err_tag"] = args
            else:
                nxt["list_err_valid"] = 1
                nxt["list_err_cause"], nxt["list_err_tag"] = args
        self.pending_pulses.extend((now + 1, kind, args) for _, kind, args in due[1:])

        # Busy and idle levels
        sweep = now < self.sweep_until
        reduce_busy = now < self.reduce_until
        store_busy = self.scatter_store
        nxt["sweep_busy"] = int(sweep)
        nxt["reduce_busy"] = int(reduce_busy)
        nxt["store_busy"] = int(store_busy)
        nxt["groups_busy"] = int(now < self.groups_until)
        nxt["scatter_idle"] = int(not sweep and not store_busy and now - self.last_issue > PIPE_LAT)
        jobs = bool(self.fetch_jobs or self.list_jobs or self.load or self.store)
        nxt["dma_idle"] = int(not jobs)
        nxt["dma_wr_idle"] = int(self.wr_outstanding == 0)
        self.drive = nxt

    def step_build(self, now, nxt, value):
        dut = self.dut
        if value("lb_start"):
            fields = (int(dut.lb_list_addr.value), int(dut.lb_capacity.value),
                      int(dut.lb_cell_addr.value), int(dut.lb_excl_addr.value), value("lb_excl"))
            if self.build is not None:
                self.violations.append(f"build started while the builder is busy at {now}")
            if self.runs_active() or self.load or self.store or self.list_jobs:
                self.violations.append(f"build started with other work in flight at {now}")
            if self.spread_jobs:
                self.violations.append(f"build started with a spread held at {now}")
            plan = self.build_plans.get(fields[0], BuildPlan())
            self.outcome.builds.append(fields)
            self.build_log.append((now, fields))
            self.build = [plan, now + plan.cycles, False]
        nxt["lb_done"] = 0
        nxt["lb_err_valid"] = 0
        if self.build and now >= self.build[1] and not self.build[2]:
            plan = self.build[0]
            if plan.outcome == "done":
                nxt["lb_done"] = 1
                nxt["lb_nlists"] = plan.nlists
                nxt["lb_npairs"] = plan.npairs
                self.build = None
            elif plan.outcome == "stop":
                nxt["lb_err_valid"] = 1
                nxt["lb_err_cause"] = plan.cause
                self.build = None
            elif plan.outcome == "write error":
                # The write error response reaches the engine first, and the
                # builder reports AXI_WRITE once its other responses are back
                self.pending_pulses.append((now, "dma", (1, CLIENT_STORE, 0)))
                self.build[1] = now + 20
                self.build[0] = BuildPlan("stop", cause=CAUSE_AXI_WRITE)
            else:
                # A stop and a write error response in the same cycle
                self.pending_pulses.append((now, "dma", (1, CLIENT_STORE, 0)))
                nxt["lb_err_valid"] = 1
                nxt["lb_err_cause"] = plan.cause
                self.build = None
        nxt["lb_idle"] = int(self.build is None)

    def step_spread(self, now, nxt, value):
        """The spread unit: two jobs held, the first one sending. It ignores
        the drain, as an error never cuts a spread short. An abort drops the
        queued job and closes the one sending a few cycles later, once the
        hold is off, with no done pulse. Done and idle come in one cycle, so
        the engine must not count on idle trailing done."""
        dut = self.dut
        if self.abort_seen:
            self.abort_seen = False
            while len(self.spread_jobs) > 1:
                self.spread_jobs.pop()
            if self.spread_jobs:
                job = self.spread_jobs[0]
                job.aborted = True
                job.end = None
        if value("spr_job_valid") and self.spread_ready:
            job = SpreadJob(int(dut.spr_job_first.value), int(dut.spr_job_count.value),
                            int(dut.spr_job_grid.value), now)
            if self.load and self.load[0] == "aload":
                self.violations.append(f"spread taken during LOAD_ATOMS at {now}")
            if self.build is not None:
                self.violations.append(f"spread taken during BUILD_LIST at {now}")
            self.spread_jobs.append(job)
            self.spread_log.append(job)
            # A spread takes a list number in ring order, as a run does
            self.run_number += 1
            self.outcome.spreads.append((job.first, job.count, job.grid))
        elif value("spr_job_valid"):
            self.violations.append(f"spread job offered to a full unit at {now}")
        nxt["spr_done"] = 0
        if self.spread_jobs:
            job = self.spread_jobs[0]
            if job.end is None and not self.spread_hold:
                job.end = now + (3 if job.aborted else self.spread_cycles(job.count))
            if job.end is not None and now >= job.end:
                self.spread_jobs.popleft()
                if not job.aborted:
                    nxt["spr_done"] = 1
                    self.spread_dones.append(now + 1)
                else:
                    self.spread_closes.append(now + 1)
        self.spread_ready = int(len(self.spread_jobs) < 2)
        nxt["spr_job_ready"] = self.spread_ready
        nxt["spr_idle"] = int(not self.spread_jobs)

    def beat_data(self, beat_addr):
        data = 0
        for half in range(2):
            desc = self.memory.get(beat_addr + 32 * half)
            if desc is not None:
                data |= desc.word << (256 * half)
        return data

    def runs_active(self):
        return bool(self.runs) or any(self.tag_busy)

    def step_runs(self, now, nxt, value, drain):
        dut = self.dut
        ready = int(self.chance(self.ready))
        getattr(dut, "run_ready").value = ready
        # The scheduler ORs the drain into both busy flags, so both tags are
        # busy from the first drain cycle
        if drain:
            dut.tag_busy.value = 3
        if value("run_valid") and ready and not drain:
            tag = value("run_tag")
            nlists = int(dut.run_nlists.value)
            npairs = int(dut.run_npairs.value)
            if self.tag_busy[tag]:
                self.violations.append(f"run with tag {tag} started while the tag is busy")
            if len([r for r in self.runs if r.issue_end is None]) >= 2:
                self.violations.append(f"third run in flight at {now}")
            length = self.run_length(nlists, npairs) if self.run_length else max(1, npairs // 4)
            run = Run(tag, nlists, npairs, now, length)
            run.set = unpack_run_set(int(getattr(dut, f"run_set{tag}").value))
            run.tilt = unpack_tilt(int(getattr(dut, f"run_set{tag}").value))
            run.groups = int(getattr(dut, f"run_set{tag}").value) >> RUN_GROUPS_BIT & 1
            self.outcome.run_groups.append(run.groups)
            # List jobs count the runs and spreads since reset or abort, empty
            # lists too
            list_tag = self.run_number % LIST_TAGS
            self.run_number += 1
            if list_beats(nlists, npairs):
                if not self.list_jobs:
                    self.violations.append(f"run accepted with no list job issued at {now}")
                else:
                    run.list_job = self.list_jobs.popleft()
                    if run.list_job.beats != list_beats(nlists, npairs):
                        self.violations.append("list job length does not match its run")
                    if run.list_job.tag != list_tag:
                        self.violations.append(
                            f"list job tag {run.list_job.tag} for run {self.run_number - 1}, "
                            f"expected {list_tag}")
            key = run.list_job.addr if run.list_job else None
            if key in self.list_errors:
                run.fail_cause = self.list_errors[key]
            self.runs.append(run)
            self.run_log.append(run)
            self.outcome.runs.append((nlists, npairs, tag, run.set))
            self.tag_busy[tag] = 1
            self.tag_done[tag] = 0
            self.tag_release[tag] = None

        # One run issues at a time, in order, once its list has landed
        previous_end = None
        for run in self.runs:
            if run.issue_end is not None:
                previous_end = run.issue_end
                continue
            if run.issue_from is None:
                data_ok = run.list_job is None or (not run.list_job.failed and now >= run.list_job.data_at)
                if data_ok and (previous_end is None or now >= previous_end) and now > run.start:
                    run.issue_from = now
                else:
                    break
            if run.fail_cause:
                if run.fail_at is None:
                    run.fail_at = now + self.list_error_delay
                    self.pending_pulses.append((run.fail_at, "list", (run.fail_cause, run.tag)))
                break
            self.last_issue = now
            self.issue_cycles.append(now)
            if now - run.issue_from + 1 >= run.length:
                run.issue_end = now + 1
                self.tag_done[run.tag] = 1
                self.tag_release[run.tag] = now + TAG_HOLD
            break
        for tag in (0, 1):
            if self.tag_release[tag] is not None and now >= self.tag_release[tag]:
                self.tag_busy[tag] = 0
                self.tag_release[tag] = None
        while self.runs and self.runs[0].issue_end is not None and not self.tag_busy[self.runs[0].tag]:
            self.runs.popleft()

        # A drain ends both runs. Both tags stay busy through it and a while
        # after.
        if self.drain_seen is not None:
            self.tag_done = [1, 1]
            self.tag_busy = [1, 1]
            self.tag_release = [None, None]
        if self.drain_fall is not None and now == self.drain_fall:
            self.tag_release = [now + TAG_HOLD, now + TAG_HOLD]

        nxt["tag_busy"] = self.tag_busy[0] | (self.tag_busy[1] << 1)
        nxt["tag_issue_done"] = self.tag_done[0] | (self.tag_done[1] << 1)
        open_runs = [r for r in self.runs if r.issue_end is None]
        nxt["stream_idle"] = int(not open_runs)
        nxt["sched_idle"] = int(not open_runs and now - self.last_issue > TAG_HOLD)


# -----------------------------------------------------------------------------
# Expected behaviour from the specification
# -----------------------------------------------------------------------------
class Expect:
    """Executes a ring in order as the specification describes: checks with
    the reference model, then effects, stopping at the first error."""

    def __init__(self, harness):
        self.model = VmdModel(memory=None)
        self.harness = harness
        self.outcome = Outcome()
        self.error = None
        self.completed = 0
        self.since_fence = 0
        self.runs_started = 0
        self.irqs = 0
        self.built = None
        self.list_counts = (0, 0)

    def take_build(self, desc, addr, index):
        """BUILD_LIST once its decode checks passed. The grid and the loaded
        atoms are checked when it is taken, and the lowest cause code wins, so
        RANGE comes before NOT_LOADED. A build stopped there keeps the list
        held before it, and a build taken drops it."""
        h = self.harness
        grid = builder.Grid.from_registers(h.regs["grid_size"], h.regs["grid_ctrl"], h.regs["home_lo"],
                                           h.regs["home_hi"])
        if not grid.range_ok():
            return CAUSE_RANGE
        if not self.model.atoms_loaded:
            return CAUSE_NOT_LOADED
        capacity, list_addr, cell_addr, excl_addr, excl = builder.descriptor_fields(desc)
        self.outcome.builds.append((list_addr, capacity, cell_addr, excl_addr, int(excl)))
        self.built = None
        plan = h.build_plans.get(list_addr, BuildPlan())
        if plan.outcome == "done":
            self.built = (list_addr, plan.nlists, plan.npairs)
            self.list_counts = (plan.nlists, plan.npairs)
            return CAUSE_NONE
        return plan.cause if plan.outcome == "stop" else CAUSE_AXI_WRITE

    def execute(self, descriptors, start=0, stop=None):
        h = self.harness
        model = self.model
        model.regs["CLASS_MAP"] = h.regs["class_map"]
        model.regs["SPREAD_GRID"] = h.regs["spread_grid"]
        for index in range(start, stop if stop is not None else len(descriptors)):
            desc = descriptors[index]
            addr = h.base + 32 * index
            if (addr & ~63) in h.fail_fetch:
                self.error = (CAUSE_AXI_READ, addr, index)
                return
            op = desc.opcode
            built_run = op == image.OP_RUN_PAIRS and desc.flag(builder.BUILT_BIT)
            model.built = self.built
            cause = model.check(desc)
            if op == builder.OP_BUILD_LIST and cause not in (CAUSE_RESERVED, CAUSE_MISALIGNED):
                cause = self.take_build(desc, addr, index)
                if cause:
                    self.error = (cause, addr, index)
                    return
                self.since_fence += 1
                continue
            if cause:
                self.error = (cause, addr, index)
                return
            if built_run:
                # The run takes the held list and its counts
                list_addr, nlists, npairs = self.built
                desc = image.run_pairs(list_addr, nlists, npairs, energy=desc.energy, virial=desc.virial,
                                       groups=desc.groups)
            if op in LOAD_CLIENT:
                arg = {image.OP_LOAD_ATOMS: desc.count, image.OP_LOAD_TABLE: desc.arg,
                       image.OP_LOAD_TYPES: desc.arg}[op]
                self.outcome.loads.append((op, desc.address, arg))
                ok = desc.address not in h.fail_load
                if op == image.OP_LOAD_ATOMS:
                    model.atoms_loaded = ok
                    model.atom_count = desc.count
                elif op == image.OP_LOAD_TABLE:
                    model.slot_loaded[desc.arg] = ok
                else:
                    model.types_loaded = ok
                    model.ntypes = desc.arg
                if not ok:
                    self.error = (CAUSE_AXI_READ, addr, index)
                    return
            elif op == image.OP_RUN_PAIRS:
                self.runs_started += 1
                cutoff2 = h.regs["cutoff2"]
                expected_set = dict(
                    box_x=h.regs["box_x"], box_y=h.regs["box_y"], box_z=h.regs["box_z"],
                    cutoff2=cutoff2, floor=table_floor(cutoff2, h.regs["floor2"]),
                    class_map=h.regs["class_map"], energy=int(desc.energy),
                    virial=int(desc.virial), top=numeric.table_top(cutoff2), ntypes=model.ntypes)
                self.outcome.run_groups.append(int(desc.groups))
                self.outcome.runs.append((desc.count, desc.npairs, (self.runs_started - 1) % 2,
                                          expected_set))
                if desc.address in h.fail_list and list_beats(desc.count, desc.npairs):
                    self.error = (CAUSE_AXI_READ, addr, index)
                    return
                if desc.address in h.list_errors:
                    self.error = (h.list_errors[desc.address], addr, index)
                    return
            elif op == image.OP_STORE_FORCES:
                count = model.atom_count
                self.outcome.stores.append((desc.address, (count + 1) // 2 + 1))
                if desc.address in h.fail_store:
                    self.error = (CAUSE_AXI_WRITE, addr, index)
                    return
            elif op == image.OP_STORE_GROUPS:
                self.outcome.stores.append((desc.address, GROUP_BEATS))
                self.outcome.groups.append(int(desc.clear))
                if desc.address in h.fail_store:
                    self.error = (CAUSE_AXI_WRITE, addr, index)
                    return
            elif op == image.OP_SPREAD_CHARGES:
                # Handed over with the grid register as sampled at the take
                self.outcome.spreads.append((desc.first, desc.count,
                                             h.regs["spread_grid"] & SPREAD_GRID_MASK))
            else:
                self.completed += self.since_fence + 1
                self.since_fence = 0
                self.irqs += int(desc.irq)
                continue
            self.since_fence += 1

    def loaded_register(self):
        return self.model.loaded_register() & ~LOADED_LIST | (LOADED_LIST if self.built else 0)


def check_outcome(h, expect, tag_origin=0):
    got = h.outcome
    want = expect.outcome
    assert got.loads == want.loads, f"loads {got.loads} != {want.loads}"
    assert got.stores == want.stores, f"stores {got.stores} != {want.stores}"
    assert got.builds == want.builds, f"builds {got.builds} != {want.builds}"
    assert got.spreads == want.spreads, f"spreads {got.spreads} != {want.spreads}"
    assert got.groups == want.groups, f"group read-outs {got.groups} != {want.groups}"
    assert got.run_groups == want.run_groups, f"groups flags {got.run_groups} != {want.run_groups}"
    assert len(got.runs) == len(want.runs), f"{len(got.runs)} runs, expected {len(want.runs)}"
    for k, (run, expected) in enumerate(zip(got.runs, want.runs)):
        nlists, npairs, tag, run_set = run
        assert (nlists, npairs) == expected[:2], f"run {k}: {run[:2]} != {expected[:2]}"
        assert tag == (expected[2] + tag_origin) % 2, f"run {k}: tag {tag}"
        assert run_set == expected[3], f"run {k}: set {run_set} != {expected[3]}"
    assert not h.violations, "; ".join(h.violations[:5])


def dut_value(dut, name):
    return int(getattr(dut, name).value)


async def settle(h, limit=20000):
    # The busy flag follows a doorbell within a few cycles
    await h.cycles(4)
    await h.until(h.idle, limit=limit, what="idle")
    await h.cycles(2)


async def start(dut, seed=1, **kwargs):
    h = Harness(dut, seed=seed, **kwargs)
    await h.start()
    await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="reset sweep")
    return h


# -----------------------------------------------------------------------------
# Rings used by several tests
# -----------------------------------------------------------------------------
ATOMS = 0x4000_0000
TABLE = 0x4100_0000
TYPES = 0x4110_0000
LIST = 0x4200_0000
FORCES = 0x4300_0000
GROUPS = 0x4700_0000


def setup_ring(count=64, slots=(0, 1, 2, 3, 4, 5, 6), ntypes=4):
    ring = [image.load_atoms(ATOMS, count)]
    ring += [image.load_table(slot, TABLE + 0x2000 * slot) for slot in slots]
    ring.append(image.load_types(TYPES, ntypes))
    return ring


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_sweep(dut):
    """The clear sweep runs after reset and a doorbell in it waits for its end."""
    h = Harness(dut, seed=2)
    ring = [image.fence(irq=True), image.fence(irq=False)]
    await h.start()
    h.place_ring(ring)
    await h.cycles(3)
    assert dut_value(dut, "status_sweep") == 1, "SWEEP not set after reset"
    h.set_tail(2)
    await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep end")
    assert h.sweep_starts and h.sweep_starts[0] <= 3, f"sweep started at {h.sweep_starts}"
    assert len(h.sweep_starts) == 1
    assert not h.fetch_reads, "descriptors fetched during the sweep"
    sweep_end = h.sweep_starts[0] + SWEEP_CYCLES
    assert h.cycle >= sweep_end
    await settle(h)
    assert len(h.irq_fence) == 1 and h.irq_fence[0] > sweep_end
    assert dut_value(dut, "completed") == 2
    assert dut_value(dut, "ring_head") == 2
    assert h.fetch_reads == [RING_BASE], f"ring read as {h.fetch_reads}"


@cocotb.test()
async def test_step(dut):
    """A whole time step: loads, runs, store and fence, with their flags."""
    h = await start(dut, seed=3)
    ring = setup_ring() + [
        image.run_pairs(LIST, 10, 300),
        image.store_forces(FORCES, clear=True),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=16)
    h.set_regs(box_x=0x3000000, box_y=0x3100000, box_z=0x3200000, floor2=0x1234)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert dut_value(dut, "completed") == expect.completed == len(ring)
    assert dut_value(dut, "runs_started") == 1
    assert dut_value(dut, "loaded") == expect.loaded_register()
    assert dut_value(dut, "atom_count") == 64
    assert len(h.irq_fence) == 1
    assert h.store_starts[0][1:] == (64, 1)
    assert h.reduce_clears, "store with clear gave no reduce_clear"
    # The store collects after the run and clears after its responses
    assert h.collects[0] > h.run_log[0].issue_end
    assert h.reduce_clears[0] > h.store_starts[0][0]
    assert dut_value(dut, "ring_head") == len(ring)
    assert dut_value(dut, "status_busy") == 0


BAD_DESCRIPTORS = [
    ("opcode 0", image.descriptor(0x00)),
    ("opcode 0x0C", image.descriptor(0x0C)),
    ("address on a spread", image.descriptor(0x0A, address=0x1000, count=1)),
    ("misaligned address on a spread", image.spread_charges(0, 1, extra=0x20 << 64)),
    ("irq on a spread", image.spread_charges(0, 1, extra=1 << 8)),
    ("clear on a spread", image.spread_charges(0, 1, extra=1 << 9)),
    ("virial on a spread", image.spread_charges(0, 1, extra=1 << 11)),
    ("bit 12 on a spread", image.spread_charges(0, 1, extra=1 << 12)),
    ("arg on a spread", image.spread_charges(0, 1, extra=3 << 16)),
    ("bit 160 on a spread", image.spread_charges(0, 1, extra=1 << 160)),
    ("index on a spread", image.spread_charges(0, 1, extra=1 << 255)),
    ("opcode 0xFF", image.descriptor(0xFF)),
    ("reserved bit 12", image.descriptor(image.OP_FENCE, extra=1 << 12)),
    ("reserved bit 23", image.descriptor(image.OP_LOAD_ATOMS, count=10, address=ATOMS, extra=1 << 23)),
    ("reserved bit 200", image.descriptor(image.OP_RUN_PAIRS, address=LIST, count=1, npairs=2,
                                          extra=1 << 200)),
    ("irq on a store", image.descriptor(image.OP_STORE_FORCES, irq=True, address=FORCES)),
    ("clear on a run", image.descriptor(image.OP_RUN_PAIRS, clear=True, address=LIST, count=1)),
    ("energy on a fence", image.descriptor(image.OP_FENCE, energy=True)),
    ("count on a table", image.descriptor(image.OP_LOAD_TABLE, arg=1, count=5, address=TABLE)),
    ("arg on atoms", image.descriptor(image.OP_LOAD_ATOMS, arg=1, count=5, address=ATOMS)),
    ("address on a fence", image.descriptor(image.OP_FENCE, address=0x40)),
    ("npairs on a store", image.descriptor(image.OP_STORE_FORCES, npairs=1, address=FORCES)),
    ("misaligned atoms", image.load_atoms(ATOMS + 0x20, 10)),
    ("misaligned list", image.run_pairs(LIST + 2, 1, 2)),
    ("misaligned store", image.store_forces(FORCES + 1)),
    ("no atoms", image.load_atoms(ATOMS, 0)),
    ("too many atoms", image.load_atoms(ATOMS, MAX_ATOMS + 1)),
    ("slot 8", image.load_table(8, TABLE)),
    ("no types", image.load_types(TYPES, 0)),
    ("65 types", image.load_types(TYPES, 65)),
    ("misaligned group sums", image.store_groups(GROUPS + 0x20)),
    ("count on group sums", image.descriptor(0x0B, count=1, address=GROUPS)),
    ("npairs on group sums", image.descriptor(0x0B, npairs=4, address=GROUPS)),
    ("irq on group sums", image.store_groups(GROUPS, extra=1 << 8)),
    ("energy on group sums", image.store_groups(GROUPS, extra=1 << 10)),
    ("groups on group sums", image.store_groups(GROUPS, extra=1 << 13)),
    ("arg on group sums", image.store_groups(GROUPS, extra=1 << 16)),
    ("index on group sums", image.store_groups(GROUPS, extra=1 << 200)),
    ("reserved before misaligned on group sums", image.store_groups(GROUPS + 4, extra=1 << 14)),
    ("groups on a store", image.descriptor(image.OP_STORE_FORCES, address=FORCES, groups=True)),
    ("groups on a fence", image.descriptor(image.OP_FENCE, groups=True)),
    ("bit 14 on a run", image.descriptor(image.OP_RUN_PAIRS, address=LIST, count=1, npairs=2,
                                         extra=1 << 14)),
    ("bit 15 on a run", image.descriptor(image.OP_RUN_PAIRS, address=LIST, count=1, npairs=2,
                                         groups=True, extra=1 << 15)),
]


@cocotb.test()
async def test_decode_checks(dut):
    """Each bad descriptor stops the ring with its cause, after earlier work."""
    h = await start(dut, seed=4)
    for round_index, (name, bad) in enumerate(BAD_DESCRIPTORS):
        ring = [image.load_atoms(ATOMS, 32 + round_index), image.fence(irq=False), bad,
                image.fence(irq=True), image.load_types(TYPES, 3)]
        h.place_ring(ring, size=8)
        expect = Expect(h)
        expect.execute(ring)
        assert expect.error is not None, f"{name}: model finds no error"
        h.outcome = Outcome()
        errors_before = len(h.errors)
        h.set_tail(len(ring))
        await h.until(lambda: len(h.errors) > errors_before, what=f"error for {name}")
        await h.cycles(3)
        cause, addr, index = expect.error
        got = h.errors[-1]
        assert got[1:] == (cause, addr), f"{name}: error {got[1:]}, expected {(cause, addr)}"
        assert dut_value(dut, "ring_head") == index
        assert dut_value(dut, "status_stopped") == 1
        # The failing descriptor is still handed over
        assert dut_value(dut, "status_busy") == 1
        check_outcome(h, expect)
        # The ring stays stopped
        await h.cycles(50)
        assert len(h.errors) == errors_before + 1
        assert h.outcome.loads == expect.outcome.loads
        # Abort clears the stop and the error
        clears = len(h.err_clears)
        await h.abort()
        await settle(h)
        assert len(h.err_clears) == clears + 1
        assert dut_value(dut, "status_stopped") == 0
        assert dut_value(dut, "ring_head") == 0
        assert h.reduce_clears and h.reduce_clears[-1] > h.drain_log[-1]


@cocotb.test()
async def test_list_too_long(dut):
    """A list longer than one job can carry is out of range."""
    h = await start(dut, seed=5)
    ring = setup_ring() + [image.run_pairs(LIST, 0x1000_0000, 0xF000_0000)]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.errors, what="error")
    assert h.errors[0][1:] == (CAUSE_RANGE, RING_BASE + 32 * (len(ring) - 1))
    assert not h.list_log, "list job issued for an out-of-range run"


@cocotb.test()
async def test_not_loaded(dut):
    """RUN_PAIRS needs atoms, types and every slot of its class map."""
    cases = [
        ("no atoms", [image.load_types(TYPES, 2)] + [image.load_table(s, TABLE) for s in range(7)],
         image.run_pairs(LIST, 1, 4), None),
        ("no types", [image.load_atoms(ATOMS, 8)] + [image.load_table(s, TABLE) for s in range(7)],
         image.run_pairs(LIST, 1, 4), None),
        ("slot 6 missing", setup_ring(slots=(0, 1, 2, 3, 4, 5)), image.run_pairs(LIST, 1, 4), None),
        ("map needs slot 7", setup_ring(), image.run_pairs(LIST, 1, 4), 0x000071),
        ("store without atoms", [image.load_types(TYPES, 2)], image.store_forces(FORCES), None),
    ]
    h = await start(dut, seed=6)
    for name, prefix, bad, class_map in cases:
        h.set_regs(class_map=class_map if class_map is not None else 0x5F3015)
        ring = prefix + [bad, image.fence()]
        h.place_ring(ring, size=16)
        expect = Expect(h)
        expect.execute(ring)
        assert expect.error and expect.error[0] == CAUSE_NOT_LOADED, name
        h.outcome = Outcome()
        errors_before = len(h.errors)
        h.set_tail(len(ring))
        await h.until(lambda: len(h.errors) > errors_before, what=name)
        assert h.errors[-1][1:] == expect.error[:2], f"{name}: {h.errors[-1]}"
        assert dut_value(dut, "ring_head") == expect.error[2]
        check_outcome(h, expect)
        await h.abort()
        await settle(h)
        # The loaded flags survive the abort, so clear them with a fresh reset
        await h.reset()
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")
    h.set_regs(class_map=0x5F3015)


@cocotb.test()
async def test_dma_errors(dut):
    """AXI errors map to their descriptor: loads, list reads, stores, fetches."""
    h = await start(dut, seed=7)

    async def expect_error(ring, cause, index, tail=None):
        h.place_ring(ring, size=32)
        errors_before = len(h.errors)
        h.outcome = Outcome()
        h.set_tail(tail if tail is not None else len(ring))
        await h.until(lambda: len(h.errors) > errors_before, what=f"cause {cause}")
        assert h.errors[-1][1:] == (cause, RING_BASE + 32 * index), f"{h.errors[-1]}"
        assert dut_value(dut, "ring_head") == index
        await h.abort()
        await settle(h)

    # Atom load cut short: not loaded
    h.fail_load = {ATOMS + 0x100}
    await expect_error([image.load_atoms(ATOMS, 16), image.load_atoms(ATOMS + 0x100, 16),
                        image.fence()], CAUSE_AXI_READ, 1)
    assert dut_value(dut, "loaded") & 1 == 0, "atoms marked loaded after a failed load"
    h.fail_load = {TABLE + 0x40}
    await expect_error(setup_ring() + [image.load_table(3, TABLE + 0x40)], CAUSE_AXI_READ,
                       len(setup_ring()))
    assert dut_value(dut, "loaded") >> 11 & 1 == 0, "slot 3 marked loaded after a failed load"
    h.fail_load = set()

    # List read of the only run
    h.fail_list = {LIST + 0x400}
    ring = setup_ring() + [image.run_pairs(LIST + 0x400, 4, 100), image.fence()]
    await expect_error(ring, CAUSE_AXI_READ, len(ring) - 2)

    # List read of the second of two back-to-back runs: the first completes
    ring = setup_ring() + [image.run_pairs(LIST, 4, 200), image.run_pairs(LIST + 0x400, 4, 100),
                           image.fence()]
    await expect_error(ring, CAUSE_AXI_READ, len(ring) - 2)
    assert h.run_log[-2].issue_end is not None, "the first run was cut short"
    h.fail_list = set()

    # Store write error
    h.fail_store = {FORCES}
    ring = setup_ring() + [image.run_pairs(LIST, 4, 40), image.store_forces(FORCES), image.fence()]
    await expect_error(ring, CAUSE_AXI_WRITE, len(ring) - 2)
    h.fail_store = set()

    # Descriptor fetch: the ring is handed over in two parts, and the second
    # part fails at its first descriptor.
    ring = [image.fence(irq=False), image.fence(irq=False), image.fence(irq=True),
            image.fence(irq=False)]
    h.place_ring(ring, size=32)
    h.fail_fetch = {RING_BASE + 64}
    errors_before = len(h.errors)
    fences = len(h.irq_fence)
    h.set_tail(2)
    await h.until(lambda: dut_value(dut, "ring_head") == 2, what="first part")
    h.set_tail(4)
    await h.until(lambda: len(h.errors) > errors_before, what="fetch error")
    assert h.errors[-1][1:] == (CAUSE_AXI_READ, RING_BASE + 64)
    assert dut_value(dut, "ring_head") == 2
    assert len(h.irq_fence) == fences
    h.fail_fetch = set()
    await h.abort()
    await settle(h)


@cocotb.test()
async def test_list_read_error_runs_ahead(dut):
    """A failed list read of the third of three runs names the third, at any
    point from before its start to after it, while the first still issues."""
    # Fixed latency and readiness repeat the start cycle of the third run in
    # every pass, so that the sweep of latencies meets the start itself.
    h = await start(dut, seed=21, latency=(30, 30), ready=1.0)
    lengths = [400, 150, 100]
    h.run_length = lambda nlists, npairs: lengths[npairs - 100]
    runs = [image.run_pairs(LIST + 0x1000 * k, 2, 100 + k) for k in range(3)]
    ring = setup_ring() + runs + [image.fence(irq=True)]
    third = len(setup_ring()) + 2

    # Timing of the third list against the start of the third run, without errors
    h.place_ring(ring, size=32)
    h.set_tail(len(ring))
    await settle(h)
    job = next(j for j in h.list_log if j.addr == LIST + 0x2000)
    start_after = h.run_log[2].start - job.accepted
    assert h.run_log[0].issue_end > job.accepted, "third list read after the first run"
    await h.reset()
    await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")

    # Errors early, around the start of the third run and after it
    latencies = [20, 150, start_after // 2] + list(range(start_after - 6, start_after + 4))
    latencies += [start_after + 30, start_after + 120]
    h.fail_list = {LIST + 0x2000}
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error == (CAUSE_AXI_READ, RING_BASE + 32 * third, third)
    for latency in latencies:
        h.list_latency = {LIST + 0x2000: latency}
        h.place_ring(ring, size=32)
        errors_before = len(h.errors)
        first = len(h.run_log)
        h.set_tail(len(ring))
        await h.until(lambda: len(h.errors) > errors_before, what=f"error at latency {latency}")
        assert h.errors[-1][1:] == expect.error[:2], f"latency {latency}: error {h.errors[-1]}"
        assert dut_value(dut, "ring_head") == third
        started = h.run_log[first:]
        assert len(started) >= 2 and all(r.issue_end is not None for r in started[:2]), \
            f"latency {latency}: an earlier run was cut short"
        assert not h.irq_fence, "FENCE completed after a failed run"
        assert not h.violations, "; ".join(h.violations[:5])
        await h.abort()
        await settle(h)
        assert dut_value(dut, "status_stopped") == 0
    h.fail_list = set()
    h.list_latency = {}


@cocotb.test()
async def test_list_read_error_behind_head(dut):
    """A failed list read of the fourth of four runs, returned while the first
    two issue and the third waits at the queue head, names the fourth."""
    h = await start(dut, seed=22, latency=(30, 30), ready=1.0)
    lengths = [400, 300, 100, 100]
    h.run_length = lambda nlists, npairs: lengths[npairs - 100]
    runs = [image.run_pairs(LIST + 0x1000 * k, 2, 100 + k) for k in range(4)]
    ring = setup_ring() + runs + [image.fence(irq=True)]
    fourth = len(setup_ring()) + 3
    failing = LIST + 0x3000
    h.fail_list = {failing}
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error == (CAUSE_AXI_READ, RING_BASE + 32 * fourth, fourth)
    behind = 0
    for latency in (10, 20, 40):
        h.list_latency = {failing: latency}
        h.place_ring(ring, size=32)
        errors_before = len(h.errors)
        first = len(h.run_log)
        jobs_before = len(h.list_log)
        h.set_tail(len(ring))
        await h.until(lambda: len(h.errors) > errors_before, what=f"error at latency {latency}")
        assert h.errors[-1][1:] == expect.error[:2], f"latency {latency}: error {h.errors[-1]}"
        assert dut_value(dut, "ring_head") == fourth
        assert not h.irq_fence, "FENCE completed after a failed run"
        assert not h.violations, "; ".join(h.violations[:5])

        # The case needs the error back before the third run starts
        job = next(j for j in h.list_log[jobs_before:] if j.addr == failing)
        started = h.run_log[first:]
        if len(started) >= 3 and job.data_at < started[2].start:
            behind += 1
        await h.abort()
        await settle(h)
        assert dut_value(dut, "status_stopped") == 0
    h.fail_list = set()
    h.list_latency = {}
    assert behind, "no list error came back while the third run waited"


@cocotb.test()
async def test_list_errors(dut):
    """Streamer errors stop the ring at their run, also the second of two."""
    h = await start(dut, seed=8)
    for cause in (CAUSE_INDEX, CAUSE_LIST_FORMAT, CAUSE_LIST_COUNT):
        h.list_errors = {LIST + 0x800: cause}
        ring = setup_ring() + [image.run_pairs(LIST, 4, 120), image.run_pairs(LIST + 0x800, 4, 120),
                               image.store_forces(FORCES), image.fence()]
        h.place_ring(ring, size=16)
        expect = Expect(h)
        expect.execute(ring)
        h.set_tail(len(ring))
        await h.until(lambda: h.errors, what="list error")
        assert h.errors[0][1:] == expect.error[:2]
        assert dut_value(dut, "ring_head") == expect.error[2]
        assert not h.outcome.stores, "store ran after a failed run"
        assert h.drain_log, "no drain"
        assert dut_value(dut, "runs_started") == 2
        assert h.run_log[0].issue_end is not None, "the first run was cut short"
        await h.abort()
        await settle(h)
        await h.reset()
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")


@cocotb.test()
async def test_two_errors(dut):
    """With two failing runs the earlier one is reported, whichever comes first."""
    h = await start(dut, seed=9)
    ring = setup_ring() + [image.run_pairs(LIST, 4, 200), image.run_pairs(LIST + 0x800, 4, 100),
                           image.fence()]
    first_run = len(setup_ring())

    # The older run fails first and the younger one during the drain
    h.list_errors = {LIST: CAUSE_INDEX}
    h.chained = [(2, "dma", (0, CLIENT_LIST, 1))]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.errors, what="first case")
    assert h.errors[-1][1:] == (CAUSE_INDEX, RING_BASE + 32 * first_run), f"{h.errors[-1]}"
    assert dut_value(dut, "ring_head") == first_run
    await h.abort()
    await settle(h)
    await h.reset()
    await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")

    # The younger run fails first, and the older one later
    h.list_errors = {LIST: CAUSE_LIST_COUNT}
    h.list_error_delay = 300
    h.chained = []
    h.fail_list = {LIST + 0x800}
    h.run_length = lambda nlists, npairs: 400
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.errors, what="second case")
    assert h.errors[-1][1:] == (CAUSE_LIST_COUNT, RING_BASE + 32 * first_run), f"{h.errors[-1]}"
    assert dut_value(dut, "ring_head") == first_run


@cocotb.test()
async def test_fetch_error_odd(dut):
    """A failed fetch that starts inside a beat reports its first descriptor."""
    h = await start(dut, seed=10)
    ring = [image.fence(irq=False)] * 6
    h.place_ring(ring, size=8)
    h.set_tail(3)
    await h.until(lambda: dut_value(dut, "ring_head") == 3, what="first part")
    await settle(h)
    assert dut_value(dut, "completed") == 3
    h.fail_fetch = {RING_BASE + 64}
    h.set_tail(6)
    await h.until(lambda: h.errors, what="fetch error")
    assert h.errors[-1][1:] == (CAUSE_AXI_READ, RING_BASE + 32 * 3), f"{h.errors[-1]}"
    assert dut_value(dut, "ring_head") == 3
    assert dut_value(dut, "completed") == 3
    await h.abort()
    await settle(h)

    # The third beat of one read fails, and the beats before it arrive, the
    # second after the error
    h.fail_fetch = {RING_BASE + 128}
    ring = [image.fence(irq=False)] * 3 + [image.fence(irq=True)] + [image.fence(irq=False)] * 2
    h.place_ring(ring, size=8)
    errors_before = len(h.errors)
    h.set_tail(6)
    await h.until(lambda: len(h.errors) > errors_before, what="fetch error in a later beat")
    assert h.errors[-1][1:] == (CAUSE_AXI_READ, RING_BASE + 32 * 4), f"{h.errors[-1]}"
    assert dut_value(dut, "ring_head") == 4
    assert dut_value(dut, "completed") == 3 + 4
    assert len(h.irq_fence) == 1


@cocotb.test()
async def test_loaded_flags(dut):
    """LOADED and ATOM_COUNT follow the loads, and a failed load clears its bit."""
    h = await start(dut, seed=11)
    ring = setup_ring(count=77, slots=(0, 1, 2, 5), ntypes=12)
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    assert dut_value(dut, "loaded") == expect.loaded_register() == 0x000C2703
    assert dut_value(dut, "atom_count") == 77

    # A type table load that fails leaves no types and no type count
    h.fail_load = {TYPES + 0x1000}
    ring2 = ring + [image.load_types(TYPES + 0x1000, 20)]
    h.place_ring(ring2, size=16)
    expect.execute(ring2, start=len(ring))
    h.set_tail(len(ring2))
    await h.until(lambda: h.errors, what="load error")
    assert dut_value(dut, "loaded") == expect.loaded_register()
    assert (dut_value(dut, "loaded") >> 16) == 0, "type count shown without types"


@cocotb.test()
async def test_store_waits_for_runs(dut):
    """RUN A, STORE X, RUN B, STORE Y: B starts only after X has finished."""
    h = await start(dut, seed=12)
    h.run_length = lambda nlists, npairs: 150
    ring = setup_ring() + [
        image.run_pairs(LIST, 8, 600),
        image.store_forces(FORCES, clear=True),
        image.run_pairs(LIST + 0x1000, 8, 600),
        image.store_forces(FORCES + 0x10000, clear=True),
    ]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    run_a, run_b = h.run_log
    x_start, y_start = h.store_starts[0][0], h.store_starts[1][0]
    assert h.collects[0] >= run_a.issue_end + TAG_HOLD, "STORE X collected before RUN A drained"
    assert run_b.start > h.reduce_clears[0], "RUN B started before STORE X cleared"
    assert run_b.start > x_start
    assert h.collects[1] >= run_b.issue_end + TAG_HOLD
    assert y_start > run_b.issue_end
    assert len(h.reduce_clears) == 2


@cocotb.test()
async def test_back_to_back_runs(dut):
    """Short runs in a row: lists read ahead, tags alternate, small gaps."""
    h = await start(dut, seed=13, latency=(150, 200))
    h.run_length = lambda nlists, npairs: 30
    ring = setup_ring() + [image.run_pairs(LIST + 0x1000 * k, 2, 60 + k) for k in range(5)]
    ring.append(image.fence(irq=True))
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    runs = h.run_log
    assert [r.tag for r in runs] == [0, 1, 0, 1, 0]
    # Every list job went out before the first run finished issuing
    assert all(job.accepted < runs[0].issue_end for job in h.list_log[:3])
    # A later run starts soon after its tag is free
    for earlier, later in zip(runs, runs[2:]):
        free = earlier.issue_end + TAG_HOLD
        assert later.start - free <= 8, f"run started {later.start - free} cycles after its tag"
    # Idle stretch between the issues of consecutive runs
    gaps = [b.issue_from - a.issue_end for a, b in zip(runs, runs[1:])]
    assert max(gaps) <= 64, f"gaps between runs {gaps}"
    assert dut_value(dut, "runs_started") == 5
    assert dut_value(dut, "completed") == len(ring)


@cocotb.test()
async def test_run_registers(dut):
    """Each run samples the registers into its own set, with RUN_TOP and floor."""
    h = await start(dut, seed=14)
    h.run_length = lambda nlists, npairs: 400
    ring = setup_ring(ntypes=9)
    h.place_ring(ring + [image.run_pairs(LIST, 1, 10, energy=True, virial=False),
                         image.run_pairs(LIST + 0x400, 1, 10, energy=False, virial=True),
                         image.run_pairs(LIST + 0x800, 1, 10),
                         image.run_pairs(LIST + 0xC00, 1, 10)], size=16)
    h.set_tail(len(ring))
    await settle(h)
    settings = [
        dict(box_x=0x1000000, box_y=0x2000000, box_z=0x3000000, cutoff2=0x00A3D70A, floor2=0,
             class_map=0x5F3015),
        dict(box_x=0x1100000, box_y=0x2200000, box_z=0x3300000, cutoff2=0x2001, floor2=0x7FFF,
             class_map=0x153015),
        dict(box_x=7, box_y=8, box_z=9, cutoff2=0xFFFFFFFF, floor2=0x10, class_map=0x5F3015),
        dict(box_x=1, box_y=2, box_z=3, cutoff2=0x00A3D70A, floor2=0xFFFFFFFF, class_map=0x5F3015),
    ]
    expected = []
    for k, regs in enumerate(settings):
        h.set_regs(**regs)
        expected.append(dict(
            box_x=regs["box_x"], box_y=regs["box_y"], box_z=regs["box_z"], cutoff2=regs["cutoff2"],
            floor=table_floor(regs["cutoff2"], regs["floor2"]), class_map=regs["class_map"],
            energy=int(k != 1), virial=int(k != 0), top=numeric.table_top(regs["cutoff2"]), ntypes=9))
        await h.cycles(5)
        h.set_tail(len(ring) + k + 1)
        # Firmware waits for the start before it changes the registers again
        await h.until(lambda: dut_value(dut, "runs_started") == k + 1, what=f"run {k}")
    await settle(h)
    for k, run in enumerate(h.run_log):
        assert run.set == expected[k], f"run {k}: {run.set} != {expected[k]}"
    # The first run kept its values while the second was sampled
    assert h.run_log[0].tag != h.run_log[1].tag


@cocotb.test()
async def test_fence(dut):
    """FENCE counts the descriptors since the last one and waits for writes."""
    h = await start(dut, seed=15)
    ring = setup_ring() + [image.fence(irq=False), image.run_pairs(LIST, 1, 8),
                           image.store_forces(FORCES, clear=False), image.fence(irq=True),
                           image.fence(irq=True)]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert dut_value(dut, "completed") == expect.completed
    assert len(h.irq_fence) == expect.irqs == 2
    assert not h.reduce_clears, "store without clear cleared the totals"


@cocotb.test()
async def test_abort_with_doorbell(dut):
    """Abort in a run; a new ring written during the drain runs afterwards."""
    h = await start(dut, seed=16)
    h.run_length = lambda nlists, npairs: 3000
    ring = setup_ring() + [image.run_pairs(LIST, 64, 4000), image.store_forces(FORCES)]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.run_log and h.run_log[0].issue_from, what="run issuing")
    await h.cycles(20)
    await h.abort()
    await FallingEdge(dut.clk)
    assert dut_value(dut, "ring_head") == 0, "head not cleared at once"
    assert dut_value(dut, "status_abort_busy") == 1
    assert dut_value(dut, "drain") == 1

    # New ring during the drain
    new_base = 0x0000_0055_0000_0000
    second = [image.fence(irq=False), image.fence(irq=True)]
    for index, desc in enumerate(second):
        h.memory[new_base + 32 * index] = desc
    dut.ring_base.value = new_base
    dut.ring_size.value = 4
    h.base = new_base
    h.set_tail(2)
    # A second abort while the first runs is ignored
    await h.cycles(5)
    await h.abort()
    dut.ring_tail.value = 2
    await h.until(lambda: h.irq_abort, what="abort done")
    assert h.err_clears, "no err_clear at the end of the abort"
    assert len(h.sweep_starts) == 2, "no clear sweep after the abort"
    assert h.sweep_starts[1] > h.drain_log[-1]
    assert h.reduce_clears and h.reduce_clears[-1] >= h.sweep_starts[1] + SWEEP_CYCLES
    assert not h.outcome.stores, "store after abort"
    await settle(h)
    assert len(h.irq_fence) == 1, "new ring did not complete"
    assert h.irq_fence[0] > h.irq_abort[0]
    assert dut_value(dut, "ring_head") == 2
    assert new_base in h.fetch_reads
    # A second abort write during the abort is ignored: nothing more happens
    assert len(h.irq_abort) == 1


@cocotb.test()
async def test_abort_cuts_load(dut):
    """A load cut short by an abort is marked not loaded."""
    h = await start(dut, seed=17, load_cycles=(400, 500))
    ring = [image.load_atoms(ATOMS, 100), image.fence()]
    h.place_ring(ring, size=4)
    h.set_tail(2)
    await h.until(lambda: h.outcome.loads, what="load")
    await h.cycles(10)
    await h.abort()
    await settle(h)
    assert dut_value(dut, "loaded") & 1 == 0
    assert not h.irq_fence


# The second run of each ring: empty, so that it may start in the cycle
# after the first, and with a list read ahead
SECOND_RUNS = [image.run_pairs(LIST + 0x1000, 0, 0), image.run_pairs(LIST + 0x1000, 2, 60)]


async def at_run_request(h, runs_before, action):
    """Calls action in the first cycle in which the sequencer starts a run
    with runs_before runs started, so that what action raises meets the rise
    of run_valid at the next edge."""
    dut = h.dut
    seq = dut.u_desc_engine.u_seq
    while True:
        await FallingEdge(dut.clk)
        # The inputs of the cycle settle before the start is read
        await Timer(200, unit="ps")
        if int(seq.start_now.value) and dut_value(dut, "runs_started") == runs_before:
            action()
            return


async def check_request_withdrawn(h, tag, release=None):
    """The run request rises with the drain and falls in the next cycle,
    never handed over. release ends what started the drain."""
    dut = h.dut
    await FallingEdge(dut.clk)
    if release:
        release()
    assert dut_value(dut, "run_valid") == 1 and dut_value(dut, "drain") == 1, \
        "the drain did not start in the cycle of the run request"
    assert dut_value(dut, "run_tag") == tag
    await FallingEdge(dut.clk)
    assert dut_value(dut, "run_valid") == 0, "run request held in the drain"


async def check_next_ring(h):
    """A ring after the abort runs as the model says, and its FENCE counts
    every descriptor of it and none of the ring cut short."""
    dut = h.dut
    h.run_length = None
    ring = setup_ring() + [image.run_pairs(LIST + 0x2000, 3, 90), image.run_pairs(LIST + 0x3000, 0, 0),
                           image.run_pairs(LIST + 0x4000, 2, 50, virial=True),
                           image.store_forces(FORCES, clear=True), image.fence(irq=True)]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.outcome = Outcome()
    completed = dut_value(dut, "completed")
    runs_started = dut_value(dut, "runs_started")
    fences = len(h.irq_fence)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert dut_value(dut, "completed") == completed + expect.completed == completed + len(ring)
    assert dut_value(dut, "runs_started") == runs_started + expect.runs_started
    assert len(h.irq_fence) == fences + 1
    assert dut_value(dut, "ring_head") == len(ring)


@cocotb.test()
async def test_abort_at_run_request(dut):
    """CTRL.ABORT taken in the cycle in which the run after a started one is
    requested: the request falls with the drain, the run is never handed
    over, the abort completes and the next ring is exact."""
    h = await start(dut, seed=82)
    for second in SECOND_RUNS:
        h.run_length = lambda nlists, npairs: 2000
        ring = setup_ring() + [image.fence(irq=False), image.run_pairs(LIST, 4, 200), second,
                               image.store_forces(FORCES), image.fence(irq=True)]
        h.place_ring(ring, size=16)
        h.outcome = Outcome()
        completed = dut_value(dut, "completed")
        errors, aborts, clears = len(h.errors), len(h.irq_abort), len(h.err_clears)
        fences = len(h.irq_fence)
        h.set_tail(len(ring))

        def take_abort():
            dut.abort_req.value = 1
            dut.ring_tail.value = 0
            h.abort_cycle = h.cycle

        def release_abort():
            dut.abort_req.value = 0
            h.run_number = 0

        await at_run_request(h, 1, take_abort)
        await check_request_withdrawn(h, 1, release_abort)
        assert dut_value(dut, "status_abort_busy") == 1

        await h.until(lambda: len(h.irq_abort) > aborts, what="abort done")
        await settle(h)
        assert [run[:3] for run in h.outcome.runs] == [(4, 200, 0)], f"runs {h.outcome.runs}"
        assert dut_value(dut, "runs_started") == 1
        assert len(h.irq_abort) == aborts + 1 and len(h.err_clears) == clears + 1
        assert len(h.errors) == errors, "error reported for an abort"
        assert not h.outcome.stores and len(h.irq_fence) == fences
        # The loads and the first FENCE count, the run cut short does not
        assert dut_value(dut, "completed") == completed + len(setup_ring()) + 1
        assert dut_value(dut, "ring_head") == 0 and dut_value(dut, "status_stopped") == 0
        assert not h.violations, "; ".join(h.violations[:5])

        await check_next_ring(h)
        await h.reset()
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")


@cocotb.test()
async def test_error_at_run_request(dut):
    """An error of the run in flight, which drains at once, raised in the
    cycle in which the next run is requested, from the streamer and as a read
    error of the run's list: the request falls with the drain, the run is
    never handed over, the error names the first run and the next ring after
    the abort is exact."""
    h = await start(dut, seed=83)
    for second, source in zip(SECOND_RUNS, ("streamer", "dma")):
        h.run_length = lambda nlists, npairs: 2000
        ring = setup_ring() + [image.fence(irq=False), image.run_pairs(LIST, 4, 200), second,
                               image.store_forces(FORCES), image.fence(irq=True)]
        h.place_ring(ring, size=16)
        if source == "streamer":
            h.list_errors = {LIST: CAUSE_LIST_FORMAT}
        else:
            h.fail_list = {LIST}
            # The first run's list is still being read when it starts
            h.list_latency = {LIST: 3000}
        expect = Expect(h)
        expect.execute(ring)
        first = len(setup_ring()) + 1
        assert expect.error == (CAUSE_LIST_FORMAT if source == "streamer" else CAUSE_AXI_READ,
                                RING_BASE + 32 * first, first)
        # The test raises the error itself
        h.list_errors = {}
        h.fail_list = set()
        h.outcome = Outcome()
        completed = dut_value(dut, "completed")
        errors, fences = len(h.errors), len(h.irq_fence)
        h.set_tail(len(ring))

        def raise_error():
            if source == "streamer":
                dut.list_err_valid.value = 1
                dut.list_err_cause.value = CAUSE_LIST_FORMAT
                dut.list_err_tag.value = 0
            else:
                dut.dma_err_valid.value = 1
                dut.dma_err_write.value = 0
                dut.dma_err_client.value = CLIENT_LIST
                dut.dma_err_tag.value = h.run_log[-1].list_job.tag

        await at_run_request(h, 1, raise_error)
        await check_request_withdrawn(h, 1)

        await h.until(lambda: len(h.errors) > errors, what="error report")
        await h.cycles(3)
        assert h.errors[-1][1:] == expect.error[:2], f"error {h.errors[-1]}, expected {expect.error}"
        assert len(h.errors) == errors + 1
        assert dut_value(dut, "ring_head") == first
        assert dut_value(dut, "status_stopped") == 1 and dut_value(dut, "drain") == 0
        check_outcome(h, expect)
        assert dut_value(dut, "runs_started") == 1
        assert len(h.irq_fence) == fences
        assert dut_value(dut, "completed") == completed + len(setup_ring()) + 1

        h.list_latency = {}
        await h.abort()
        await settle(h)
        assert dut_value(dut, "status_stopped") == 0
        assert dut_value(dut, "completed") == completed + len(setup_ring()) + 1
        await check_next_ring(h)
        await h.reset()
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")


@cocotb.test()
async def test_odd_tail(dut):
    """Descriptors handed over one at a time are each taken once."""
    h = await start(dut, seed=18)
    ring = [image.fence(irq=bool(k % 2)) for k in range(7)]
    h.place_ring(ring, size=8)
    h.memory[RING_BASE + 32 * 7] = image.fence(irq=True)
    for tail in range(1, 8):
        h.set_tail(tail)
        await h.until(lambda: dut_value(dut, "ring_head") == tail, what=f"tail {tail}")
    await settle(h)
    assert dut_value(dut, "completed") == 7
    assert len(h.irq_fence) == 3
    # Wrap: the ring of 8 continues at index 0
    for index in range(4):
        h.memory[RING_BASE + 32 * index] = image.fence(irq=True)
    h.set_tail(3)
    await h.until(lambda: dut_value(dut, "ring_head") == 3, what="wrap")
    await settle(h)
    assert dut_value(dut, "completed") == 11
    assert len(h.irq_fence) == 7


@cocotb.test()
async def test_random_rings(dut):
    """Random valid steps under random latency and backpressure."""
    h = await start(dut, seed=200)
    for seed in range(4):
        rng = random.Random(100 + seed)
        h.rng = random.Random(200 + seed)
        h.latency = (2, rng.choice([30, 120, 200]))
        h.ready = rng.choice([0.3, 0.7, 1.0])
        h.run_length = lambda nlists, npairs, r=rng: r.randint(1, 80)
        ring = setup_ring()
        for _ in range(rng.randint(6, 14)):
            kind = rng.choice(["run", "run", "run", "store", "fence", "table"])
            if kind == "run":
                ring.append(image.run_pairs(LIST + 0x1000 * len(ring), rng.randint(0, 8),
                                            rng.randint(0, 200), energy=rng.random() < 0.5))
            elif kind == "store":
                ring.append(image.store_forces(FORCES, clear=rng.random() < 0.5))
            elif kind == "fence":
                ring.append(image.fence(irq=rng.random() < 0.5))
            else:
                ring.append(image.load_table(rng.randrange(7), TABLE))
        ring.append(image.fence(irq=True))
        h.place_ring(ring, size=32)
        expect = Expect(h)
        expect.execute(ring)
        tail = 0
        while tail < len(ring):
            tail = min(len(ring), tail + rng.randint(1, 6))
            h.set_tail(tail)
            await h.cycles(rng.randint(0, 300))
        await settle(h, limit=60000)
        check_outcome(h, expect)
        assert dut_value(dut, "completed") == expect.completed
        assert len(h.irq_fence) == expect.irqs
        assert dut_value(dut, "runs_started") == expect.runs_started
        # Every beat holding a descriptor is read once, or twice when its upper
        # half was not handed over at the first read
        for beat in set(h.fetch_reads):
            assert h.fetch_reads.count(beat) <= 2
        await h.reset()
        dut.ring_tail.value = 0
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")


@cocotb.test()
async def test_reset_in_run(dut):
    """Reset in the middle of a run: outputs quiet, sweep again, ring again."""
    h = await start(dut, seed=19)
    h.run_length = lambda nlists, npairs: 500
    ring = setup_ring() + [image.run_pairs(LIST, 8, 800), image.fence()]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.run_log, what="run")
    await h.cycles(30)
    await h.reset()
    assert not h.violations, h.violations
    await h.cycles(2)
    assert dut_value(dut, "status_sweep") == 1
    assert dut_value(dut, "loaded") == 0
    assert dut_value(dut, "completed") == 0
    assert dut_value(dut, "runs_started") == 0
    h.place_ring(ring, size=16)
    dut.ring_tail.value = 0
    await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")
    h.set_tail(len(ring))
    await settle(h)
    assert dut_value(dut, "completed") == len(ring)


# -----------------------------------------------------------------------------
# Off-diagonal box registers in the run sets
# -----------------------------------------------------------------------------
M32 = (1 << 32) - 1
REGISTER_NAMES = {
    "box_x": "BOX_X",
    "box_y": "BOX_Y",
    "box_z": "BOX_Z",
    "box_bx": "BOX_BX",
    "box_cx": "BOX_CX",
    "box_cy": "BOX_CY",
    "cutoff2": "CUTOFF2",
    "floor2": "FLOOR2",
    "class_map": "CLASS_MAP",
}


def box_settings(box, tilt, cutoff2=0x00A3D70A, floor2=0, class_map=0x5F3015):
    """Register values of one box; tilt is (bx, cx, cy), signed."""
    return dict(box_x=box[0], box_y=box[1], box_z=box[2], box_bx=tilt[0] & M32,
                box_cx=tilt[1] & M32, box_cy=tilt[2] & M32, cutoff2=cutoff2, floor2=floor2,
                class_map=class_map)


def write_run_registers(h, reference, settings):
    """Firmware's register writes, to the engine's inputs and to the model."""
    h.set_regs(**settings)
    for name, value in settings.items():
        reference.write(model.OFFSET[REGISTER_NAMES[name]], value)


def expected_sets(reference, desc):
    """Box, cutoff and off-diagonal fields that the model samples for desc."""
    regs = reference.run_registers(desc)
    fields = dict(box_x=regs.box[0], box_y=regs.box[1], box_z=regs.box[2], cutoff2=regs.cutoff2,
                  floor=numeric.table_floor(regs.cutoff2, regs.floor2),
                  class_map=regs.class_map, top=numeric.table_top(regs.cutoff2))
    tilt = dict(box_bx=regs.tilt[0] & M32, box_cx=regs.tilt[1] & M32, box_cy=regs.tilt[2] & M32)
    return fields, tilt


def check_sampled(h, expected):
    assert len(h.run_log) == len(expected), f"{len(h.run_log)} runs, expected {len(expected)}"
    for k, (run, (fields, tilt)) in enumerate(zip(h.run_log, expected)):
        sampled = {name: run.set[name] for name in fields}
        assert sampled == fields, f"run {k}: set {sampled} != {fields}"
        assert run.tilt == tilt, f"run {k}: off-diagonals {run.tilt} != {tilt}"


async def watch_run_sets(h, seen):
    """Checks every cycle that the set of each busy tag holds what its run
    sampled, and counts the cycles in which the registers held other values."""
    dut = h.dut
    while True:
        await FallingEdge(dut.clk)
        busy = 0
        for tag in (0, 1):
            runs = [run for run in h.run_log if run.tag == tag]
            if not runs or not h.tag_busy[tag]:
                continue
            busy += 1
            value = int(getattr(dut, f"run_set{tag}").value)
            if unpack_run_set(value) != runs[-1].set or unpack_tilt(value) != runs[-1].tilt:
                h.violations.append(f"run set {tag} changed at cycle {h.cycle} in its run")
            registers = {name: h.regs[name] for name in ("box_bx", "box_cx", "box_cy")}
            seen[f"rewritten {tag}"] += registers != runs[-1].tilt
        seen["both busy"] += busy == 2


@cocotb.test()
async def test_tilt_sampled(dut):
    """Back-to-back runs of different boxes each sample BOX_BX, BOX_CX and
    BOX_CY into their own set with the other run registers."""
    h = await start(dut, seed=23)
    h.run_length = lambda nlists, npairs: 300
    seen = Counter()
    cocotb.start_soon(watch_run_sets(h, seen))
    reference = model.VmdModel(memory=None)
    settings = [
        box_settings((0x3000000, 0x3100000, 0x3200000), (0x1800000, -0x1000000, 0x1880000)),
        box_settings((M32, M32, M32), (0x7FFFFFFF, -0x80000000, -0x7FFFFFFF), 0x2001, 0x7FFF,
                     0x153015),
        box_settings((7, 8, 9), (-1, 1, -0x7FFFFFFF), M32, 0x10),
        box_settings((0x2345678, 0x2345679, 0x234567A), (-0x11A2B3C, 0x11A2B3C, -0x11A2B3D)),
        box_settings((1, 2, 3), (0, 0, 0), 0x00A3D70A, M32),
        box_settings((0x5000001, 0x4000003, 0x3000005), (0x12345678, -0x12345679, 0x5A5A5A5A)),
    ]
    ring = setup_ring()
    runs = [image.run_pairs(LIST + 0x400 * k, 1, 10 + k) for k in range(len(settings))]
    h.place_ring(ring + runs, size=16)
    h.set_tail(len(ring))
    await settle(h)

    # Firmware writes a run's registers once the run before it has started
    expected = []
    for k, values in enumerate(settings):
        write_run_registers(h, reference, values)
        expected.append(expected_sets(reference, runs[k]))
        await h.cycles(5)
        h.set_tail(len(ring) + k + 1)
        await h.until(lambda: dut_value(dut, "runs_started") == k + 1, what=f"run {k}")
    await settle(h)
    check_sampled(h, expected)
    assert not h.violations, "; ".join(h.violations[:5])
    assert seen["both busy"] > 100, "runs of different boxes never overlapped"
    assert [run.tag for run in h.run_log] == [0, 1, 0, 1, 0, 1]


@cocotb.test()
async def test_tilt_kept_in_flight(dut):
    """Off-diagonals written after a run has started, and again while two
    runs are in flight, do not change the sets of those runs."""
    h = await start(dut, seed=24)
    h.run_length = lambda nlists, npairs: 600
    seen = Counter()
    cocotb.start_soon(watch_run_sets(h, seen))
    reference = model.VmdModel(memory=None)
    rng = random.Random(24)
    ring = setup_ring()
    runs = [image.run_pairs(LIST + 0x400 * k, 2, 30 + k) for k in range(3)]
    h.place_ring(ring + runs, size=16)
    h.set_tail(len(ring))
    await settle(h)

    def random_settings():
        box = [rng.randrange(1 << 24, 1 << 30) for _ in range(3)]
        tilt = [rng.randrange(-(1 << 31), 1 << 31) for _ in range(3)]
        return box_settings(box, tilt, rng.randrange(0x2001, M32), rng.getrandbits(32))

    expected = []
    for k in range(3):
        values = random_settings()
        write_run_registers(h, reference, values)
        expected.append(expected_sets(reference, runs[k]))
        await h.cycles(5)
        h.set_tail(len(ring) + k + 1)
        await h.until(lambda: dut_value(dut, "runs_started") == k + 1, what=f"run {k}")

        # Rewritten in the first run, then with both runs in flight
        if k < 2:
            await h.cycles(20)
            write_run_registers(h, reference, random_settings())
            await h.cycles(40)
            if k == 1:
                assert all(h.tag_busy), "the two runs are not both in flight"
            write_run_registers(h, reference, random_settings())
            await h.cycles(40)
    await settle(h)
    check_sampled(h, expected)
    assert not h.violations, "; ".join(h.violations[:5])
    assert seen["rewritten 0"] > 50 and seen["rewritten 1"] > 50, \
        "the registers never differed from a busy set"
    assert seen["both busy"] > 50


# -----------------------------------------------------------------------------
# List builds and runs of the built list
# -----------------------------------------------------------------------------
CELLS = 0x4400_0000
ROWS = 0x4500_0000
BUILT = 0x4600_0000


def build_list(address=BUILT, capacity=5000, cells=CELLS, rows=0, excl=False, extra=0):
    return builder.build_descriptor(address, capacity, cells, rows, excl, extra)


def run_built(energy=True, virial=True, extra=0):
    return builder.run_built_descriptor(energy, virial, extra)


def grid_settings(grid):
    regs = grid.registers()
    return dict(grid_size=regs["GRID_SIZE"], grid_ctrl=regs["GRID_CTRL"], home_lo=regs["HOME_LO"],
                home_hi=regs["HOME_HI"])


async def expect_stop(h, ring, what, size=32, abort=True, expect=None):
    """Runs a ring that the model says stops, and checks the stop. expect
    carries the state that earlier rings left, or a new one starts."""
    dut = h.dut
    h.place_ring(ring, size=size)
    expect = expect or Expect(h)
    expect.execute(ring)
    assert expect.error is not None, f"{what}: the model finds no error"
    h.outcome = Outcome()
    errors_before = len(h.errors)
    h.set_tail(len(ring))
    await h.until(lambda: len(h.errors) > errors_before, what=what)
    await h.cycles(3)
    cause, addr, index = expect.error
    assert h.errors[-1][1:] == (cause, addr), f"{what}: error {h.errors[-1][1:]}, expected {(cause, addr)}"
    assert dut_value(dut, "ring_head") == index, f"{what}: head"
    assert len(h.errors) == errors_before + 1
    check_outcome(h, expect)
    if abort:
        await h.abort()
        await settle(h)
    return expect


BUILD_BAD = [
    ("reserved bit 13", build_list(extra=1 << 13)),
    ("reserved bit 31", build_list(extra=1 << 31)),
    ("irq on a build", build_list(extra=1 << 8)),
    ("clear on a build", build_list(extra=1 << 9)),
    ("energy on a build", build_list(extra=1 << 10)),
    ("arg on a build", build_list(extra=5 << 16)),
    ("rows without excl", build_list(rows=ROWS)),
    ("misaligned rows without excl", build_list(rows=0x4)),
    ("misaligned list", build_list(address=BUILT + 0x20)),
    ("misaligned cells", build_list(cells=CELLS + 0x1)),
    ("misaligned cells high", build_list(cells=CELLS + 0x2_0000_0000 + 0x10)),
    ("misaligned rows", build_list(rows=ROWS + 0x8, excl=True)),
    ("reserved before misaligned", build_list(address=BUILT + 0x20, extra=1 << 14)),
    ("built with a count", run_built(extra=1 << 32)),
    ("built with an address", run_built(extra=BUILT << 64)),
    ("built with npairs", run_built(extra=7 << 128)),
    ("built flag on a fence", image.Descriptor(image.fence().word | 1 << 12)),
    ("built flag on a store", image.Descriptor(image.store_forces(FORCES).word | 1 << 12)),
    ("cells high on a run", image.Descriptor(image.run_pairs(LIST, 1, 2).word | 1 << 170)),
]


@cocotb.test()
async def test_build_decode(dut):
    """BUILD_LIST and a run of the built list stop at decode with their cause,
    after earlier work, and start nothing."""
    h = await start(dut, seed=31)
    for round_index, (name, bad) in enumerate(BUILD_BAD):
        ring = [image.load_atoms(ATOMS, 40 + round_index), image.fence(irq=False), bad, image.fence(irq=True)]
        await expect_stop(h, ring, name, size=8)
        assert not h.build_log, f"{name}: a build started"
        assert not h.irq_fence, f"{name}: the fence after the stop completed"


# Grids and whether the RANGE check passes them, from the limits of the
# specification and their boundaries
RANGE_CASES = [
    ("smallest open grid", builder.Grid(1, 1, 1, 1, (False, False, False)), True),
    ("reset values", None, True),
    ("nx 0", builder.Grid(0, 4, 4, 1, (False, False, False)), False),
    ("ny 0", builder.Grid(4, 0, 4, 1, (False, False, False)), False),
    ("nz 0", builder.Grid(4, 4, 0, 1, (False, False, False)), False),
    ("nx 64", builder.Grid(64, 8, 8, 1, (True, True, True), (0, 0, 0), (63, 7, 7)), True),
    ("nx 65", builder.Grid(65, 2, 2, 1, (False, False, False)), False),
    ("ny 65", builder.Grid(2, 65, 2, 1, (False, False, False)), False),
    ("nz 127", builder.Grid(2, 2, 127, 1, (False, False, False)), False),
    ("4,096 cells", builder.Grid(64, 64, 1, 1, (True, True, False), (0, 0, 0), (63, 63, 0)), True),
    ("4,100 cells", builder.Grid(41, 10, 10, 1, (False, False, False)), False),
    ("64 cubed", builder.Grid(64, 64, 64, 2, (True, True, True)), False),
    ("reach 0", builder.Grid(8, 8, 8, 0, (True, True, True)), False),
    ("reach 2", builder.Grid(8, 8, 8, 2, (True, True, True), (0, 0, 0), (7, 7, 7)), True),
    ("reach 3", builder.Grid(8, 8, 8, 3, (True, True, True)), False),
    ("periodic x 3 cells reach 1", builder.Grid(3, 1, 1, 1, (True, False, False)), True),
    ("periodic x 2 cells reach 1", builder.Grid(2, 1, 1, 1, (True, False, False)), False),
    ("periodic y 5 cells reach 2", builder.Grid(1, 5, 1, 2, (False, True, False)), True),
    ("periodic y 4 cells reach 2", builder.Grid(1, 4, 1, 2, (False, True, False)), False),
    ("periodic z 2 cells reach 1", builder.Grid(4, 4, 2, 1, (False, False, True)), False),
    ("open z 2 cells reach 2", builder.Grid(4, 4, 2, 2, (False, False, False)), True),
    ("home hi x last cell", builder.Grid(6, 6, 6, 1, (True, True, True), (0, 0, 0), (5, 2, 2)), True),
    ("home hi x past", builder.Grid(6, 6, 6, 1, (True, True, True), (0, 0, 0), (6, 2, 2)), False),
    ("home hi y past", builder.Grid(6, 6, 6, 1, (True, True, True), (0, 0, 0), (2, 6, 2)), False),
    ("home hi z past", builder.Grid(6, 6, 6, 1, (True, True, True), (0, 0, 0), (2, 2, 63)), False),
    ("home lo x past", builder.Grid(6, 6, 6, 1, (True, True, True), (6, 0, 0), (5, 5, 5)), False),
    ("home lo z past", builder.Grid(6, 6, 6, 1, (True, True, True), (0, 0, 6), (5, 5, 5)), False),
    ("empty window", builder.Grid(6, 6, 6, 1, (True, True, True), (5, 0, 0), (2, 5, 5)), True),
]


@cocotb.test()
async def test_build_range(dut):
    """The grid registers are checked when BUILD_LIST is taken: each limit at
    its boundary, and a build stopped by the check keeps the list held."""
    h = await start(dut, seed=32)
    h.build_plans = {BUILT: BuildPlan(nlists=7, npairs=300, cycles=30)}
    good = builder.Grid(4, 4, 4, 1, (True, True, True), (0, 0, 0), (3, 3, 3))
    h.set_regs(**grid_settings(good))
    ring = [image.load_atoms(ATOMS, 64), build_list(), image.fence(irq=False)]
    h.place_ring(ring, size=8)
    h.set_tail(len(ring))
    await settle(h)
    assert dut_value(dut, "loaded") & LOADED_LIST
    held = (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs"))
    assert held == (7, 300)
    await h.abort()
    await settle(h)

    second = BUILT + 0x10000
    h.build_plans[second] = BuildPlan(nlists=2, npairs=20, cycles=20)
    for name, grid, passes in RANGE_CASES:
        if grid is None:
            h.set_regs(grid_size=GRID_SIZE_RESET, grid_ctrl=GRID_CTRL_RESET, home_lo=0, home_hi=0)
        else:
            h.set_regs(**grid_settings(grid))
        ring = [image.load_atoms(ATOMS, 64), image.fence(irq=False), build_list(address=second),
                image.fence(irq=True)]
        if passes:
            h.place_ring(ring, size=8)
            expect = Expect(h)
            expect.execute(ring)
            assert expect.error is None, f"{name}: the model refuses the grid"
            h.outcome = Outcome()
            errors_before = len(h.errors)
            h.set_tail(len(ring))
            await settle(h)
            check_outcome(h, expect)
            assert len(h.errors) == errors_before, f"{name}: error {h.errors[-1]}"
            assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (2, 20)
            assert dut_value(dut, "loaded") & LOADED_LIST
            await h.abort()
            await settle(h)
        else:
            builds = len(h.build_log)
            loaded = dut_value(dut, "loaded") & LOADED_LIST
            counts = (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs"))
            expect = await expect_stop(h, ring, name, size=8, abort=False)
            assert expect.error[0] == CAUSE_RANGE, f"{name}: the model gives {expect.error}"
            assert len(h.build_log) == builds, f"{name}: the builder started"
            assert dut_value(dut, "loaded") & LOADED_LIST == loaded, f"{name}: built list changed"
            assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == counts
            await h.abort()
            await settle(h)


@cocotb.test()
async def test_build_not_loaded(dut):
    """BUILD_LIST needs the atoms, and a bad grid ranks before missing atoms."""
    h = await start(dut, seed=33)
    ring = [image.load_types(TYPES, 3), build_list(), image.fence()]
    await expect_stop(h, ring, "build without atoms")
    assert h.errors[-1][1] == CAUSE_NOT_LOADED
    assert not h.build_log

    h.set_regs(**grid_settings(builder.Grid(2, 2, 2, 1, (True, False, False))))
    await expect_stop(h, ring, "bad grid without atoms")
    assert h.errors[-1][1] == CAUSE_RANGE
    h.set_regs(grid_size=GRID_SIZE_RESET, grid_ctrl=GRID_CTRL_RESET, home_lo=0, home_hi=0)

    # Atoms cut short by an error and an abort are not loaded
    h.fail_load = {ATOMS + 0x4000}
    await expect_stop(h, [image.load_atoms(ATOMS + 0x4000, 30)], "failed atom load")
    h.fail_load = set()
    await expect_stop(h, [build_list()], "build after a failed load")
    assert h.errors[-1][1] == CAUSE_NOT_LOADED


@cocotb.test()
async def test_build_step(dut):
    """A build waits for every earlier descriptor, every later one waits for
    it, and a run of the built list reads it with its counts."""
    h = await start(dut, seed=34)
    h.run_length = lambda nlists, npairs: 200
    h.build_plans = {BUILT: BuildPlan(nlists=12, npairs=1000, cycles=150)}
    grid = builder.Grid(5, 5, 5, 2, (True, True, True), (0, 0, 0), (4, 4, 4))
    h.set_regs(**grid_settings(grid))
    ring = setup_ring() + [
        image.run_pairs(LIST, 8, 300),
        image.store_forces(FORCES, clear=True),
        build_list(capacity=0x1234_5678, rows=ROWS + 0x1_0000_0000, excl=True,
                   cells=CELLS + 0xAB_0000_0040),
        run_built(energy=True, virial=False),
        run_built(energy=False, virial=True),
        image.load_table(3, TABLE),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error is None
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert h.outcome.builds == [(BUILT, 0x1234_5678, CELLS + 0xAB_0000_0040, ROWS + 0x1_0000_0000, 1)]

    # Order: after the store's responses, before the later runs and the load
    start_at = h.build_log[0][0]
    first_run, built_a, built_b = h.run_log
    assert start_at > first_run.issue_end + TAG_HOLD
    assert start_at > h.store_starts[0][0] and start_at > h.reduce_clears[0]
    done_at = start_at + 150
    assert built_a.start > done_at and built_b.start > done_at
    load_job = [job for job in h.list_log if job.addr == BUILT]
    assert len(load_job) == 2 and all(job.accepted > done_at for job in load_job), "built list read early"
    assert all(job.beats == list_beats(12, 1000) for job in load_job)
    assert (built_a.nlists, built_a.npairs) == (12, 1000)

    # Results
    assert dut_value(dut, "loaded") == expect.loaded_register()
    assert dut_value(dut, "loaded") & LOADED_LIST
    assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (12, 1000)
    assert dut_value(dut, "completed") == expect.completed == len(ring)
    assert dut_value(dut, "runs_started") == 3
    assert len(h.irq_fence) == 1


@cocotb.test()
async def test_build_empty(dut):
    """An empty window builds no list, and a run of it reads nothing."""
    h = await start(dut, seed=35)
    h.build_plans = {BUILT: BuildPlan(nlists=0, npairs=0, cycles=10)}
    h.set_regs(**grid_settings(builder.Grid(3, 3, 3, 1, (True, True, True), (2, 0, 0), (1, 2, 2))))
    ring = setup_ring() + [build_list(capacity=0), run_built(), image.fence(irq=True)]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert not [job for job in h.list_log if job.addr == BUILT]
    assert dut_value(dut, "loaded") & LOADED_LIST
    assert dut_value(dut, "completed") == len(ring)


@cocotb.test()
async def test_run_built_without_list(dut):
    """A run of the built list with none held stops with NOT_LOADED, after
    reset, after a failed build and after an aborted one."""
    h = await start(dut, seed=36)
    ring = setup_ring() + [run_built(), image.fence()]
    await expect_stop(h, ring, "no build since reset")
    assert h.errors[-1][1] == CAUSE_NOT_LOADED
    assert not h.list_log and not h.run_log

    h.build_plans = {BUILT: BuildPlan("stop", cause=CAUSE_LIST_FULL, cycles=60)}
    expect = await expect_stop(h, setup_ring() + [build_list(), run_built()], "failed build")
    assert h.errors[-1][1] == CAUSE_LIST_FULL
    expect.error = None
    expect.outcome = Outcome()
    await expect_stop(h, [run_built()], "run after a failed build", expect=expect)
    assert h.errors[-1][1] == CAUSE_NOT_LOADED

    # A good build, then a build cut by an abort: no list is held after it
    h.build_plans = {BUILT: BuildPlan(nlists=3, npairs=30, cycles=20),
                     BUILT + 0x1000: BuildPlan(nlists=4, npairs=40, cycles=3000)}
    h.place_ring([build_list(), build_list(address=BUILT + 0x1000)], size=8)
    builds = len(h.build_log)
    h.set_tail(2)
    await h.until(lambda: len(h.build_log) == builds + 2, what="second build")
    assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (3, 30)
    await h.cycles(20)
    assert dut_value(dut, "loaded") & LOADED_LIST == 0, "list held while a build runs"
    await h.abort()
    await FallingEdge(dut.clk)
    assert dut_value(dut, "lb_drain") == 1
    await settle(h)
    assert dut_value(dut, "loaded") & LOADED_LIST == 0
    assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (3, 30)
    expect = Expect(h)
    expect.execute(setup_ring())
    expect.outcome = Outcome()
    await expect_stop(h, [run_built()], "run after an aborted build", expect=expect)
    assert h.errors[-1][1] == CAUSE_NOT_LOADED


@cocotb.test()
async def test_build_errors(dut):
    """Builder stops name the build with their cause, a write error stops it at
    once as AXI_WRITE, and a stop and a write error together give AXI_WRITE."""
    h = await start(dut, seed=37)
    cases = [
        ("list full", BuildPlan("stop", cause=CAUSE_LIST_FULL, cycles=80), CAUSE_LIST_FULL),
        ("index", BuildPlan("stop", cause=CAUSE_INDEX, cycles=5), CAUSE_INDEX),
        ("list format", BuildPlan("stop", cause=CAUSE_LIST_FORMAT, cycles=40), CAUSE_LIST_FORMAT),
        ("read error", BuildPlan("stop", cause=CAUSE_AXI_READ, cycles=200), CAUSE_AXI_READ),
        ("write error", BuildPlan("write error", cycles=100), CAUSE_AXI_WRITE),
        ("stop with a write error", BuildPlan("both", cause=CAUSE_LIST_FULL, cycles=60), CAUSE_AXI_WRITE),
    ]
    for name, plan, cause in cases:
        h.build_plans = {BUILT: BuildPlan(nlists=5, npairs=50, cycles=10), BUILT + 0x2000: plan}
        ring = setup_ring() + [build_list(), run_built(), build_list(address=BUILT + 0x2000),
                               run_built(), image.fence(irq=True)]
        h.place_ring(ring, size=16)
        expect = Expect(h)
        expect.execute(ring)
        assert expect.error and expect.error[0] == cause, f"{name}: model {expect.error}"
        h.outcome = Outcome()
        errors_before = len(h.errors)
        drains = len(h.drain_log)
        h.set_tail(len(ring))
        await h.until(lambda: len(h.errors) > errors_before, what=name)
        await h.cycles(3)
        assert h.errors[-1][1:] == expect.error[:2], f"{name}: {h.errors[-1]}"
        assert dut_value(dut, "ring_head") == expect.error[2]
        check_outcome(h, expect)
        assert len(h.run_log) >= 1 and len(h.build_log) == 2
        if plan.outcome != "stop":
            # Stopped at the write error, not at the builder's report
            assert h.drain_log[drains] <= h.build_log[1][0] + plan.cycles + 4, f"{name}: late drain"
        assert dut_value(dut, "loaded") & LOADED_LIST == 0
        assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (5, 50)
        assert not h.irq_fence
        await h.abort()
        await settle(h)
        await h.reset()
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")


@cocotb.test()
async def test_built_list_kept(dut):
    """The built list stays through LOAD_ATOMS, the error stop of another
    descriptor and an abort, and reset clears it."""
    h = await start(dut, seed=38)
    h.build_plans = {BUILT: BuildPlan(nlists=9, npairs=500, cycles=25)}
    h.run_length = lambda nlists, npairs: 60
    ring = setup_ring() + [build_list(), image.load_atoms(ATOMS + 0x8000, 50), run_built(),
                           image.fence()]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert dut_value(dut, "loaded") & LOADED_LIST
    await h.abort()
    await settle(h)
    assert dut_value(dut, "loaded") & LOADED_LIST, "built list lost in an abort at idle"

    # Error stop of a later store, then an abort
    h.fail_store = {FORCES}
    expect.outcome = Outcome()
    await expect_stop(h, [image.store_forces(FORCES), run_built()], "store write error", expect=expect)
    assert h.errors[-1][1] == CAUSE_AXI_WRITE
    h.fail_store = set()
    assert dut_value(dut, "loaded") & LOADED_LIST, "built list lost in an error stop"

    # Abort in a run of the built list
    h.run_length = lambda nlists, npairs: 3000
    h.place_ring([run_built(), image.fence()], size=8)
    h.set_tail(2)
    await h.until(lambda: h.run_log and h.run_log[-1].issue_from, what="built run issuing")
    await h.abort()
    await settle(h)
    assert dut_value(dut, "loaded") & LOADED_LIST, "built list lost in an abort"
    assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (9, 500)

    # The list still runs
    h.run_length = lambda nlists, npairs: 60
    h.place_ring([run_built(), image.fence()], size=8)
    runs = len(h.run_log)
    h.set_tail(2)
    await settle(h)
    assert (h.run_log[runs].nlists, h.run_log[runs].npairs) == (9, 500)
    assert h.list_log[-1].addr == BUILT

    await h.reset()
    await h.cycles(2)
    assert dut_value(dut, "loaded") == 0
    assert (dut_value(dut, "list_nlists"), dut_value(dut, "list_npairs")) == (0, 0)


# -----------------------------------------------------------------------------
# Charge spreading
# -----------------------------------------------------------------------------
def spread_grid(kx, ky, kz):
    return kx | ky << 10 | kz << 20


def spread(first, count):
    return image.spread_charges(first, count)


# Ranges and grids against 100 atoms, with whether the checks pass them
SPREAD_CASES = [
    ("one atom", 0, 1, None, True),
    ("last atom", 99, 1, None, True),
    ("every atom", 0, 100, None, True),
    ("range up to the last atom", 40, 60, None, True),
    ("count 0", 0, 0, None, False),
    ("first at ATOM_COUNT", 100, 1, None, False),
    ("one atom past the end", 40, 61, None, False),
    ("first + count past 2^32", (1 << 32) - 16, 32, None, False),
    ("count past 2^32 - first", 1, (1 << 32) - 1, None, False),
    ("first 2^32 - 1", (1 << 32) - 1, 1, None, False),
    ("grid at 8", 0, 5, spread_grid(8, 8, 8), True),
    ("grid at 512", 0, 5, spread_grid(512, 512, 512), True),
    ("grid not a multiple of 4", 3, 7, spread_grid(9, 37, 511), True),
    ("Kx 7", 0, 5, spread_grid(7, 32, 32), False),
    ("Ky 513", 0, 5, spread_grid(32, 513, 32), False),
    ("Kz 0", 0, 5, spread_grid(32, 32, 0), False),
    ("Kz 1023", 0, 5, spread_grid(32, 32, 1023), False),
    ("bad grid and bad range", 100, 1, spread_grid(8, 600, 8), False),
]


@cocotb.test()
async def test_spread_checks(dut):
    """SPREAD_CHARGES range and grid checks at their limits. A spread that
    passes is handed over with its range and the sampled grid, and one that
    is refused hands over nothing."""
    h = await start(dut, seed=41)
    for name, first, count, grid, passes in SPREAD_CASES:
        h.set_regs(spread_grid=SPREAD_GRID_RESET if grid is None else grid)
        ring = [image.load_atoms(ATOMS, 100), image.fence(irq=False), spread(first, count),
                image.fence(irq=True)]
        if passes:
            h.place_ring(ring, size=8)
            expect = Expect(h)
            expect.execute(ring)
            assert expect.error is None, f"{name}: the model refuses it"
            h.outcome = Outcome()
            errors_before = len(h.errors)
            h.set_tail(len(ring))
            await settle(h)
            check_outcome(h, expect)
            assert len(h.errors) == errors_before, f"{name}: error {h.errors[-1]}"
            assert len(h.outcome.spreads) == 1
        else:
            expect = await expect_stop(h, ring, name, size=8, abort=False)
            assert expect.error[0] == CAUSE_RANGE, f"{name}: the model gives {expect.error}"
            assert not h.outcome.spreads, f"{name}: handed over"
            assert not h.irq_fence or h.irq_fence[-1] < h.errors[-1][0]
        await h.abort()
        await settle(h)
    h.set_regs(spread_grid=SPREAD_GRID_RESET)


@cocotb.test()
async def test_spread_not_loaded(dut):
    """A spread needs the atoms, and RANGE ranks before NOT_LOADED. ATOM_COUNT
    takes the count of a load that then fails, so both can be told apart."""
    h = await start(dut, seed=42)
    h.fail_load = {ATOMS + 0x4000}
    expect = await expect_stop(h, [image.load_atoms(ATOMS + 0x4000, 30)], "failed atom load")
    h.fail_load = set()
    assert dut_value(dut, "atom_count") == 30 and dut_value(dut, "loaded") & 1 == 0
    cases = [
        ("not loaded", spread(0, 5), None, CAUSE_NOT_LOADED),
        ("range before not loaded", spread(0, 31), None, CAUSE_RANGE),
        ("grid before not loaded", spread(0, 5), spread_grid(32, 4, 32), CAUSE_RANGE),
    ]
    for name, desc, grid, cause in cases:
        h.set_regs(spread_grid=SPREAD_GRID_RESET if grid is None else grid)
        expect.error = None
        expect.outcome = Outcome()
        await expect_stop(h, [desc, image.fence()], name, expect=expect)
        assert h.errors[-1][1] == cause, f"{name}: {h.errors[-1]}"
    assert not h.spread_log
    h.set_regs(spread_grid=SPREAD_GRID_RESET)


@cocotb.test()
async def test_spread_beside_work(dut):
    """Spreads are taken beside runs in flight, a store and a table load, a
    run after a spread overlaps the run before it, and the FENCE waits for
    every spread and counts it."""
    h = await start(dut, seed=43)
    h.run_length = lambda nlists, npairs: 400
    h.set_regs(spread_grid=spread_grid(24, 40, 64))
    ring = setup_ring() + [
        image.run_pairs(LIST, 8, 600),
        spread(0, 64),
        image.run_pairs(LIST + 0x1000, 8, 600),
        image.store_forces(FORCES, clear=True),
        spread(10, 20),
        image.load_table(2, TABLE),
        spread(30, 5),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error is None
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    run_a, run_b = h.run_log
    first, second, third = h.spread_log
    assert first.accepted < run_a.issue_end, "spread waited for the run before it"
    assert run_b.start < run_a.issue_end, "the run after the spread did not overlap"
    assert h.collects[0] < second.accepted < h.reduce_clears[0], "spread not taken beside the store"
    table_done = [cycle for cycle, prefix in h.load_dones if prefix == "tload"][-1]
    assert h.reduce_clears[0] < third.accepted < table_done, "spread not taken beside the load"
    assert h.irq_fence[0] > h.spread_dones[-1], "FENCE before the last spread completed"
    assert dut_value(dut, "completed") == expect.completed == len(ring)
    assert dut_value(dut, "runs_started") == 2
    h.set_regs(spread_grid=SPREAD_GRID_RESET)


@cocotb.test()
async def test_spread_waits(dut):
    """A spread waits for LOAD_ATOMS and BUILD_LIST before it, and LOAD_ATOMS,
    BUILD_LIST and FENCE after a spread wait for its last beat."""
    h = await start(dut, seed=44)
    h.build_plans = {BUILT: BuildPlan(nlists=3, npairs=40, cycles=30)}
    h.set_regs(**grid_settings(builder.Grid(4, 4, 4, 1, (True, True, True), (0, 0, 0), (3, 3, 3))))
    ring = [
        image.load_atoms(ATOMS, 64),
        spread(0, 64),
        image.load_atoms(ATOMS + 0x10000, 32),
        spread(0, 32),
        build_list(),
        spread(4, 8),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=8)
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error is None
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    load_starts = [cycle for cycle, prefix in h.load_starts if prefix == "aload"]
    load_dones = [cycle for cycle, prefix in h.load_dones if prefix == "aload"]
    taken = [job.accepted for job in h.spread_log]
    done = h.spread_dones
    build_start = h.build_log[0][0]
    assert taken[0] > load_dones[0], "spread before its LOAD_ATOMS completed"
    assert load_starts[1] > done[0], "LOAD_ATOMS before the spread's last beat"
    assert taken[1] > load_dones[1]
    assert build_start > done[1], "BUILD_LIST before the spread's last beat"
    assert taken[2] > build_start + 30, "spread before BUILD_LIST completed"
    assert h.irq_fence[0] > done[2]
    assert dut_value(dut, "completed") == expect.completed == len(ring)
    h.set_regs(grid_size=GRID_SIZE_RESET, grid_ctrl=GRID_CTRL_RESET, home_lo=0, home_hi=0)


@cocotb.test()
async def test_spread_queue(dut):
    """Two spreads back to back do not hold up the run behind them. A third
    waits while two are held, the list of the run behind it is read ahead, and
    that run starts once the third is taken, beside the first run."""
    h = await start(dut, seed=45, latency=(20, 20), ready=1.0)
    h.run_length = lambda nlists, npairs: 600
    h.spread_hold = True
    ring = setup_ring() + [
        spread(0, 16),
        spread(16, 16),
        image.run_pairs(LIST, 4, 100),
        spread(32, 16),
        image.run_pairs(LIST + 0x1000, 4, 100),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await h.until(lambda: h.run_log, what="first run")
    first_run = h.run_log[0]
    assert len(h.spread_log) == 2
    # The run waits only for the type table load before it
    ready_at = max(h.spread_log[1].accepted, h.load_dones[-1][0])
    assert first_run.start - ready_at <= 8, "the run waited behind the spreads"
    assert h.spread_log[1].accepted < h.load_dones[-1][0], "spreads not taken beside the load"
    await h.cycles(100)
    assert len(h.spread_log) == 2, "a third spread was taken while two were held"
    assert len(h.run_log) == 1, "the run behind the waiting spread started"
    assert any(job.addr == LIST + 0x1000 for job in h.list_log), "list not read ahead"
    assert dut_value(dut, "status_busy") == 1

    h.spread_hold = False
    await h.until(lambda: len(h.run_log) == 2, what="second run")
    second_run = h.run_log[1]
    third = h.spread_log[2]
    assert third.accepted > h.spread_dones[0]
    assert 0 < second_run.start - third.accepted <= 8
    assert first_run.issue_end is None or second_run.start < first_run.issue_end, \
        "the second run did not overlap the first"
    await settle(h)
    check_outcome(h, expect)
    assert h.irq_fence[0] > h.spread_dones[-1]
    assert dut_value(dut, "completed") == expect.completed == len(ring)


@cocotb.test()
async def test_spread_run_gap(dut):
    """RUN_PAIRS, SPREAD_CHARGES, RUN_PAIRS with an earlier spread still
    sending: lists are read ahead and the runs follow within 64 idle cycles."""
    h = await start(dut, seed=46, latency=(150, 200))
    h.run_length = lambda nlists, npairs: 30
    ring = setup_ring() + [
        spread(0, 60),
        image.run_pairs(LIST, 2, 60),
        spread(60, 2),
        image.run_pairs(LIST + 0x1000, 2, 61),
        image.run_pairs(LIST + 0x2000, 2, 62),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=16)
    expect = Expect(h)
    expect.execute(ring)
    # The loads first, so that the step is fetched in one read
    h.set_tail(len(setup_ring()))
    await settle(h)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    runs = h.run_log
    assert h.spread_log[1].accepted < runs[0].issue_end
    assert h.spread_dones[0] > runs[1].start, "the earlier spread was not still sending"
    assert all(job.accepted < runs[0].issue_end for job in h.list_log[:3])
    gaps = [b.issue_from - a.issue_end for a, b in zip(runs, runs[1:])]
    assert max(gaps) <= 64, f"gaps between runs {gaps}"
    assert dut_value(dut, "completed") == len(ring)


@cocotb.test()
async def test_spread_error_stop(dut):
    """An error stop lets a spread taken before it finish and reports once its
    last beat is sent. A refused spread reports after the work before it, and
    nothing after a failing descriptor is spread."""
    h = await start(dut, seed=47)

    # Store write error, with a spread taken while the store executes
    h.spread_cycles = lambda count: 4 * count + 300
    h.fail_store = {FORCES}
    ring = setup_ring() + [image.store_forces(FORCES), spread(0, 10), image.fence()]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.errors, what="store error")
    store_index = len(setup_ring())
    assert h.errors[-1][1:] == (CAUSE_AXI_WRITE, RING_BASE + 32 * store_index)
    assert dut_value(dut, "ring_head") == store_index
    assert h.outcome.spreads == [(0, 10, SPREAD_GRID_RESET)]
    assert h.drain_log[-1] < h.spread_dones[-1] < h.errors[-1][0], "error reported before the spread ended"
    h.fail_store = set()
    h.spread_cycles = lambda count: 4 * count + 6
    await h.abort()
    await settle(h)

    # Refused while a store executes, and while a run is in flight
    expect = Expect(h)
    expect.execute(setup_ring())
    expect.outcome = Outcome()
    await expect_stop(h, [image.store_forces(FORCES), spread(0, 0), image.fence()], "count 0",
                      expect=expect)
    assert h.errors[-1][1] == CAUSE_RANGE and h.errors[-1][0] > h.store_dones[-1]
    h.run_length = lambda nlists, npairs: 300
    h.set_regs(spread_grid=spread_grid(32, 32, 513))
    expect.error = None
    expect.outcome = Outcome()
    await expect_stop(h, [image.run_pairs(LIST, 4, 100), spread(0, 4)], "grid", expect=expect)
    assert h.errors[-1][1] == CAUSE_RANGE and h.errors[-1][0] > h.run_log[-1].issue_end
    h.set_regs(spread_grid=SPREAD_GRID_RESET)

    # Nothing after a failing descriptor
    expect.error = None
    expect.outcome = Outcome()
    await expect_stop(h, [image.descriptor(0x0C), spread(0, 4), image.fence()], "bad opcode",
                      expect=expect)
    assert not h.spread_log[1:], "spread taken after the failing descriptor"


@cocotb.test()
async def test_spread_abort(dut):
    """An abort pulses the spread abort once, ends only when the unit is idle,
    counts no spread cut short, and a clean step follows."""
    h = await start(dut, seed=48)
    h.run_length = lambda nlists, npairs: 2000
    h.spread_hold = True
    ring = setup_ring() + [spread(0, 40), spread(40, 20), image.run_pairs(LIST, 8, 600),
                           image.fence()]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring))
    await h.until(lambda: h.run_log and len(h.spread_log) == 2, what="spreads and run")
    await h.abort()
    await h.cycles(700)
    assert len(h.spread_aborts) == 1, f"spread aborts at {h.spread_aborts}"
    assert h.spread_aborts[0] - h.abort_cycle in (0, 1)
    assert not h.irq_abort, "abort ended with a spread held"
    assert dut_value(dut, "status_abort_busy") == 1 and dut_value(dut, "status_busy") == 1
    assert len(h.spread_jobs) == 1

    h.spread_hold = False
    await h.until(lambda: h.irq_abort, what="abort done")
    assert not h.spread_dones and len(h.spread_closes) == 1
    assert h.sweep_starts[-1] > h.spread_closes[0], "the drain ended before the unit was idle"
    await settle(h)
    assert dut_value(dut, "completed") == 0

    # Clean step: the loads before the abort count at the first FENCE
    h.place_ring([spread(5, 8), image.fence(irq=True)], size=4)
    h.set_tail(2)
    await settle(h)
    assert h.outcome.spreads[-1] == (5, 8, SPREAD_GRID_RESET)
    assert len(h.spread_log) == 3
    assert dut_value(dut, "completed") == len(setup_ring()) + 2
    assert not h.violations, "; ".join(h.violations[:5])


@cocotb.test()
async def test_spread_busy(dut):
    """STATUS.BUSY stays set while a spread is held after the ring is empty."""
    h = await start(dut, seed=49)
    ring = [image.load_atoms(ATOMS, 50), image.fence(irq=False), spread(0, 50), image.fence(irq=True)]
    h.place_ring(ring, size=8)
    h.set_tail(2)
    await settle(h)
    h.set_tail(3)
    await h.until(lambda: h.spread_log, what="spread")
    samples = 0
    while h.spread_jobs:
        assert dut_value(dut, "status_busy") == 1, f"BUSY clear with a spread held at {h.cycle}"
        assert dut_value(dut, "ring_head") == 3
        samples += 1
        await h.cycles(1)
    assert samples > 150
    await settle(h)
    assert dut_value(dut, "completed") == 2
    h.set_tail(4)
    await settle(h)
    assert dut_value(dut, "completed") == 4


@cocotb.test()
async def test_run_busy(dut):
    """STATUS.BUSY stays set while a run is in flight after the ring is empty."""
    h = await start(dut, seed=50)
    h.run_length = lambda nlists, npairs: 400
    ring = setup_ring() + [image.fence(irq=False), image.run_pairs(LIST, 4, 100), image.fence(irq=True)]
    h.place_ring(ring, size=16)
    h.set_tail(len(ring) - 2)
    await settle(h)
    # The run is the last descriptor handed over
    h.set_tail(len(ring) - 1)
    await h.until(lambda: h.runs, what="run start")
    samples = 0
    while h.runs or dut_value(dut, "status_runs"):
        assert dut_value(dut, "status_busy") == 1, f"BUSY clear with a run in flight at {h.cycle}"
        assert dut_value(dut, "ring_head") == len(ring) - 1
        samples += 1
        await h.cycles(1)
    assert samples > 350, f"run in flight for {samples} cycles"
    await settle(h)
    assert dut_value(dut, "status_busy") == 0
    h.set_tail(len(ring))
    await settle(h)
    assert dut_value(dut, "completed") == len(ring)
    assert len(h.irq_fence) == 1
    assert not h.violations, "; ".join(h.violations[:5])


async def toggle_spread_hold(h, rng):
    while True:
        h.spread_hold = rng.random() < 0.3
        await h.cycles(rng.randint(10, 200))


@cocotb.test()
async def test_random_spread_rings(dut):
    """Random steps with spreads, reloads and runs, under random latency,
    backpressure and spread unit holds."""
    h = await start(dut, seed=300)
    for seed in range(3):
        rng = random.Random(500 + seed)
        h.rng = random.Random(600 + seed)
        h.latency = (2, rng.choice([30, 120]))
        h.ready = rng.choice([0.5, 1.0])
        h.run_length = lambda nlists, npairs, r=rng: r.randint(1, 120)
        h.spread_cycles = lambda count, r=rng: 4 * count + r.randint(3, 40)
        h.set_regs(spread_grid=spread_grid(rng.randint(8, 512), rng.randint(8, 512), rng.randint(8, 512)))
        count = 64
        ring = setup_ring(count)
        for _ in range(rng.randint(10, 18)):
            kind = rng.choice(["run", "run", "spread", "spread", "spread", "store", "fence", "table",
                               "atoms"])
            if kind == "run":
                ring.append(image.run_pairs(LIST + 0x1000 * len(ring), rng.randint(0, 8),
                                            rng.randint(0, 200)))
            elif kind == "spread":
                first = rng.randrange(count)
                ring.append(spread(first, rng.randint(1, min(count - first, 24))))
            elif kind == "store":
                ring.append(image.store_forces(FORCES, clear=rng.random() < 0.5))
            elif kind == "fence":
                ring.append(image.fence(irq=rng.random() < 0.5))
            elif kind == "table":
                ring.append(image.load_table(rng.randrange(7), TABLE))
            else:
                count = rng.randint(8, 128)
                ring.append(image.load_atoms(ATOMS + 0x10000 * len(ring), count))
        ring.append(image.fence(irq=True))
        h.place_ring(ring, size=32)
        expect = Expect(h)
        expect.execute(ring)
        assert expect.error is None
        holder = cocotb.start_soon(toggle_spread_hold(h, rng))
        tail = 0
        while tail < len(ring):
            tail = min(len(ring), tail + rng.randint(1, 6))
            h.set_tail(tail)
            await h.cycles(rng.randint(0, 300))
        holder.cancel()
        h.spread_hold = False
        await settle(h, limit=80000)
        check_outcome(h, expect)
        assert dut_value(dut, "completed") == expect.completed
        assert len(h.irq_fence) == expect.irqs
        assert dut_value(dut, "runs_started") == expect.runs_started
        await h.reset()
        dut.ring_tail.value = 0
        await h.until(lambda: dut_value(dut, "status_sweep") == 0, what="sweep")
    h.set_regs(spread_grid=SPREAD_GRID_RESET)


# -----------------------------------------------------------------------------
# Group sums
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_groups_step(dut):
    """RUN_PAIRS samples its groups flag, and STORE_GROUPS reads out after
    every earlier pair, with one three-beat write job, holds the next run
    until its write response and its read-out are both done, and counts."""
    h = await start(dut, seed=70)
    h.run_length = lambda nlists, npairs: 200
    ring = setup_ring() + [
        image.run_pairs(LIST, 8, 600, groups=True),
        image.run_pairs(LIST + 0x1000, 8, 600),
        image.store_groups(GROUPS, clear=True),
        image.run_pairs(LIST + 0x2000, 8, 600, groups=True),
        image.store_forces(FORCES, clear=True),
        image.store_groups(GROUPS + 0x100, clear=False),
        image.fence(irq=True),
    ]
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error is None
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert [run.groups for run in h.run_log] == [1, 0, 1]
    run_a, run_b, run_c = h.run_log
    (first, clear_first), (second, clear_second) = h.groups_starts
    assert (clear_first, clear_second) == (1, 0)
    assert run_b.start < run_a.issue_end, "the runs before STORE_GROUPS did not overlap"
    assert first > run_b.issue_end + PIPE_LAT, "read-out before the last pair left the pipelines"
    done_first = max(h.groups_ends[0], h.store_dones[0])
    assert run_c.start > done_first, "run started before STORE_GROUPS completed"
    assert h.collects[0] > h.groups_ends[0]
    assert second > h.reduce_clears[0], "STORE_GROUPS overlapped STORE_FORCES"
    assert h.irq_fence[0] > max(h.groups_ends[1], h.store_dones[-1])
    assert not h.store_starts[1:] and len(h.store_starts) == 1, "scatter read-out for group sums"
    assert dut_value(dut, "completed") == expect.completed == len(ring)
    assert not h.groups_aborts


@cocotb.test()
async def test_groups_timing(dut):
    """STORE_GROUPS hands its write job and read-out over within a few cycles
    of the last write response before it, whatever the order in which the
    read-out and the write response end."""
    h = await start(dut, seed=71, ready=1.0)
    for load_cycles, readout in ((20, 200), (200, 20), (60, 60)):
        h.load_cycles = (load_cycles, load_cycles)
        h.groups_cycles = readout
        ring = [image.store_groups(GROUPS, clear=True), image.store_groups(GROUPS + 0x40),
                image.fence(irq=True)]
        h.place_ring(ring, size=4)
        expect = Expect(h)
        expect.execute(ring)
        assert expect.error is None, "STORE_GROUPS needs nothing loaded"
        h.outcome = Outcome()
        starts = len(h.groups_starts)
        dones = len(h.store_dones)
        h.set_tail(3)
        await settle(h)
        check_outcome(h, expect)
        first, second = h.groups_starts[starts:]
        end = max(h.groups_ends[starts], h.store_dones[dones])
        assert 0 < second[0] - end <= 8, f"second read-out {second[0] - end} cycles after the first"
        assert h.irq_fence[-1] > max(h.groups_ends[-1], h.store_dones[-1])
        await h.abort()
        await settle(h)


@cocotb.test()
async def test_groups_write_error(dut):
    """A write error stops the ring at STORE_GROUPS with AXI_WRITE once its
    read-out has read every sum, and nothing after it runs."""
    h = await start(dut, seed=72)
    h.groups_cycles = 300
    h.load_cycles = (10, 20)
    h.fail_store = {GROUPS}
    ring = setup_ring() + [image.run_pairs(LIST, 4, 100, groups=True),
                           image.store_groups(GROUPS, clear=True),
                           image.run_pairs(LIST + 0x1000, 4, 100), image.fence()]
    expect = await expect_stop(h, ring, "write error", abort=False)
    assert expect.error[0] == CAUSE_AXI_WRITE
    assert h.groups_starts and h.groups_starts[-1][1] == 1
    assert h.drain_fall > h.groups_ends[-1], "drain ended in the read-out"
    assert h.errors[-1][0] > h.groups_ends[-1]
    assert len(h.run_log) == 1, "run after the failed STORE_GROUPS started"
    h.fail_store = set()
    await h.abort()
    await settle(h)
    assert h.groups_aborts and h.groups_aborts[-1] > h.drain_log[-1]


@cocotb.test()
async def test_groups_abort(dut):
    """An abort in a read-out lets it finish in the drain, then clears the
    group sums with the other totals, and a clean step follows."""
    h = await start(dut, seed=73)
    h.groups_cycles = 400
    h.load_cycles = (300, 350)
    ring = setup_ring() + [image.run_pairs(LIST, 4, 100, groups=True),
                           image.store_groups(GROUPS, clear=True), image.fence()]
    h.place_ring(ring, size=32)
    h.set_tail(len(ring))
    await h.until(lambda: h.groups_starts, what="read-out")
    await h.cycles(30)
    await h.abort()
    await settle(h)
    assert len(h.groups_aborts) == 1
    assert h.groups_aborts[0] > h.groups_ends[0], "group sums cleared in the read-out"
    assert h.groups_aborts[0] > h.drain_log[-1] and h.reduce_clears[-1] == h.groups_aborts[0]
    assert not h.irq_fence and dut_value(dut, "completed") == 0
    # The loads and the run completed before the abort and count at the next FENCE
    done_before = len(ring) - 2

    # A clean step after the abort
    h.load_cycles = (20, 60)
    h.groups_cycles = 20 * NUM_PIPES + 6
    ring = setup_ring() + [image.run_pairs(LIST, 4, 100, groups=True),
                           image.store_groups(GROUPS, clear=True), image.fence()]
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    h.outcome = Outcome()
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert dut_value(dut, "completed") == done_before + len(ring)

    # An abort before the read-out starts drops it and still clears the sums
    h.load_cycles = (20, 60)
    h.run_length = lambda nlists, npairs: 2000
    ring = setup_ring() + [image.run_pairs(LIST, 4, 100, groups=True),
                           image.store_groups(GROUPS, clear=True), image.fence()]
    h.place_ring(ring, size=32)
    starts = len(h.groups_starts)
    aborts = len(h.groups_aborts)
    h.set_tail(len(ring))
    await h.until(lambda: h.run_log and h.run_log[-1].issue_from, what="run issuing")
    await h.abort()
    await settle(h)
    assert len(h.groups_starts) == starts, "read-out started after the abort"
    assert len(h.groups_aborts) == aborts + 1


@cocotb.test()
async def test_groups_beside_spread(dut):
    """A spread is taken beside STORE_GROUPS, and a FENCE waits for both."""
    h = await start(dut, seed=74)
    h.groups_cycles = 300
    ring = setup_ring() + [image.store_groups(GROUPS, clear=True), spread(0, 64), spread(4, 8),
                           image.fence(irq=True)]
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    first = h.spread_log[0]
    assert h.groups_starts[0][0] < first.accepted < h.groups_ends[0], "spread waited for STORE_GROUPS"
    assert h.irq_fence[0] > max(h.groups_ends[0], h.spread_dones[-1])
    assert dut_value(dut, "completed") == len(ring)


@cocotb.test()
async def test_groups_built_run(dut):
    """A run of the built list samples its own groups flag."""
    h = await start(dut, seed=75)
    h.build_plans = {BUILT: BuildPlan(nlists=5, npairs=50, cycles=10)}
    ring = setup_ring() + [build_list(), run_built(extra=1 << 13), run_built(),
                           image.store_groups(GROUPS), image.fence()]
    h.place_ring(ring, size=32)
    expect = Expect(h)
    expect.execute(ring)
    assert expect.error is None
    h.set_tail(len(ring))
    await settle(h)
    check_outcome(h, expect)
    assert [run.groups for run in h.run_log] == [1, 0]
